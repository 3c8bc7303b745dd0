// NAND scheduler

`include "mdn_assert.svh"

module mdn_sched
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Host reads
    input  logic    host_rd_valid_i,
    output logic    host_rd_ready_o,
    input  rd_req_t host_rd_i,
    output logic    host_cpl_valid_o,
    input  logic    host_cpl_ready_i,
    output rd_cpl_t host_cpl_o,

    // Reads by address (GC, reconstruction, rebuild)
    input  logic    addr_rd_valid_i,
    output logic    addr_rd_ready_o,
    input  rd_req_t addr_rd_i,
    output logic    addr_cpl_valid_o,
    input  logic    addr_cpl_ready_i,
    output rd_cpl_t addr_cpl_o,

    // Member reads of reconstructions, on a port of their own so that no
    // other read can stand in front of them
    input  logic    recon_rd_valid_i,
    output logic    recon_rd_ready_o,
    input  rd_req_t recon_rd_i,

    // Sectors for reconstruction
    output logic       recon_valid_o,
    input  logic       recon_ready_i,
    output recon_req_t recon_o,

    // Programs from the streams and from the parity pool
    input  logic       prog_valid_i,
    output logic       prog_ready_o,
    input  prog_desc_t prog_i,
    input  logic       par_prog_valid_i,
    output logic       par_prog_ready_o,
    input  prog_desc_t par_prog_i,
    output logic       prog_cpl_valid_o,
    input  logic       prog_cpl_ready_i,
    output prog_cpl_t  prog_cpl_o,
    input  logic       fail_clear_valid_i,
    output logic       fail_clear_ready_o,
    input  page_addr_t fail_clear_i,

    // Lookups of pages whose program has not reported ok
    input  logic       pend_req_valid_i,
    output logic       pend_req_ready_o,
    input  page_addr_t pend_req_i,
    output logic       pend_rsp_valid_o,
    output logic       pend_rsp_pending_o,
    output logic       pend_rsp_program_o,

    // Erases
    input  logic       erase_valid_i,
    output logic       erase_ready_o,
    input  erase_req_t erase_i,
    output logic       erase_cpl_valid_o,
    input  logic       erase_cpl_ready_i,
    output erase_cpl_t erase_cpl_o,

    // GC handles given to host reads
    output logic               gc_fwd_valid_o,
    output logic [HandleW-1:0] gc_fwd_handle_o,

    // Refresh flags
    output logic     refresh_valid_o,
    input  logic     refresh_ready_i,
    output sb_flag_t refresh_o,

    // Channel ports
    output logic      [NumChannels-1:0] chan_cmd_valid_o,
    input  logic      [NumChannels-1:0] chan_cmd_ready_i,
    output chan_cmd_t [NumChannels-1:0] chan_cmd_o,
    input  logic      [NumChannels-1:0] chan_cpl_valid_i,
    output logic      [NumChannels-1:0] chan_cpl_ready_o,
    input  chan_cpl_t [NumChannels-1:0] chan_cpl_i,

    // Die failure control and status
    input  logic               die_declare_valid_i,
    input  logic [   DieW-1:0] die_declare_i,
    input  logic               die_clear_valid_i,
    input  logic [   DieW-1:0] die_clear_i,
    output logic [NumDies-1:0] die_failed_mask_o,
    output logic [NumDies-1:0] die_excl_mask_o,
    output logic               die_fail_evt_o,
    output logic [   DieW-1:0] die_fail_evt_die_o,
    input  logic [   DieW-1:0] die_sel_i,
    output logic [        7:0] die_fail_count_o,

    // Events, status and error log
    output logic       evt_read_o,
    output logic       evt_program_o,
    output logic       evt_erase_o,
    output logic       idle_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o,

    // Dies whose next program can be taken at once
    output logic [NumDies-1:0] prog_room_o
);

  logic                            hrd_valid;
  rd_req_t                         hrd;
  logic                            hrd_pop;
  logic                            ard_valid;
  rd_req_t                         ard;
  logic                            ard_pop;
  logic                            rrd_valid;
  rd_req_t                         rrd;
  logic                            rrd_pop;
  logic                            prog_valid;
  prog_desc_t                      prog;
  logic                            prog_pop;
  logic                            par_valid;
  prog_desc_t                      par;
  logic                            par_pop;
  logic                            erase_valid;
  erase_req_t                      erase;
  logic                            erase_pop;
  logic                            clear_valid;
  page_addr_t                      clear;
  logic                            clear_pop;
  logic       [               1:0] hrd_count;
  logic       [               1:0] ard_count;
  logic       [               1:0] rrd_count;
  logic                            prog_empty;
  logic       [       NumDies-1:0] rec_full;
  logic       [       NumDies-1:0] prog_waiting;
  logic                            prog_spare;
  logic                            par_spare_unused;
  logic       [       NumDies-1:0] prog_room_q;
  logic                            par_empty;
  logic       [       NumDies-1:0] par_waiting;
  logic                            par_hrd_unused;
  logic                            par_ard_unused;
  logic                            par_lookup_hit;
  logic                            prog_lookup_hit;
  logic                            pend_intake_hit;
  logic       [$clog2(ProgIntakeDepth+1)-1:0] prog_alloc_count;
  logic       [ $clog2(ParIntakeDepth+1)-1:0] par_alloc_unused;
  logic       [    ProgPoolIdxW:0] pg_np_count;
  logic       [  ProgPoolIdxW+1:0] pool_committed;
  logic                            push_ok_q;
  logic                            erase_ok_q;
  logic                            pool_room_q;
  logic       [               1:0] erase_count;
  logic       [               1:0] clear_count;

  logic                            hrd_waits;
  logic                            ard_waits;

  logic       [   NumChannels-1:0] cpl_valid;
  logic       [   NumChannels-1:0] cpl_take;
  chan_cpl_t  [   NumChannels-1:0] cpl;
  logic       [   NumChannels-1:0] cpl_empty;
  out_use_t                        b_use;
  logic       [      ChanIdxW-1:0] b_chan;
  out_use_t                        c_use;
  logic       [      ChanIdxW-1:0] c_chan;
  out_use_t                        space;
  logic                            rep_room_prog;
  logic                            rep_room_erase;
  logic       [   NumChannels-1:0] chan_space;
  logic                            c_valid;
  out_info_t                       c_info;
  rd_desc_t                        c_rd_desc;
  handles_t                        c_rd_handle;
  prog_desc_t                      c_pg_desc;
  logic                            core_idle;
  logic                            rd_late_free;
  logic                            hold_push;
  logic       [SectorsPerPage-1:0] hold_push_mask;
  logic                            hold_push_failed;
  logic                            hold_push_cpl;
  logic                            hold_push_refresh;
  logic                            hold_push_recon;
  logic                            hold_valid;
  logic                            hold_host_cpl;
  logic                            hold_addr_cpl;
  logic                            out_idle;
  logic                            pend_port_free;
  logic                            pend_rd;
  logic       [       DieIdxW-1:0] pend_rd_die;
  logic       [       DieIdxW-1:0] pend_cmp_die;
  page_addr_t                      pend_cmp_addr;
  rec_addr_t                       pend_rec;
  logic       [ RecordsPerDie-1:0] pend_rec_valid;

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  mdn_fifo #(
      .Width($bits(rd_req_t)),
      .Depth(2)
  ) u_host_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(host_rd_valid_i),
      .push_ready_o(host_rd_ready_o),
      .push_data_i (host_rd_i),
      .pop_valid_o (hrd_valid),
      .pop_ready_i (hrd_pop),
      .pop_data_o  (hrd),
      .count_o     (hrd_count)
  );

  mdn_fifo #(
      .Width($bits(rd_req_t)),
      .Depth(2)
  ) u_addr_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(addr_rd_valid_i),
      .push_ready_o(addr_rd_ready_o),
      .push_data_i (addr_rd_i),
      .pop_valid_o (ard_valid),
      .pop_ready_i (ard_pop),
      .pop_data_o  (ard),
      .count_o     (ard_count)
  );

  mdn_fifo #(
      .Width($bits(rd_req_t)),
      .Depth(2)
  ) u_recon_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(recon_rd_valid_i),
      .push_ready_o(recon_rd_ready_o),
      .push_data_i (recon_rd_i),
      .pop_valid_o (rrd_valid),
      .pop_ready_i (rrd_pop),
      .pop_data_o  (rrd),
      .count_o     (rrd_count)
  );

  // Take programs into an intake that lets a program whose die has a free record pass those
  // that wait for one. Reads of a page still waiting here wait with it, because the allocator
  // sends the page's map updates once the intake has taken its descriptor.
  mdn_sched_intake #(
      .Depth(ProgIntakeDepth)
  ) u_prog_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(prog_valid_i),
      .push_ready_o(prog_ready_o),
      .push_i      (prog_i),
      .push_en_i   (push_ok_q || prog_i.rewrite),
      .rec_full_i  (rec_full),
      .pop_valid_o (prog_valid),
      .pop_o       (prog),
      .pop_ready_i (prog_pop),
      .hrd_addr_i  (hrd.addr),
      .hrd_wait_o  (hrd_waits),
      .ard_addr_i  (ard.addr),
      .ard_wait_o  (ard_waits),
      .lookup_addr_i(pend_cmp_addr),
      .lookup_hit_o(prog_lookup_hit),
      .die_wait_o  (prog_waiting),
      .spare_o     (prog_spare),
      .empty_o     (prog_empty),
      .alloc_count_o(prog_alloc_count)
  );

  // Show every die as free for programs while the intake has two free entries, and then only
  // the dies with a free record and no program or parity program waiting for one. The last entry
  // is thus kept for a program that leaves at once. The register is a cycle late, and the intake
  // takes a program that arrives anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_room_q <= '0;
    end else begin
      prog_room_q <= !pool_room_q ? '0
          : prog_spare ? '1 : (~rec_full & ~prog_waiting & ~par_waiting);
    end
  end

  // Commit a program pool entry to every program in the intake, so that an intake program,
  // whose page the map cache may already name, never waits for a report to free an entry.
  // Pushes and erases stop short of the limit, and no room is shown close to it, so that the
  // page the allocator loads on the room it saw is taken at once. An erase that waits near
  // the limit hides the room until it fits. The registered checks are a cycle late, in which
  // the count grows by at most two. A rewrite reuses the entry of its failed page and is
  // always taken, because the allocator may need it placed before it takes reports again.
  assign pool_committed = (ProgPoolIdxW + 2)'(pg_np_count) + (ProgPoolIdxW + 2)'(prog_alloc_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ok_q <= 1'b0;
      erase_ok_q <= 1'b0;
      pool_room_q <= 1'b0;
    end else begin
      push_ok_q <= 32'(pool_committed) + PoolPushMargin <= ProgNonParityMax;
      erase_ok_q <= 32'(pool_committed) + PoolEraseMargin <= ProgNonParityMax;
      pool_room_q <= 32'(pool_committed) + PoolRoomMargin
          + (erase_valid ? PoolEraseWaitMargin : 0) <= ProgNonParityMax;
    end
  end

  assign prog_room_o = prog_room_q;

  // Take every parity program at once, one entry for each parity slot, so that a parity program
  // that waits for a record of its die holds back none for other dies. Reads never wait here,
  // because no LBA maps to a parity page and a stripe's own slot stands for its parity page
  // until the program reports.
  mdn_sched_intake #(
      .Depth(ParIntakeDepth)
  ) u_par_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(par_prog_valid_i),
      .push_ready_o(par_prog_ready_o),
      .push_i      (par_prog_i),
      .push_en_i   (1'b1),
      .rec_full_i  (rec_full),
      .pop_valid_o (par_valid),
      .pop_o       (par),
      .pop_ready_i (par_pop),
      .hrd_addr_i  (hrd.addr),
      .hrd_wait_o  (par_hrd_unused),
      .ard_addr_i  (ard.addr),
      .ard_wait_o  (par_ard_unused),
      .lookup_addr_i(pend_cmp_addr),
      .lookup_hit_o(par_lookup_hit),
      .die_wait_o  (par_waiting),
      .spare_o     (par_spare_unused),
      .empty_o     (par_empty),
      .alloc_count_o(par_alloc_unused)
  );

  assign pend_intake_hit = prog_lookup_hit || par_lookup_hit;

  mdn_fifo #(
      .Width($bits(erase_req_t)),
      .Depth(2)
  ) u_erase_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(erase_valid_i),
      .push_ready_o(erase_ready_o),
      .push_data_i (erase_i),
      .pop_valid_o (erase_valid),
      .pop_ready_i (erase_pop),
      .pop_data_o  (erase),
      .count_o     (erase_count)
  );

  mdn_fifo #(
      .Width($bits(page_addr_t)),
      .Depth(2)
  ) u_clear_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fail_clear_valid_i),
      .push_ready_o(fail_clear_ready_o),
      .push_data_i (fail_clear_i),
      .pop_valid_o (clear_valid),
      .pop_ready_i (clear_pop),
      .pop_data_o  (clear),
      .count_o     (clear_count)
  );

  // Register every channel completion before the issue stage looks at it, so
  // that no path runs from a channel port to the completion choice. Two
  // entries keep one completion a cycle per channel.
  for (genvar ch = 0; ch < NumChannels; ch++) begin : gen_cpl_fifo
    logic [1:0] cpl_count;

    mdn_fifo #(
        .Width($bits(chan_cpl_t)),
        .Depth(2)
    ) u_cpl_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(chan_cpl_valid_i[ch]),
        .push_ready_o(chan_cpl_ready_o[ch]),
        .push_data_i (chan_cpl_i[ch]),
        .pop_valid_o (cpl_valid[ch]),
        .pop_ready_i (cpl_take[ch]),
        .pop_data_o  (cpl[ch]),
        .count_o     (cpl_count)
    );

    assign cpl_empty[ch] = (cpl_count == '0);
  end

  // ---------------------------------------------------------------------------
  // Die state pipeline
  // ---------------------------------------------------------------------------

  mdn_sched_core u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_burst_i       (cfg_i.read_burst),
      .fail_threshold_i   (cfg_i.fail_threshold),
      .hrd_valid_i        (hrd_valid && !hrd_waits),
      .hrd_i              (hrd),
      .hrd_pop_o          (hrd_pop),
      .ard_valid_i        (ard_valid && !ard_waits),
      .ard_i              (ard),
      .ard_pop_o          (ard_pop),
      .rrd_valid_i        (rrd_valid),
      .rrd_i              (rrd),
      .rrd_pop_o          (rrd_pop),
      .prog_valid_i       (prog_valid),
      .prog_i             (prog),
      .prog_pop_o         (prog_pop),
      .par_valid_i        (par_valid),
      .par_i              (par),
      .par_pop_o          (par_pop),
      .erase_valid_i      (erase_valid && erase_ok_q),
      .erase_i            (erase),
      .erase_pop_o        (erase_pop),
      .clear_valid_i      (clear_valid),
      .clear_i            (clear),
      .clear_pop_o        (clear_pop),
      .chan_cpl_valid_i   (cpl_valid),
      .chan_cpl_ready_o   (cpl_take),
      .chan_cpl_i         (cpl),
      .b_use_o            (b_use),
      .b_chan_o           (b_chan),
      .c_use_o            (c_use),
      .c_chan_o           (c_chan),
      .space_i            (space),
      .rep_room_prog_i    (rep_room_prog),
      .rep_room_erase_i   (rep_room_erase),
      .chan_space_i       (chan_space),
      .c_valid_o          (c_valid),
      .c_info_o           (c_info),
      .c_rd_desc_o        (c_rd_desc),
      .c_rd_handle_o      (c_rd_handle),
      .c_pg_desc_o        (c_pg_desc),
      .rd_late_free_i     (rd_late_free),
      .hold_push_i        (hold_push),
      .hold_push_mask_i   (hold_push_mask),
      .hold_push_failed_i (hold_push_failed),
      .hold_push_cpl_i    (hold_push_cpl),
      .hold_push_refresh_i(hold_push_refresh),
      .hold_push_recon_i  (hold_push_recon),
      .hold_valid_o       (hold_valid),
      .hold_host_cpl_o    (hold_host_cpl),
      .hold_addr_cpl_o    (hold_addr_cpl),
      .die_declare_valid_i(die_declare_valid_i),
      .die_declare_i      (die_declare_i),
      .die_clear_valid_i  (die_clear_valid_i),
      .die_clear_i        (die_clear_i),
      .die_failed_mask_o  (die_failed_mask_o),
      .die_excl_mask_o    (die_excl_mask_o),
      .die_sel_i          (die_sel_i),
      .die_fail_count_o   (die_fail_count_o),
      .idle_o             (core_idle),
      .rec_full_o         (rec_full),
      .pg_np_count_o      (pg_np_count),
      .pend_port_free_o   (pend_port_free),
      .pend_rd_i          (pend_rd),
      .pend_rd_die_i      (pend_rd_die),
      .pend_cmp_die_i     (pend_cmp_die),
      .pend_rec_o         (pend_rec),
      .pend_rec_valid_o   (pend_rec_valid)
  );

  // ---------------------------------------------------------------------------
  // Pending-program lookups
  // ---------------------------------------------------------------------------

  mdn_sched_pend u_pend (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (pend_req_valid_i),
      .req_ready_o  (pend_req_ready_o),
      .req_i        (pend_req_i),
      .rsp_valid_o  (pend_rsp_valid_o),
      .rsp_pending_o(pend_rsp_pending_o),
      .rsp_program_o(pend_rsp_program_o),
      .intake_hit_i (pend_intake_hit),
      .port_free_i  (pend_port_free),
      .rd_o         (pend_rd),
      .rd_die_o     (pend_rd_die),
      .cmp_die_o    (pend_cmp_die),
      .cmp_addr_o   (pend_cmp_addr),
      .rec_i        (pend_rec),
      .rec_valid_i  (pend_rec_valid)
  );

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  mdn_sched_out u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .b_use_i           (b_use),
      .b_chan_i          (b_chan),
      .c_use_i           (c_use),
      .c_chan_i          (c_chan),
      .space_o           (space),
      .rep_room_prog_o   (rep_room_prog),
      .rep_room_erase_o  (rep_room_erase),
      .chan_space_o      (chan_space),
      .c_valid_i         (c_valid),
      .c_info_i          (c_info),
      .c_rd_desc_i       (c_rd_desc),
      .c_rd_handle_i     (c_rd_handle),
      .c_pg_desc_i       (c_pg_desc),
      .hold_valid_i      (hold_valid),
      .hold_host_cpl_i   (hold_host_cpl),
      .hold_addr_cpl_i   (hold_addr_cpl),
      .rd_late_free_o    (rd_late_free),
      .hold_push_o       (hold_push),
      .hold_push_mask_o  (hold_push_mask),
      .hold_push_failed_o(hold_push_failed),
      .hold_push_cpl_o   (hold_push_cpl),
      .hold_push_refresh_o(hold_push_refresh),
      .hold_push_recon_o (hold_push_recon),
      .host_cpl_valid_o  (host_cpl_valid_o),
      .host_cpl_ready_i  (host_cpl_ready_i),
      .host_cpl_o        (host_cpl_o),
      .addr_cpl_valid_o  (addr_cpl_valid_o),
      .addr_cpl_ready_i  (addr_cpl_ready_i),
      .addr_cpl_o        (addr_cpl_o),
      .recon_valid_o     (recon_valid_o),
      .recon_ready_i     (recon_ready_i),
      .recon_o           (recon_o),
      .prog_cpl_valid_o  (prog_cpl_valid_o),
      .prog_cpl_ready_i  (prog_cpl_ready_i),
      .prog_cpl_o        (prog_cpl_o),
      .erase_cpl_valid_o (erase_cpl_valid_o),
      .erase_cpl_ready_i (erase_cpl_ready_i),
      .erase_cpl_o       (erase_cpl_o),
      .refresh_valid_o   (refresh_valid_o),
      .refresh_ready_i   (refresh_ready_i),
      .refresh_o         (refresh_o),
      .chan_cmd_valid_o  (chan_cmd_valid_o),
      .chan_cmd_ready_i  (chan_cmd_ready_i),
      .chan_cmd_o        (chan_cmd_o),
      .gc_fwd_valid_o    (gc_fwd_valid_o),
      .gc_fwd_handle_o   (gc_fwd_handle_o),
      .die_fail_evt_o    (die_fail_evt_o),
      .die_fail_evt_die_o(die_fail_evt_die_o),
      .evt_read_o        (evt_read_o),
      .evt_program_o     (evt_program_o),
      .evt_erase_o       (evt_erase_o),
      .err_valid_o       (err_valid_o),
      .err_ready_i       (err_ready_i),
      .err_o             (err_o),
      .idle_o            (out_idle)
  );

  // Parity pages are never read before their programs report
  logic unused_par;
  assign unused_par = ^{par_hrd_unused, par_ard_unused, par_spare_unused, par_alloc_unused};

  // Only the dispatch and failure settings are used here
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.quiesce, cfg_i.capacity, cfg_i.l2p_base,
                        cfg_i.record_base, cfg_i.staging_base, cfg_i.table_base,
                        cfg_i.buffer_base, cfg_i.parity_handle_base, cfg_i.pad_handle,
                        cfg_i.summary_handle_base, cfg_i.gc_handle_base, cfg_i.gc_handle_count,
                        cfg_i.recon_handle_base, cfg_i.pad_idle, cfg_i.gc_threshold,
                        cfg_i.wl_threshold, cfg_i.gc_start, cfg_i.wl_ratio};

  assign idle_o = core_idle && out_idle && (hrd_count == '0) && (ard_count == '0)
      && (rrd_count == '0) && (cpl_empty == '1)
      && prog_empty && par_empty && (erase_count == '0) && (clear_count == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  for (genvar ch = 0; ch < NumChannels; ch++) begin : gen_chan_check
    `MDN_ASSERT_HANDSHAKE(mdn_sched_chan_cmd, chan_cmd_valid_o[ch], chan_cmd_ready_i[ch],
                          chan_cmd_o[ch])
  end

  `MDN_ASSERT(mdn_sched_host_die, host_rd_valid_i |-> 32'(host_rd_i.addr.die) < NumDies)
  `MDN_ASSERT(mdn_sched_host_one_sector, host_rd_valid_i |-> $onehot(host_rd_i.sector_mask))
  `MDN_ASSERT(mdn_sched_addr_die, addr_rd_valid_i |-> 32'(addr_rd_i.addr.die) < NumDies)
  `MDN_ASSERT(mdn_sched_addr_sectors, addr_rd_valid_i |-> addr_rd_i.sector_mask != '0)
  `MDN_ASSERT(mdn_sched_addr_not_recon, addr_rd_valid_i |-> addr_rd_i.src != RSRC_RECON)
  `MDN_ASSERT(mdn_sched_recon_die, recon_rd_valid_i |-> 32'(recon_rd_i.addr.die) < NumDies)
  `MDN_ASSERT(mdn_sched_recon_sectors, recon_rd_valid_i |-> recon_rd_i.sector_mask != '0)
  `MDN_ASSERT(mdn_sched_recon_src, recon_rd_valid_i |-> recon_rd_i.src == RSRC_RECON)
  `MDN_ASSERT(mdn_sched_prog_die, prog_valid_i |-> 32'(prog_i.addr.die) < NumDies)
  `MDN_ASSERT(mdn_sched_par_die, par_prog_valid_i |-> 32'(par_prog_i.addr.die) < NumDies)
  `MDN_ASSERT(mdn_sched_par_kind, par_prog_valid_i |-> par_prog_i.kind == PK_PARITY)
  `MDN_ASSERT(mdn_sched_erase_die, erase_valid_i |-> 32'(erase_i.die) < NumDies)
  // From the second edge of a reset, when every flop has seen it even after a random start
  `MDN_ASSERT(mdn_sched_no_ready_in_reset,
              !rst_ni ##1 !rst_ni |-> !host_rd_ready_o && !prog_ready_o, clk_i, 1'b1)
  `MDN_ASSERT_KNOWN(mdn_sched_idle_known, idle_o)

  // Every program in the intake has a pool entry committed to it
  `MDN_ASSERT(mdn_sched_pool_committed, 32'(pool_committed) <= ProgNonParityMax)
  `MDN_ASSERT(mdn_sched_pool_push, prog_valid_i && prog_ready_o |-> push_ok_q || prog_i.rewrite)
  `MDN_ASSERT(mdn_sched_pool_erase, erase_pop |-> erase_ok_q)
  `MDN_COVER(mdn_sched_pool_cover_push_held, prog_valid_i && !push_ok_q)
  `MDN_COVER(mdn_sched_pool_cover_erase_held, erase_valid && !erase_ok_q)

endmodule
