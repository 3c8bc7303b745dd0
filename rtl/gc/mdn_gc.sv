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

    // Host credits of the allocator
    output logic                   credit_valid_o,
    output logic [ValidCountW-1:0] credit_o,
    input  logic                   credit_wait_i,

    // Members of the superblock opened last by the allocator
    input logic               opened_valid_i,
    input logic [NumDies-1:0] opened_member_i,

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

    // DRAM read port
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
  localparam int unsigned ErrStray = 4;
  localparam int unsigned SpreadW = EraseCountW;
  localparam int unsigned VictimCountW = EraseIdxW + 1;
  localparam logic [BlockW:0] FreeKeep = 2;
  localparam int unsigned RebuildSlots = 4;
  localparam int unsigned RebuildSlotW = $clog2(RebuildSlots + 1);
  localparam int unsigned RebuildIdxW = $clog2(RebuildSlots);
  localparam int unsigned NeedW = 2;
  localparam int unsigned NeedSumW = $clog2(3 * NumEraseSlots + 1);

  // Scan
  logic view_valid;
  logic view_first;
  logic view_last;
  logic [BlockW-1:0] view_base;
  logic [SbPerWord-1:0][ValidCountW-1:0] view_count;
  logic pass_valid;
  gc_pass_t pass;

  // Policy
  logic p1_valid_q;
  gc_pass_t p1_pass_q;
  logic [SpreadW-1:0] p1_spread_q;
  logic p2_valid_q;
  gc_pass_t p2_pass_q;
  logic p2_spread_over_q;
  logic p2_below_start_q;
  logic below_start_q;
  logic free_low_q;
  logic victim_due_q;
  logic rebuild_hold;
  logic rebuild_wait_q;
  logic rebuild_turn_q;
  logic rebuild_turn;
  logic p2_ratio_met_q;
  logic p2_gains_q;
  logic space_known;
  logic [ValidCountW-1:0] gain_limit;
  logic [ValidCountW-1:0] capacity;
  logic [NeedW-1:0] p1_need_normal_q;
  logic [NeedW-1:0] p1_need_wl_q;
  logic [NeedW-1:0] p2_need_normal_q;
  logic [NeedW-1:0] p2_need_wl_q;
  logic p2_space_normal_q;
  logic p2_space_wl_q;
  logic space_ok;
  logic [NeedW-1:0] claim_need_q;
  logic [NeedSumW-1:0] need_sum_q;
  logic [NumEraseSlots-1:0] need_valid_q;
  logic [NumEraseSlots-1:0][BlockW-1:0] need_sb_q;
  logic [NumEraseSlots-1:0][NeedW-1:0] need_q;
  logic victim_exit;
  logic [NumEraseSlots-1:0] exit_hit;
  logic [NeedW-1:0] exit_need;
  logic [EraseIdxW-1:0] need_free_slot;
  logic wl_due;
  logic normal_ok;
  logic pick_want;
  logic no_space_check;
  logic no_space_seen_q;
  logic no_space_q;
  logic [7:0] normals_q;
  logic can_pick;
  logic pick_wl;
  logic pick_normal;
  logic claim_valid_q;
  sb_claim_t claim_q;
  logic claim_wl_q;
  logic [ValidCountW-1:0] claim_count_q;
  logic claim_wait_q;
  logic vjob_valid_q;
  gc_job_t vjob_q;
  logic [VictimCountW-1:0] victims_q;
  logic [VictimCountW-1:0] erase_free_slots;
  logic granted;
  logic evt_victim_q;
  gc_claim_kind_e claim_kind_q;

  // Rebuild job and its claim
  logic rjob_valid_q;
  reloc_job_t rjob_q;
  logic rjob_claimed_q;
  logic rjob_refused_q;
  logic rjob_enter;
  logic take_load;
  logic return_load;
  logic return_sent_q;
  logic return_done_q;
  logic [RebuildSlots-1:0] held_q;
  logic [RebuildSlotW-1:0] held_count_q;
  logic held_push;
  logic held_pop;
  logic engine_done_valid;
  logic engine_done_ready;
  reloc_done_t engine_done;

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

  // Read port
  logic rd_owner_q;
  logic rd_locked_q;
  logic rd_pick_reloc;

  // Transfers in only from the cycle after reset
  logic active_q;
  logic job_in_valid;
  logic claim_rsp_valid;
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
  logic err_push_ready;
  logic [15:0] err_dropped_q;
  logic [$clog2(ErrDepth+1)-1:0] unused_err_count;
  logic unused_pass;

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

  assign job_in_valid = job_valid_i && active_q;
  assign claim_rsp_valid = claim_rsp_valid_i && active_q;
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
      .view_valid_o(view_valid),
      .view_first_o(view_first),
      .view_last_o (view_last),
      .view_base_o (view_base),
      .view_count_o(view_count),
      .pass_valid_o(pass_valid),
      .pass_o      (pass)
  );

  // Superblocks of the GC stream that a victim's valid units can fill, counted up to three
  function automatic logic [NeedW-1:0] need_of(input logic [ValidCountW-1:0] count,
                                               input logic known,
                                               input logic [ValidCountW-1:0] sb_units);
    if (!known || (count <= sb_units)) begin
      need_of = NeedW'(1);
    end else if ({1'b0, count} <= {sb_units, 1'b0}) begin
      need_of = NeedW'(2);
    end else begin
      need_of = NeedW'(3);
    end
  endfunction

  // Spread of the erase counts and space for the candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_pass_q <= '0;
      p1_spread_q <= '0;
      p1_need_normal_q <= '0;
      p1_need_wl_q <= '0;
      p2_need_normal_q <= '0;
      p2_need_wl_q <= '0;
      p2_space_normal_q <= 1'b0;
      p2_space_wl_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_pass_q <= '0;
      p2_spread_over_q <= 1'b0;
      p2_below_start_q <= 1'b0;
      p2_ratio_met_q <= 1'b0;
      p2_gains_q <= 1'b0;
    end else begin
      p1_valid_q <= pass_valid;
      if (pass_valid) begin
        p1_pass_q <= pass;
        p1_spread_q <= pass.wear_max - pass.wear_min;
        p1_need_normal_q <= need_of(pass.normal_count, space_known, capacity);
        p1_need_wl_q <= need_of(pass.wl_count, space_known, capacity);
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_pass_q <= p1_pass_q;
        p2_spread_over_q <= p1_pass_q.wear_valid && (p1_spread_q > cfg_i.wl_threshold);
        p2_below_start_q <= (free_count_i <= cfg_i.gc_start) ||
            (rebuild_wait_q && (free_count_i <= FreeKeep));
        p2_ratio_met_q <= (normals_q >= cfg_i.wl_ratio);
        p2_gains_q <= !space_known || (p1_pass_q.normal_count <= gain_limit);
        p2_need_normal_q <= p1_need_normal_q;
        p2_need_wl_q <= p1_need_wl_q;
        p2_space_normal_q <= (need_sum_q == '0) ||
            ((BlockW + 1)'(need_sum_q + NeedSumW'(p1_need_normal_q)) <= free_count_i);
        p2_space_wl_q <= (need_sum_q == '0) ||
            ((BlockW + 1)'(need_sum_q + NeedSumW'(p1_need_wl_q)) <= free_count_i);
      end
    end
  end

  // Pick at most one victim per pass
  // A rebuild job held at the reserve keeps getting victims while quiescing, because it was
  // offered before the quiesce and holds IDLE low until it ends.
  assign can_pick = cfg_i.enable && (!cfg_i.quiesce || (rebuild_wait_q && free_low_q)) &&
      p2_valid_q && !claim_valid_q && !claim_wait_q && !return_load &&
      !vjob_valid_q && fetch_job_ready && (victims_q < erase_free_slots) && space_ok;
  assign wl_due = p2_pass_q.wl_valid && p2_spread_over_q && p2_ratio_met_q && !credit_wait_i;
  assign pick_wl = wl_due && p2_below_start_q && !rebuild_turn &&
      !(p2_pass_q.normal_valid && p2_pass_q.normal_flagged);
  assign pick_normal = p2_pass_q.normal_valid &&
      (p2_pass_q.normal_flagged || (p2_below_start_q && !rebuild_turn && !pick_wl && p2_gains_q));
  assign space_ok = pick_wl ? p2_space_wl_q : p2_space_normal_q;

  assign claim_valid_o = claim_valid_q;
  assign claim_o = claim_q;
  assign claim_rsp_ready_o = active_q;
  assign granted = claim_rsp_valid && claim_rsp_i.granted && (claim_kind_q == CLAIM_VICTIM);

  // Return a finished rebuild job's superblock first, then pick, then take a rebuild job
  assign return_load = !claim_valid_q && !claim_wait_q && engine_done_valid && held_q[0] &&
      !return_sent_q;
  assign take_load = !claim_valid_q && !claim_wait_q && !return_load && !(can_pick && (pick_wl ||
      pick_normal)) && rjob_valid_q && !rjob_claimed_q && !rjob_refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_q <= '0;
      claim_wl_q <= 1'b0;
      claim_count_q <= '0;
      claim_need_q <= '0;
      claim_wait_q <= 1'b0;
      claim_kind_q <= CLAIM_VICTIM;
      vjob_valid_q <= 1'b0;
      vjob_q <= '0;
      normals_q <= '0;
      victims_q <= '0;
      evt_victim_q <= 1'b0;
    end else begin
      evt_victim_q <= 1'b0;
      if (return_load) begin
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: engine_done.sb, from_state: SB_RELOCATING, to_state: SB_CLOSED};
        claim_kind_q <= CLAIM_RETURN;
      end else if (take_load) begin
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: rjob_q.sb, from_state: SB_CLOSED, to_state: SB_RELOCATING};
        claim_kind_q <= CLAIM_TAKE;
      end else if (can_pick && p2_below_start_q && pick_wl) begin
        claim_kind_q <= CLAIM_VICTIM;
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: p2_pass_q.wl_sb, from_state: SB_CLOSED, to_state: SB_RELOCATING};
        claim_wl_q <= 1'b1;
        claim_count_q <= p2_pass_q.wl_count;
        claim_need_q <= p2_need_wl_q;
      end else if (can_pick && pick_normal) begin
        claim_kind_q <= CLAIM_VICTIM;
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: p2_pass_q.normal_sb, from_state: SB_CLOSED, to_state: SB_RELOCATING};
        claim_wl_q <= 1'b0;
        claim_count_q <= p2_pass_q.normal_count;
        claim_need_q <= p2_need_normal_q;
      end
      if (claim_valid_q && claim_ready_i) begin
        claim_valid_q <= 1'b0;
        claim_wait_q  <= 1'b1;
      end

      // A refused claim is dropped; the next pass decides again
      if (claim_rsp_valid) begin
        claim_wait_q <= 1'b0;
        if (claim_rsp_i.granted && (claim_kind_q == CLAIM_VICTIM)) begin
          vjob_valid_q <= 1'b1;
          vjob_q <= '{
              job: '{
                  kind: JOB_VICTIM,
                  sb: claim_q.sb,
                  row_first: '0,
                  row_last: '1,
                  die_filter_en: 1'b0,
                  die_filter: '0
              },
              valid_count: claim_count_q,
              refused: 1'b0
          };
          evt_victim_q <= 1'b1;
          if (claim_wl_q) begin
            normals_q <= '0;
          end else if (normals_q != '1) begin
            normals_q <= normals_q + 1'b1;
          end
        end
      end
      if (vjob_valid_q && fetch_job_ready) begin
        vjob_valid_q <= 1'b0;
      end
      victims_q <= victims_q + VictimCountW'(granted) - VictimCountW'(victim_valid && victim_ready);
    end
  end

  assign evt_victim_o = evt_victim_q;

  // Keep free superblocks for the victims in the engine
  // A victim is erased only once all its units are placed, so victims that together need more
  // than the free superblocks stop the GC stream for good. Each victim reserves the GC
  // superblocks its valid units fill, up to three, which can be more than one once dies have
  // failed since it was written. A victim with nothing left to relocate can pass to the erase
  // stage ahead of older ones, so its need is found by its superblock.
  assign victim_exit  = victim_valid && victim_ready;

  always_comb begin
    exit_need = '0;
    need_free_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      exit_hit[slot] = need_valid_q[slot] && (need_sb_q[slot] == victim.sb);
      if (exit_hit[slot]) begin
        exit_need = need_q[slot];
      end
      if (!need_valid_q[slot]) begin
        need_free_slot = EraseIdxW'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_sum_q <= '0;
      need_valid_q <= '0;
      need_sb_q <= '0;
      need_q <= '0;
    end else begin
      if (victim_exit) begin
        need_valid_q <= need_valid_q & ~exit_hit;
      end
      if (granted) begin
        need_valid_q[need_free_slot] <= 1'b1;
        need_sb_q[need_free_slot] <= claim_q.sb;
        need_q[need_free_slot] <= claim_need_q;
      end
      need_sum_q <= need_sum_q + (granted ? NeedSumW'(claim_need_q) : '0) -
          (victim_exit ? NeedSumW'(exit_need) : '0);
    end
  end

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

  // Flag a want of space that no victim can give
  // The flag changes only at a pass end with no victim in the unit, because a victim in flight
  // still frees a superblock, and it is set only after two such passes in a row, so that a free
  // count not yet raised by the last erase does not set it.
  assign normal_ok = p2_pass_q.normal_flagged || p2_gains_q;
  assign pick_want = p2_below_start_q && (!cfg_i.quiesce || (rebuild_wait_q && free_low_q));
  assign no_space_check = p2_valid_q && (victims_q == '0) && erase_idle && !claim_valid_q &&
      !claim_wait_q && !vjob_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_space_seen_q <= 1'b0;
      no_space_q <= 1'b0;
    end else if (!cfg_i.enable || granted) begin
      no_space_seen_q <= 1'b0;
      no_space_q <= 1'b0;
    end else if (no_space_check) begin
      no_space_seen_q <= pick_want && p2_pass_q.normal_valid && !normal_ok && !wl_due;
      no_space_q <= pick_want && p2_pass_q.normal_valid && !normal_ok && !wl_due && no_space_seen_q;
    end
  end

  assign no_space_o = no_space_q;

  // Owe a victim pick while at or below the start level
  // A pass end that could pick clears the debt for one cycle, so a rebuild job can enter only
  // where no victim was found. The free count of two or less is kept for the GC stream's own
  // superblocks, so rebuild jobs wait there until victims have freed more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_start_q <= 1'b0;
      free_low_q <= 1'b0;
      victim_due_q <= 1'b0;
    end else begin
      below_start_q <= cfg_i.enable && !cfg_i.quiesce && (free_count_i <= cfg_i.gc_start);
      free_low_q <= (free_count_i <= FreeKeep);
      victim_due_q <= below_start_q && !(p2_valid_q && can_pick);
    end
  end

  assign rebuild_hold = free_low_q ||
      (below_start_q && ((victim_due_q && !rebuild_turn) || claim_valid_q || claim_wait_q));

  // Note a rebuild job waiting for space and whose turn it is
  // A waiting job makes the policy pick at the reserve whatever GC_START is. After each victim
  // granted while a job waits, the job goes next once the free count is above the reserve, so a
  // stream of normal victims cannot starve the rebuild.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_wait_q <= 1'b0;
      rebuild_turn_q <= 1'b0;
    end else begin
      rebuild_wait_q <= job_in_valid || rjob_valid_q;
      if (granted && rebuild_wait_q) begin
        rebuild_turn_q <= 1'b1;
      end
      if (rjob_enter || !rebuild_wait_q) begin
        rebuild_turn_q <= 1'b0;
      end
    end
  end

  assign rebuild_turn = rebuild_turn_q && !free_low_q;

  // Take a rebuild job and claim its superblock from closed to relocating
  // The claim keeps the superblock from being picked and erased under the job. A refused claim
  // means that a victim job owns the superblock, and the job still passes through the engine,
  // reading no summary page, so that it ends in order with the rebuild jobs ahead of it.
  assign job_ready_o = !rjob_valid_q && !rebuild_hold && active_q;
  assign rjob_enter = rjob_valid_q && (rjob_claimed_q || rjob_refused_q) && !vjob_valid_q &&
      !rebuild_hold && fetch_job_ready && (held_count_q < RebuildSlotW'(RebuildSlots));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rjob_valid_q <= 1'b0;
      rjob_q <= '0;
      rjob_claimed_q <= 1'b0;
      rjob_refused_q <= 1'b0;
    end else begin
      if (job_in_valid && job_ready_o) begin
        rjob_valid_q <= 1'b1;
        rjob_q <= job_i;
        rjob_claimed_q <= 1'b0;
        rjob_refused_q <= 1'b0;
      end
      if (claim_rsp_valid && (claim_kind_q == CLAIM_TAKE)) begin
        rjob_claimed_q <= claim_rsp_i.granted;
        rjob_refused_q <= !claim_rsp_i.granted;
      end
      if (rjob_enter) begin
        rjob_valid_q <= 1'b0;
      end
    end
  end

  // Victims go ahead of rebuild jobs
  assign fetch_job_valid = vjob_valid_q || rjob_enter;
  assign fetch_job = vjob_valid_q ? vjob_q : '{
          job: rjob_q,
          valid_count: '0,
          refused: rjob_refused_q
      };

  // Note in job order which rebuild jobs hold their superblock
  assign held_push = rjob_enter;
  assign held_pop = engine_done_valid && engine_done_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_count_q <= '0;
      return_sent_q <= 1'b0;
      return_done_q <= 1'b0;
    end else begin
      if (held_pop) begin
        held_q <= held_q >> 1;
      end
      if (held_push) begin
        held_q[RebuildIdxW'(held_count_q-RebuildSlotW'(held_pop))] <= rjob_claimed_q;
      end
      held_count_q <= held_count_q + RebuildSlotW'(held_push) - RebuildSlotW'(held_pop);
      if (return_load) begin
        return_sent_q <= 1'b1;
      end
      if (claim_rsp_valid && (claim_kind_q == CLAIM_RETURN)) begin
        return_done_q <= 1'b1;
      end
      if (held_pop) begin
        return_sent_q <= 1'b0;
        return_done_q <= 1'b0;
      end
    end
  end

  // Report a rebuild job once its superblock is closed again
  assign job_done_valid_o = engine_done_valid && (!held_q[0] || return_done_q);
  assign job_done_o = engine_done;
  assign engine_done_ready = job_done_ready_i && (!held_q[0] || return_done_q);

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
      .victim_valid_o   (victim_valid),
      .victim_ready_i   (victim_ready),
      .victim_o         (victim),
      .job_done_valid_o (engine_done_valid),
      .job_done_ready_i (engine_done_ready),
      .job_done_o       (engine_done),
      .err_valid_o      (reloc_err_valid),
      .err_o            (reloc_err),
      .evt_reloc_o,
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
      .evt_erase_o,
      .idle_o        (erase_idle)
  );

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
  assign err_in[0] = fetch_err;
  assign err_in[1] = reloc_err;
  assign err_in[2] = '{code: ERR_GC_PINNED, info: 32'(pinned)};
  assign err_in[3] = erase_err;
  assign err_in[ErrStray] = '{code: ERR_GC_PINNED, info: 32'(stray)};

  always_comb begin
    err_push = 1'b0;
    err_sel  = '0;
    for (int source = NumErrSources - 1; source >= 0; source--) begin
      if (err_hold_q[source]) begin
        err_push = 1'b1;
        err_sel  = ErrSelW'(source);
      end
    end
  end

  // Hold one entry per source; a new one while it is held is dropped and counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q <= '0;
      err_dropped_q <= '0;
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
          if (!err_hold_q[source] || (err_push && err_push_ready && (err_sel == ErrSelW'(source)))) begin
            err_hold_q[source]  <= 1'b1;
            err_entry_q[source] <= err_in[source];
          end else if (err_dropped_q != '1) begin
            err_dropped_q <= err_dropped_q + 1'b1;
          end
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

  assign unused_pass = ^{p2_pass_q, unused_err_count, err_dropped_q};

  // Nothing left to hand to the GC stream, so it may close on quiesce
  assign feed_idle_o = fetch_idle && reloc_idle && !claim_valid_q && !claim_wait_q && !vjob_valid_q &&
      !job_valid_i && !rjob_valid_q;

  assign idle_o = fetch_idle && reloc_idle && erase_idle && pool_full && !claim_valid_q &&
      !claim_wait_q &&
      !vjob_valid_q && !rjob_valid_q && (held_count_q == '0) && !err_valid_o && (err_hold_q == '0);

  `MDN_ASSERT_HANDSHAKE(mdn_gc_claim, claim_valid_o, claim_ready_i, claim_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_rd, rd_valid_o, rd_ready_i, rd_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_job, job_valid_i, job_ready_o, job_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_erased, erased_valid_o, erased_ready_i, erased_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_rd_cpl, rd_cpl_valid_i, rd_cpl_ready_o, rd_cpl_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_recon_cpl, recon_cpl_valid_i, recon_cpl_ready_o, recon_cpl_i)
  `MDN_ASSERT(mdn_gc_claim_rsp_expected, claim_rsp_valid_i |-> claim_wait_q)
  `MDN_ASSERT(mdn_gc_claim_rsp_sb, claim_rsp_valid_i |-> claim_rsp_i.sb == claim_q.sb)
  `MDN_ASSERT(mdn_gc_victims_bound, victims_q <= VictimCountW'(NumEraseSlots))
  `MDN_ASSERT(mdn_gc_need_exit, victim_valid |-> $onehot(exit_hit))
  `MDN_ASSERT(mdn_gc_need_room, granted |-> !need_valid_q[need_free_slot])
  `MDN_ASSERT(mdn_gc_need_empty, (need_valid_q == '0) == (need_sum_q == '0))
  `MDN_ASSERT(mdn_gc_stray_kept, err_in_valid[ErrStray] |-> !err_hold_q[ErrStray])
  `MDN_ASSERT(mdn_gc_held_bound, held_count_q <= RebuildSlotW'(RebuildSlots))
  `MDN_ASSERT(mdn_gc_held_done, engine_done_valid |-> held_count_q != '0)
  `MDN_ASSERT(mdn_gc_return_granted,
              claim_rsp_valid_i && (claim_kind_q == CLAIM_RETURN) |-> claim_rsp_i.granted)

endmodule
