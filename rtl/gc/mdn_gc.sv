// Garbage collection

`include "mdn_assert.svh"

module mdn_gc
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Table scan and free count of the metadata unit
    input logic                     scan_valid_i,
    input sb_scan_beat_t            scan_i,
    input logic          [BlockW:0] free_count_i,

    // Second claim port of the metadata unit
    output logic          claim_valid_o,
    input  logic          claim_ready_i,
    output sb_claim_t     claim_o,
    input  logic          claim_rsp_valid_i,
    output logic          claim_rsp_ready_o,
    input  sb_claim_rsp_t claim_rsp_i,

    // Host credits and waits of the allocator
    output logic                   credit_valid_o,
    output logic [ValidCountW-1:0] credit_o,
    input  logic                   credit_wait_i,
    input  logic                   sb_wait_i,

    // Members of the superblock opened last by the allocator
    input logic               opened_valid_i,
    input logic [NumDies-1:0] opened_member_i,

    // Dies left out of newly opened superblocks, and failed dies
    input logic [NumDies-1:0] die_excl_mask_i,
    input logic [NumDies-1:0] die_failed_mask_i,

    // Rebuild jobs
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  reloc_job_t  job_i,
    output logic        job_done_valid_o,
    input  logic        job_done_ready_i,
    output reloc_done_t job_done_o,

    // Map arbiter, source MSRC_GC
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Scheduler address reads and reconstruction results
    output logic    rd_valid_o,
    input  logic    rd_ready_i,
    output rd_req_t rd_o,
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,
    input  logic    recon_cpl_valid_i,
    output logic    recon_cpl_ready_o,
    input  rd_cpl_t recon_cpl_i,

    // GC stream of the allocator
    output logic                           gc_unit_valid_o,
    input  logic                           gc_unit_ready_i,
    output gc_unit_t                       gc_unit_o,
    output logic                           gc_pad_req_o,
    input  logic          [GcUnitSeqW-1:0] gc_committed_i,
    input  logic                           gc_done_valid_i,
    output logic                           gc_done_ready_o,
    input  gc_page_done_t                  gc_done_i,
    input  logic                           gc_pages_out_i,

    // Scheduler erases and metadata erase results
    output logic       erase_valid_o,
    input  logic       erase_ready_i,
    output erase_req_t erase_o,
    input  logic       erase_cpl_valid_i,
    output logic       erase_cpl_ready_o,
    input  erase_cpl_t erase_cpl_i,
    output logic       erased_valid_o,
    input  logic       erased_ready_i,
    output erase_cpl_t erased_o,

    // Forwards of the scheduler and releases of the host
    input  logic                        gc_fwd_valid_i,
    input  logic          [HandleW-1:0] gc_fwd_handle_i,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  host_release_t               rel_i,

    // Read stamps of the front end
    input logic [StampW-1:0] stamp_next_i,
    input logic [StampW-1:0] stamp_oldest_i,

    // Map-cache clean passes that erases wait for
    output logic clean_pass_req_o,
    input  logic clean_pass_start_i,
    input  logic clean_pass_end_i,

    // DRAM read port and record writes of the metadata unit
    input  logic     rec_write_busy_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output axi_req_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  axi_r_t   dram_r_i,

    // Buffer read port
    output logic     buf_ar_valid_o,
    input  logic     buf_ar_ready_i,
    output axi_req_t buf_ar_o,
    input  logic     buf_r_valid_i,
    output logic     buf_r_ready_o,
    input  axi_r_t   buf_r_i,

    // Status, events and error log
    output logic       idle_o,
    output logic       feed_idle_o,
    output logic       no_space_o,
    output logic       evt_victim_o,
    output logic       evt_reloc_o,
    output logic       evt_erase_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam int unsigned NumErrSources = 5;
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned ErrSelW = $clog2(NumErrSources);
  localparam int unsigned ErrSlots = 1 << ErrSelW;
  localparam int unsigned ErrFetch = 0;
  localparam int unsigned ErrReloc = 1;
  localparam int unsigned ErrPinned = 2;
  localparam int unsigned ErrErase = 3;
  localparam int unsigned ErrStray = 4;
  localparam int unsigned VictimCountW = EraseIdxW + 1;

  // Scan
  logic view_valid;
  logic view_first;
  logic view_last;
  logic [BlockW-1:0] view_base;
  logic [SbPerWord-1:0][ValidCountW-1:0] view_count;
  logic pass_valid;
  gc_pass_t pass;

  // Policy
  logic space_known;
  logic [ValidCountW-1:0] gain_limit;
  logic [ValidCountW-1:0] capacity;
  logic next_valid;
  logic [NumDies-1:0] next_member;
  logic next_known;
  logic [ValidCountW-1:0] next_capacity;
  logic [ValidCountW-1:0] unused_next_limit;
  logic flags_first;
  logic [VictimCountW-1:0] erase_free_slots;
  logic engine_done_valid;
  logic engine_done_ready;
  reloc_done_t engine_done;
  logic engine_idle;
  logic policy_idle;
  logic policy_feed_idle;

  // Fetch
  logic fetch_job_valid;
  logic fetch_job_ready;
  gc_job_t fetch_job;
  logic job_room;
  logic [JobIdxW-1:0] job_slot;
  logic job_open_valid;
  gc_job_open_t job_open;
  logic fetch_rd_valid;
  logic fetch_rd_ready;
  rd_req_t fetch_rd;
  logic fetch_cpl_valid;
  logic fetch_cpl_ready;
  logic fetch_recon_valid;
  logic fetch_recon_ready;
  logic fetch_pop_valid;
  logic fetch_pop_ready;
  logic fetch_free_valid;
  logic fetch_free_ready;
  logic [HandleIdxW-1:0] fetch_free;
  logic page_valid;
  logic page_ready;
  gc_page_t page;
  logic fetch_err_valid;
  gc_err_t fetch_err;
  logic fetch_idle;
  logic fetch_clean_req;
  logic engine_drained;
  logic fetch_drain_wait;

  // Relocation
  logic reloc_rd_valid;
  logic reloc_rd_ready;
  rd_req_t reloc_rd;
  logic reloc_cpl_valid;
  logic reloc_cpl_ready;
  logic reloc_recon_valid;
  logic reloc_recon_ready;
  logic reloc_pop_valid;
  logic reloc_pop_ready;
  logic reloc_free_valid;
  logic reloc_free_ready;
  logic [HandleIdxW-1:0] reloc_free;
  logic victim_valid;
  logic victim_ready;
  gc_victim_t victim;
  logic reloc_err_valid;
  gc_err_t reloc_err;
  logic reloc_idle;

  // Pool
  logic pool_pop_valid;
  logic pool_pop_ready;
  logic [HandleIdxW-1:0] pool_pop;
  logic pool_free_valid;
  logic pool_free_ready;
  logic [HandleIdxW-1:0] pool_free;
  logic free_pick_reloc;
  logic free_keep_fetch_q;
  logic pinned_valid;
  logic [HandleIdxW-1:0] pinned;
  logic stray_valid;
  logic [HandleW-1:0] stray;
  logic pool_full;

  // Erase
  logic erase_err_valid;
  gc_err_t erase_err;
  logic erase_idle;
  logic erase_clean_req;

  // Read port
  logic rd_owner_q;
  logic rd_locked_q;
  logic rd_pick_reloc;

  // Transfers in only from the cycle after reset
  logic active_q;
  logic map_rsp_valid;
  logic rd_cpl_valid;
  logic recon_cpl_valid;
  logic dram_r_valid;
  logic buf_r_valid;
  logic map_rsp_ready;
  logic fetch_dram_r_ready;
  logic fetch_buf_r_ready;

  // Errors
  logic [NumErrSources-1:0] err_hold_q;
  gc_err_t err_entry_q[ErrSlots];
  logic [NumErrSources-1:0] err_in_valid;
  gc_err_t err_in[NumErrSources];
  logic err_push;
  logic [$clog2(NumErrSources)-1:0] err_sel;
  logic err_stall_q;
  logic [ErrSelW-1:0] err_sel_q;
  logic err_push_ready;
  logic [$clog2(ErrDepth+1)-1:0] unused_err_count;
  logic unused_err;

  // ---------------------------------------------------------------------------
  // Reset gate of the inputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign map_rsp_valid = map_rsp_valid_i && active_q;
  assign rd_cpl_valid = rd_cpl_valid_i && active_q;
  assign recon_cpl_valid = recon_cpl_valid_i && active_q;
  assign dram_r_valid = dram_r_valid_i && active_q;
  assign buf_r_valid = buf_r_valid_i && active_q;
  assign map_rsp_ready_o = map_rsp_ready && active_q;
  assign dram_r_ready_o = fetch_dram_r_ready && active_q;
  assign buf_r_ready_o = fetch_buf_r_ready && active_q;

  // ---------------------------------------------------------------------------
  // Scan and policy
  // ---------------------------------------------------------------------------

  mdn_gc_scan u_scan (
      .clk_i,
      .rst_ni,
      .scan_valid_i,
      .scan_i,
      .flags_first_i(flags_first),
      .view_valid_o (view_valid),
      .view_first_o (view_first),
      .view_last_o  (view_last),
      .view_base_o  (view_base),
      .view_count_o (view_count),
      .pass_valid_o (pass_valid),
      .pass_o       (pass)
  );

  // Size a destination superblock from the allocator's last open
  // A victim whose valid units would fill that superblock gains no space, so it is picked only
  // when flagged or for wear leveling. Until the first open after reset every victim counts as
  // gaining.
  mdn_gc_space u_space (
      .clk_i,
      .rst_ni,
      .opened_valid_i,
      .opened_member_i,
      .known_o     (space_known),
      .capacity_o  (capacity),
      .gain_limit_o(gain_limit)
  );

  // Size the superblocks that the next opens will give, which the victims' needs count
  // The failures since the last open can leave dies out of them, and a victim written before
  // then can fill more than one.
  mdn_gc_next_member u_next_member (
      .clk_i,
      .rst_ni,
      .die_excl_mask_i,
      .die_failed_mask_i,
      .next_valid_o (next_valid),
      .next_member_o(next_member)
  );

  mdn_gc_space u_next_space (
      .clk_i,
      .rst_ni,
      .opened_valid_i (next_valid),
      .opened_member_i(next_member),
      .known_o        (next_known),
      .capacity_o     (next_capacity),
      .gain_limit_o   (unused_next_limit)
  );

  // Pick victims and hand rebuild jobs to the fetch stage
  assign claim_rsp_ready_o = active_q;

  mdn_gc_policy u_policy (
      .clk_i,
      .rst_ni,
      .active_i          (active_q),
      .cfg_i,
      .pass_valid_i      (pass_valid),
      .pass_i            (pass),
      .free_count_i,
      .space_known_i     (space_known),
      .gain_limit_i      (gain_limit),
      .next_known_i      (next_known),
      .next_capacity_i   (next_capacity),
      .flags_first_o     (flags_first),
      .credit_wait_i,
      .sb_wait_i,
      .claim_valid_o,
      .claim_ready_i,
      .claim_o,
      .claim_rsp_valid_i,
      .claim_rsp_i,
      .job_valid_i,
      .job_ready_o,
      .job_i,
      .job_done_valid_o,
      .job_done_ready_i,
      .job_done_o,
      .fetch_valid_o     (fetch_job_valid),
      .fetch_ready_i     (fetch_job_ready),
      .fetch_o           (fetch_job),
      .done_valid_i      (engine_done_valid),
      .done_ready_o      (engine_done_ready),
      .done_i            (engine_done),
      .victim_valid_i    (victim_valid),
      .victim_ready_i    (victim_ready),
      .victim_sb_i       (victim.sb),
      .erase_free_slots_i(erase_free_slots),
      .erase_idle_i      (erase_idle),
      .engine_idle_i     (engine_idle),
      .idle_o            (policy_idle),
      .feed_idle_o       (policy_feed_idle),
      .no_space_o,
      .evt_victim_o
  );


  // ---------------------------------------------------------------------------
  // Fetch, relocation, pool and erase
  // ---------------------------------------------------------------------------

  mdn_gc_fetch u_fetch (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .job_valid_i      (fetch_job_valid),
      .job_ready_o      (fetch_job_ready),
      .job_i            (fetch_job),
      .job_room_i       (job_room),
      .job_slot_i       (job_slot),
      .job_open_valid_o (job_open_valid),
      .job_open_o       (job_open),
      .space_known_i    (space_known),
      .capacity_i       (capacity),
      .credit_valid_o,
      .credit_o,
      .rd_valid_o       (fetch_rd_valid),
      .rd_ready_i       (fetch_rd_ready),
      .rd_o             (fetch_rd),
      .rd_cpl_valid_i   (fetch_cpl_valid),
      .rd_cpl_ready_o   (fetch_cpl_ready),
      .rd_cpl_i,
      .recon_cpl_valid_i(fetch_recon_valid),
      .recon_cpl_ready_o(fetch_recon_ready),
      .recon_cpl_i,
      .pop_valid_i      (fetch_pop_valid),
      .pop_ready_o      (fetch_pop_ready),
      .pop_i            (pool_pop),
      .free_valid_o     (fetch_free_valid),
      .free_ready_i     (fetch_free_ready),
      .free_o           (fetch_free),
      .page_valid_o     (page_valid),
      .page_ready_i     (page_ready),
      .page_o           (page),
      .engine_drained_i (engine_drained),
      .drain_wait_o     (fetch_drain_wait),
      .clean_pass_req_o (fetch_clean_req),
      .clean_pass_start_i,
      .clean_pass_end_i,
      .rec_write_busy_i,
      .dram_ar_valid_o,
      .dram_ar_ready_i,
      .dram_ar_o,
      .dram_r_valid_i   (dram_r_valid),
      .dram_r_ready_o   (fetch_dram_r_ready),
      .dram_r_i,
      .buf_ar_valid_o,
      .buf_ar_ready_i,
      .buf_ar_o,
      .buf_r_valid_i    (buf_r_valid),
      .buf_r_ready_o    (fetch_buf_r_ready),
      .buf_r_i,
      .err_valid_o      (fetch_err_valid),
      .err_o            (fetch_err),
      .err_room_i       (!err_hold_q[ErrFetch]),
      .idle_o           (fetch_idle)
  );

  mdn_gc_reloc u_reloc (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .page_valid_i     (page_valid),
      .page_ready_o     (page_ready),
      .page_i           (page),
      .job_room_o       (job_room),
      .job_slot_o       (job_slot),
      .job_open_valid_i (job_open_valid),
      .job_open_i       (job_open),
      .map_req_valid_o,
      .map_req_ready_i,
      .map_req_o,
      .map_rsp_valid_i  (map_rsp_valid),
      .map_rsp_ready_o  (map_rsp_ready),
      .map_rsp_i,
      .rd_valid_o       (reloc_rd_valid),
      .rd_ready_i       (reloc_rd_ready),
      .rd_o             (reloc_rd),
      .rd_cpl_valid_i   (reloc_cpl_valid),
      .rd_cpl_ready_o   (reloc_cpl_ready),
      .rd_cpl_i,
      .recon_cpl_valid_i(reloc_recon_valid),
      .recon_cpl_ready_o(reloc_recon_ready),
      .recon_cpl_i,
      .pop_valid_i      (reloc_pop_valid),
      .pop_ready_o      (reloc_pop_ready),
      .pop_i            (pool_pop),
      .free_valid_o     (reloc_free_valid),
      .free_ready_i     (reloc_free_ready),
      .free_o           (reloc_free),
      .gc_unit_valid_o,
      .gc_unit_ready_i,
      .gc_unit_o,
      .gc_pad_req_o,
      .gc_committed_i,
      .gc_pages_out_i,
      .drain_wait_i     (fetch_drain_wait),
      .victim_valid_o   (victim_valid),
      .victim_ready_i   (victim_ready),
      .victim_o         (victim),
      .job_done_valid_o (engine_done_valid),
      .job_done_ready_i (engine_done_ready),
      .job_done_o       (engine_done),
      .err_valid_o      (reloc_err_valid),
      .err_o            (reloc_err),
      .err_room_i       (!err_hold_q[ErrReloc]),
      .evt_reloc_o,
      .drained_o        (engine_drained),
      .idle_o           (reloc_idle)
  );

  // Summary reads take handles first
  assign pool_pop_ready = fetch_pop_ready || reloc_pop_ready;
  assign fetch_pop_valid = pool_pop_valid;
  assign reloc_pop_valid = pool_pop_valid && !fetch_pop_ready;

  // Lost handles return ahead of summary handles. A summary handle already offered stays on
  // the port until the pool takes it, so the pool input holds its payload.
  assign free_pick_reloc = reloc_free_valid && !free_keep_fetch_q;
  assign pool_free_valid = reloc_free_valid || fetch_free_valid;
  assign pool_free = free_pick_reloc ? reloc_free : fetch_free;
  assign reloc_free_ready = pool_free_ready && !free_keep_fetch_q;
  assign fetch_free_ready = pool_free_ready && !free_pick_reloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_keep_fetch_q <= 1'b0;
    end else begin
      free_keep_fetch_q <= fetch_free_valid && !free_pick_reloc && !pool_free_ready;
    end
  end

  mdn_gc_pool u_pool (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .pop_valid_o   (pool_pop_valid),
      .pop_ready_i   (pool_pop_ready),
      .pop_o         (pool_pop),
      .free_valid_i  (pool_free_valid),
      .free_ready_o  (pool_free_ready),
      .free_i        (pool_free),
      .page_valid_i  (gc_done_valid_i),
      .page_ready_o  (gc_done_ready_o),
      .page_i        (gc_done_i),
      .fwd_valid_i   (gc_fwd_valid_i),
      .fwd_handle_i  (gc_fwd_handle_i),
      .rel_valid_i,
      .rel_ready_o,
      .rel_i,
      .pinned_valid_o(pinned_valid),
      .pinned_o      (pinned),
      .pinned_room_i (!err_hold_q[ErrPinned]),
      .stray_valid_o (stray_valid),
      .stray_o       (stray),
      .stray_room_i  (!err_hold_q[ErrStray]),
      .full_o        (pool_full)
  );

  mdn_gc_erase u_erase (
      .clk_i,
      .rst_ni,
      .victim_valid_i(victim_valid),
      .victim_ready_o(victim_ready),
      .victim_i      (victim),
      .view_valid_i  (view_valid),
      .view_first_i  (view_first),
      .view_last_i   (view_last),
      .view_base_i   (view_base),
      .view_count_i  (view_count),
      .stamp_next_i,
      .stamp_oldest_i,
      .clean_pass_req_o  (erase_clean_req),
      .clean_pass_start_i,
      .clean_pass_end_i,
      .erase_valid_o,
      .erase_ready_i,
      .erase_o,
      .erase_cpl_valid_i,
      .erase_cpl_ready_o,
      .erase_cpl_i,
      .erased_valid_o,
      .erased_ready_i,
      .erased_o,
      .free_slots_o  (erase_free_slots),
      .err_valid_o   (erase_err_valid),
      .err_o         (erase_err),
      .err_room_i    (!err_hold_q[ErrErase]),
      .evt_erase_o,
      .idle_o        (erase_idle)
  );

  // Erases and L2P walks share the clean passes of the map cache
  assign clean_pass_req_o = erase_clean_req || fetch_clean_req;

  // ---------------------------------------------------------------------------
  // Address read port
  // ---------------------------------------------------------------------------

  // Keep the owner until its request is taken
  assign rd_pick_reloc = rd_locked_q ? rd_owner_q : !fetch_rd_valid;
  assign rd_valid_o = rd_pick_reloc ? reloc_rd_valid : fetch_rd_valid;
  assign rd_o = rd_pick_reloc ? reloc_rd : fetch_rd;
  assign fetch_rd_ready = rd_ready_i && !rd_pick_reloc;
  assign reloc_rd_ready = rd_ready_i && rd_pick_reloc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_locked_q <= 1'b0;
      rd_owner_q  <= 1'b0;
    end else begin
      rd_locked_q <= rd_valid_o && !rd_ready_i;
      rd_owner_q  <= rd_pick_reloc;
    end
  end

  // Results go by the summary bit of the context
  assign fetch_cpl_valid = rd_cpl_valid && rd_cpl_i.ctx[RdCtxSummaryBit];
  assign reloc_cpl_valid = rd_cpl_valid && !rd_cpl_i.ctx[RdCtxSummaryBit];
  assign rd_cpl_ready_o = active_q &&
      (rd_cpl_i.ctx[RdCtxSummaryBit] ? fetch_cpl_ready : reloc_cpl_ready);
  assign fetch_recon_valid = recon_cpl_valid && recon_cpl_i.ctx[RdCtxSummaryBit];
  assign reloc_recon_valid = recon_cpl_valid && !recon_cpl_i.ctx[RdCtxSummaryBit];
  assign recon_cpl_ready_o = active_q &&
      (recon_cpl_i.ctx[RdCtxSummaryBit] ? fetch_recon_ready : reloc_recon_ready);

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  assign err_in_valid = {
    stray_valid, erase_err_valid, pinned_valid, reloc_err_valid, fetch_err_valid
  };
  assign err_in[ErrFetch] = fetch_err;
  assign err_in[ErrReloc] = reloc_err;
  // Mark a handle kept out for good in bit 31, which a stray release's handle never sets
  assign err_in[ErrPinned] = '{code: ERR_GC_PINNED, info: {1'b1, 31'(pinned)}};
  assign err_in[ErrErase] = erase_err;
  assign err_in[ErrStray] = '{code: ERR_GC_PINNED, info: 32'(stray)};

  // Keep the source offered to the queue until the queue takes it, so that the entry stays stable
  // while a source of higher priority fills its slot
  always_comb begin
    err_push = 1'b0;
    err_sel  = '0;
    for (int source = NumErrSources - 1; source >= 0; source--) begin
      if (err_hold_q[source]) begin
        err_push = 1'b1;
        err_sel  = ErrSelW'(source);
      end
    end
    if (err_stall_q) begin
      err_push = 1'b1;
      err_sel  = err_sel_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_stall_q <= 1'b0;
      err_sel_q   <= '0;
    end else begin
      err_stall_q <= err_push && !err_push_ready;
      err_sel_q   <= err_sel;
    end
  end

  // Hold one entry per source. Every source waits until its slot is empty, so no entry is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q <= '0;
      // Reset the spare slots too, so the read below stays inside the array
      for (int unsigned source = 0; source < ErrSlots; source++) begin
        err_entry_q[source] <= '0;
      end
    end else begin
      if (err_push && err_push_ready) begin
        err_hold_q[err_sel] <= 1'b0;
      end
      for (int unsigned source = 0; source < NumErrSources; source++) begin
        if (err_in_valid[source]) begin
          err_hold_q[source]  <= 1'b1;
          err_entry_q[source] <= err_in[source];
        end
      end
    end
  end

  mdn_fifo #(
      .Width($bits(err_entry_t)),
      .Depth(ErrDepth)
  ) u_err_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_data_i(err_entry_t'({
        ERR_SRC_GC, err_entry_q[err_sel].code, err_entry_q[err_sel].info
      })),
      .pop_valid_o(err_valid_o),
      .pop_ready_i(err_ready_i),
      .pop_data_o(err_o),
      .count_o(unused_err_count)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign unused_err = ^{unused_err_count, unused_next_limit};

  // Nothing left to hand to the GC stream, so it may close on quiesce
  assign feed_idle_o = fetch_idle && reloc_idle && policy_feed_idle;

  assign engine_idle = fetch_idle && reloc_idle && erase_idle && pool_full;
  assign idle_o = policy_idle && !err_valid_o && (err_hold_q == '0) && !pinned_valid;

  `MDN_ASSERT_HANDSHAKE(mdn_gc_claim, claim_valid_o, claim_ready_i, claim_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_rd, rd_valid_o, rd_ready_i, rd_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_job, job_valid_i, job_ready_o, job_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT(mdn_gc_fetch_err_kept, fetch_err_valid |-> !err_hold_q[ErrFetch])
  `MDN_ASSERT(mdn_gc_reloc_err_kept, reloc_err_valid |-> !err_hold_q[ErrReloc])
  `MDN_ASSERT(mdn_gc_pinned_kept, pinned_valid |-> !err_hold_q[ErrPinned])
  `MDN_ASSERT(mdn_gc_erase_err_kept, erase_err_valid |-> !err_hold_q[ErrErase])
  `MDN_ASSERT_HANDSHAKE(mdn_gc_erased, erased_valid_o, erased_ready_i, erased_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_rd_cpl, rd_cpl_valid_i, rd_cpl_ready_o, rd_cpl_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_recon_cpl, recon_cpl_valid_i, recon_cpl_ready_o, recon_cpl_i)
  `MDN_ASSERT(mdn_gc_stray_kept, err_in_valid[ErrStray] |-> !err_hold_q[ErrStray])

endmodule
