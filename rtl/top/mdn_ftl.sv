// Medan-FTL top level

`include "mdn_assert.svh"

module mdn_ftl
  import mdn_pkg::*;
(
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,

    // Host command port
    input  logic      host_cmd_valid_i,
    output logic      host_cmd_ready_o,
    input  host_cmd_t host_cmd_i,

    // Host completion port
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    // Release of a forwarded GC handle
    input  logic          host_rel_valid_i,
    output logic          host_rel_ready_o,
    input  host_release_t host_rel_i,

    // DRAM AXI4 master
    output logic                dram_arvalid_o,
    input  logic                dram_arready_i,
    output logic [  AxiIdW-1:0] dram_arid_o,
    output logic [AxiAddrW-1:0] dram_araddr_o,
    output logic [         7:0] dram_arlen_o,
    output logic [         2:0] dram_arsize_o,
    output logic [         1:0] dram_arburst_o,
    input  logic                dram_rvalid_i,
    output logic                dram_rready_o,
    input  logic [  AxiIdW-1:0] dram_rid_i,
    input  logic [AxiDataW-1:0] dram_rdata_i,
    input  logic [         1:0] dram_rresp_i,
    input  logic                dram_rlast_i,
    output logic                dram_awvalid_o,
    input  logic                dram_awready_i,
    output logic [  AxiIdW-1:0] dram_awid_o,
    output logic [AxiAddrW-1:0] dram_awaddr_o,
    output logic [         7:0] dram_awlen_o,
    output logic [         2:0] dram_awsize_o,
    output logic [         1:0] dram_awburst_o,
    output logic                dram_wvalid_o,
    input  logic                dram_wready_i,
    output logic [AxiDataW-1:0] dram_wdata_o,
    output logic [AxiStrbW-1:0] dram_wstrb_o,
    output logic                dram_wlast_o,
    input  logic                dram_bvalid_i,
    output logic                dram_bready_o,
    input  logic [  AxiIdW-1:0] dram_bid_i,
    input  logic [         1:0] dram_bresp_i,

    // Buffer AXI4 master
    output logic                buf_arvalid_o,
    input  logic                buf_arready_i,
    output logic [  AxiIdW-1:0] buf_arid_o,
    output logic [AxiAddrW-1:0] buf_araddr_o,
    output logic [         7:0] buf_arlen_o,
    output logic [         2:0] buf_arsize_o,
    output logic [         1:0] buf_arburst_o,
    input  logic                buf_rvalid_i,
    output logic                buf_rready_o,
    input  logic [  AxiIdW-1:0] buf_rid_i,
    input  logic [AxiDataW-1:0] buf_rdata_i,
    input  logic [         1:0] buf_rresp_i,
    input  logic                buf_rlast_i,
    output logic                buf_awvalid_o,
    input  logic                buf_awready_i,
    output logic [  AxiIdW-1:0] buf_awid_o,
    output logic [AxiAddrW-1:0] buf_awaddr_o,
    output logic [         7:0] buf_awlen_o,
    output logic [         2:0] buf_awsize_o,
    output logic [         1:0] buf_awburst_o,
    output logic                buf_wvalid_o,
    input  logic                buf_wready_i,
    output logic [AxiDataW-1:0] buf_wdata_o,
    output logic [AxiStrbW-1:0] buf_wstrb_o,
    output logic                buf_wlast_o,
    input  logic                buf_bvalid_i,
    output logic                buf_bready_o,
    input  logic [  AxiIdW-1:0] buf_bid_i,
    input  logic [         1:0] buf_bresp_i,

    // NAND channel ports
    output logic      [NumChannels-1:0] chan_cmd_valid_o,
    input  logic      [NumChannels-1:0] chan_cmd_ready_i,
    output chan_cmd_t [NumChannels-1:0] chan_cmd_o,
    input  logic      [NumChannels-1:0] chan_cpl_valid_i,
    output logic      [NumChannels-1:0] chan_cpl_ready_o,
    input  chan_cpl_t [NumChannels-1:0] chan_cpl_i,

    // APB register port
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Interrupt
    output logic irq_o
);

  // Reset release
  logic rst_n;

  mdn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------

  cfg_t                                     cfg;

  // Map requests by source
  logic                                     map_src_req_valid [NumMapSrcs];
  logic                                     map_src_req_ready [NumMapSrcs];
  map_req_t                                 map_src_req       [NumMapSrcs];
  logic                                     map_src_rsp_valid [NumMapSrcs];
  logic                                     map_src_rsp_ready [NumMapSrcs];
  map_rsp_t                                 map_src_rsp       [NumMapSrcs];
  logic                                     map_req_valid;
  logic                                     map_req_ready;
  map_req_t                                 map_req;
  logic                                     map_rsp_valid;
  logic                                     map_rsp_ready;
  map_rsp_t                                 map_rsp;
  logic                                     vc_valid;
  logic                                     vc_ready;
  vc_change_t                               vc;

  // Front and allocator
  logic                                     wr_unit_valid;
  logic                                     wr_unit_ready;
  wr_unit_t                                 wr_unit;
  logic                                     pad_req;
  logic                                     win_retire_valid;
  logic          [WinIdxW-1:0]              win_retire_idx;
  logic                                     wr_done_valid;
  logic                                     wr_done_ready;
  wr_done_t                                 wr_done;

  // Read path
  logic                                     host_rd_valid;
  logic                                     host_rd_ready;
  rd_req_t                                  host_rd;
  logic                                     host_rd_cpl_valid;
  logic                                     host_rd_cpl_ready;
  rd_cpl_t                                  host_rd_cpl;
  logic                                     recon_valid;
  logic                                     recon_ready;
  recon_req_t                               recon;
  logic                                     recon_cpl_valid;
  logic                                     recon_cpl_ready;
  rd_cpl_t                                  recon_cpl;
  logic          [ StampW-1:0]              stamp_next;
  logic          [ StampW-1:0]              stamp_lookup;
  logic          [ StampW-1:0]              stamp_oldest;

  // Programs
  logic                                     prog_valid;
  logic                                     prog_ready;
  prog_desc_t                               prog;
  logic                                     par_prog_valid;
  logic                                     par_prog_ready;
  prog_desc_t                               par_prog;
  logic                                     prog_cpl_valid;
  logic                                     prog_cpl_ready;
  prog_cpl_t                                prog_cpl;
  logic                                     fail_clear_valid;
  logic                                     fail_clear_ready;
  page_addr_t                               fail_clear;

  // Parity
  logic                                     slot_want;
  logic                                     slot_valid;
  logic          [  SlotW-1:0]              slot;
  logic                                     slot_take;
  logic                                     xor_valid;
  logic                                     xor_ready;
  xor_req_t                                 xor_req;
  logic          [        1:0][XorSeqW-1:0] xor_retired;
  logic                                     par_desc_valid;
  logic                                     par_desc_ready;
  prog_desc_t                               par_desc;
  logic                                     slot_free_valid;
  logic                                     slot_free_ready;
  slot_free_t                               slot_free;
  logic                                     held_valid;
  logic                                     unprot_valid;
  logic                                     unprot_ready;
  logic [SlotW-1:0]                         unprot_slot;
  logic          [  SlotW-1:0]              held_slot;
  quarter_t                                 qtr;
  logic                                     qtr_req_ready;
  logic                                     rx_ready;
  logic                                     rx_done_valid;
  recon_xor_done_t                          rx_done;
  logic                                     pad_ready;

  // Metadata
  logic                                     p2l_valid;
  logic                                     p2l_ready;
  p2l_beat_t                                p2l;
  logic                                     p2l_query_valid;
  logic                                     p2l_query_ready;
  p2l_query_t                               p2l_query;
  logic                                     p2l_answer_valid;
  logic                                     p2l_answer_ready;
  p2l_answer_t                              p2l_answer;
  logic                                     sum_req_valid;
  logic                                     sum_req_ready;
  summary_req_t                             sum_req;
  logic                                     sum_done_valid;
  logic                                     sum_done_ready;
  logic                                     rec_req_valid;
  logic                                     rec_req_ready;
  sb_rec_req_t                              rec_req;
  logic                                     rec_rsp_valid;
  logic                                     rec_rsp_ready;
  sb_rec_rsp_t                              rec_rsp;
  logic                                     claim_valid       [         2];
  logic                                     claim_ready       [         2];
  sb_claim_t                                claim             [         2];
  logic                                     claim_rsp_valid   [         2];
  logic                                     claim_rsp_ready   [         2];
  sb_claim_rsp_t                            claim_rsp         [         2];
  logic                                     flag_valid        [         2];
  logic                                     flag_ready        [         2];
  sb_flag_t                                 flag              [         2];
  logic                                     free_cand_valid;
  logic          [ BlockW-1:0]              free_cand;
  logic          [   BlockW:0]              free_count;
  logic                                     scan_valid;
  sb_scan_beat_t                            scan;
  logic                                     table_cmd_valid;
  table_cmd_e                               table_cmd;
  logic                                     table_busy;
  logic                                     table_ready;
  logic                                     table_done;
  logic                                     clean;
  logic                                     clean_busy;
  logic                                     clean_pass_req;
  logic                                     clean_pass_start;
  logic                                     clean_pass_end;

  // Scheduler status
  logic          [NumDies-1:0]              die_failed_mask;
  logic          [NumDies-1:0]              die_prog_room;
  logic          [NumDies-1:0]              die_excl_mask;
  logic                                     die_fail_evt;
  logic          [   DieW-1:0]              die_fail_evt_die;
  logic                                     die_declare_valid;
  logic          [   DieW-1:0]              die_declare;
  logic                                     die_clear_valid;
  logic          [   DieW-1:0]              die_clear;
  logic          [   DieW-1:0]              die_sel;
  logic          [        7:0]              die_fail_count;
  logic                                     gc_fwd_valid;
  logic          [HandleW-1:0]              gc_fwd_handle;

  // Status and events
  logic                                     front_idle;
  logic                                     sched_idle;
  logic                                     parity_idle;
  logic                                     host_idle;
  logic                                     gc_idle;
  logic          [GcUnitSeqW-1:0]           gc_committed;
  logic                                     gc_done_valid;
  logic                                     gc_done_ready;
  gc_page_done_t                            gc_done;
  logic                                     gc_pages_out;
  logic          [           1:0]           stripe_pad_req;
  slot_stripe_t  [  NumSlots-1:0]           slot_stripe;
  logic                                     credit_wait;
  logic                                     host_sb_wait;
  logic                                     gc_no_space;
  logic                                     opened_valid;
  logic          [    NumDies-1:0]          opened_member;
  logic                                     evt_lookup;
  logic                                     evt_miss;
  logic                                     evt_read;
  logic                                     evt_program;
  logic                                     evt_erase;
  logic                                     evt_stripe_close;
  logic                                     evt_pad_page;
  logic          [        1:0]              open_valid;
  logic          [        1:0][ BlockW-1:0] open_sb;
  logic          [        1:0]              open_failed;

  // GC unit
  logic                                     gc_unit_valid;
  logic                                     gc_unit_ready;
  gc_unit_t                                 gc_unit;
  logic                                     gc_pad_req;
  logic                                     credit_valid;
  logic          [ValidCountW-1:0]          credit;
  logic                                     erase_valid;
  logic                                     erase_ready;
  erase_req_t                               erase;
  logic                                     erase_cpl_valid;
  logic                                     erase_cpl_ready;
  erase_cpl_t                               erase_cpl;
  logic                                     erased_valid;
  logic                                     erased_ready;
  erase_cpl_t                               erased;
  logic                                     gc_busy_idle;
  logic                                     gc_feed_idle;
  logic                                     job_ready;
  logic                                     job_done_valid;
  reloc_done_t                              job_done;
  logic                                     evt_victim;
  logic                                     evt_reloc;
  logic                                     evt_gc_erase;

  // Address reads and their routing
  logic                                     addr_cpl_valid;
  logic                                     addr_cpl_ready;
  rd_cpl_t                                  addr_cpl;
  logic                                     gc_rd_valid;
  logic                                     gc_rd_ready;
  rd_req_t                                  gc_rd;
  logic                                     gc_rd_cpl_valid;
  logic                                     gc_rd_cpl_ready;
  rd_cpl_t                                  gc_rd_cpl;
  logic                                     recon_rd_valid;
  logic                                     recon_rd_ready;
  rd_req_t                                  recon_rd;
  logic                                     recon_rd_cpl_valid;
  logic                                     recon_rd_cpl_ready;
  rd_cpl_t                                  recon_rd_cpl;
  logic                                     result_valid;
  logic                                     result_ready;
  rd_cpl_t                                  result;
  logic                                     gc_result_valid;
  logic                                     gc_result_ready;
  rd_cpl_t                                  gc_result;

  // Reconstruction and rebuild
  logic                                     qtr_req_valid;
  logic                                     qtr_ret_valid;
  quarter_t                                 qtr_ret;
  logic                                     rx_valid;
  recon_xor_t                               rx;
  logic                                     rx_done_ready;
  slot_stripe_t                             slot_stripe_unpacked[NumSlots];
  logic                                     recon_idle;
  logic                                     rec_write_busy;
  logic                                     evt_recon;
  logic                                     close_req_valid;
  logic                                     close_req_ready;
  logic          [DieW-1:0]                 close_req_die;
  logic                                     job_valid;
  reloc_job_t                               job;
  logic                                     job_done_ready;
  rebuild_status_t                          rebuild_status;
  logic          [BlockW:0]                 rebuild_ckpt;
  logic          [BlockW:0]                 rebuild_progress;
  logic                                     rebuild_ckpt_wr_valid;
  logic          [BlockW:0]                 rebuild_ckpt_wr;
  logic                                     rebuild_idle;
  logic                                     rebuild_done_evt;
  logic                                     rebuild_second_evt;
  logic                                     unused_next_stage;
  logic                                     unused_stamp_next;

  // Error log sources
  logic                                     err_valid         [NumErrSrcs];
  logic                                     err_ready         [NumErrSrcs];
  err_entry_t                               err               [NumErrSrcs];

  // AXI ports of the units
  logic                                     dram_ar_valid     [         4];
  logic                                     dram_ar_ready     [         4];
  axi_req_t                                 dram_ar           [         4];
  logic                                     dram_r_valid      [         4];
  logic                                     dram_r_ready      [         4];
  axi_r_t                                   dram_r            [         4];
  logic                                     dram_aw_valid     [         4];
  logic                                     dram_aw_ready     [         4];
  axi_req_t                                 dram_aw           [         4];
  logic                                     dram_aw_lock      [         4];
  logic                                     dram_aw_end       [         4];
  logic                                     dram_w_valid      [         4];
  logic                                     dram_w_ready      [         4];
  axi_w_t                                   dram_w            [         4];
  logic                                     dram_b_valid      [         4];
  logic                                     dram_b_ready      [         4];
  axi_b_t                                   dram_b            [         4];
  logic                                     buf_ar_valid      [         4];
  logic                                     buf_ar_ready      [         4];
  axi_req_t                                 buf_ar            [         4];
  logic                                     buf_r_valid       [         4];
  logic                                     buf_r_ready       [         4];
  axi_r_t                                   buf_r             [         4];
  logic                                     buf_aw_valid      [         4];
  logic                                     buf_aw_ready      [         4];
  axi_req_t                                 buf_aw            [         4];
  logic                                     buf_aw_lock       [         4];
  logic                                     buf_aw_end        [         4];
  logic                                     buf_w_valid       [         4];
  logic                                     buf_w_ready       [         4];
  axi_w_t                                   buf_w             [         4];
  logic                                     buf_b_valid       [         4];
  logic                                     buf_b_ready       [         4];
  axi_b_t                                   buf_b             [         4];

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  mdn_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (apb_psel_i),
      .penable_i          (apb_penable_i),
      .pwrite_i           (apb_pwrite_i),
      .paddr_i            (apb_paddr_i),
      .pwdata_i           (apb_pwdata_i),
      .prdata_o           (apb_prdata_o),
      .pready_o           (apb_pready_o),
      .pslverr_o          (apb_pslverr_o),
      .cfg_o              (cfg),
      .table_cmd_valid_o  (table_cmd_valid),
      .table_cmd_o        (table_cmd),
      .table_busy_i       (table_busy),
      .table_ready_i      (table_ready),
      .table_done_i       (table_done),
      .clean_o            (clean),
      .clean_busy_i       (clean_busy),
      .die_declare_valid_o(die_declare_valid),
      .die_declare_o      (die_declare),
      .die_clear_valid_o  (die_clear_valid),
      .die_clear_o        (die_clear),
      .die_sel_o          (die_sel),
      .die_failed_mask_i  (die_failed_mask),
      .die_excl_mask_i    (die_excl_mask),
      .die_fail_count_i   (die_fail_count),
      .die_fail_evt_i     (die_fail_evt),
      .free_count_i       (free_count),
      .pad_ready_i        (pad_ready),
      .credit_wait_i      (credit_wait),
      .sb_wait_i          (host_sb_wait),
      .gc_no_space_i      (gc_no_space),
      .idle_i             (front_idle && sched_idle && parity_idle && host_idle && gc_idle &&
                           gc_busy_idle && recon_idle && rebuild_idle),
      .evt_host_cmd_i     (host_cmd_valid_i && host_cmd_ready_o),
      .evt_map_lookup_i   (evt_lookup),
      .evt_map_miss_i     (evt_miss),
      .evt_nand_read_i    (evt_read),
      .evt_nand_program_i (evt_program),
      .evt_nand_erase_i   (evt_erase),
      .evt_stripe_close_i (evt_stripe_close),
      .evt_pad_page_i     (evt_pad_page),
      .rebuild_status_i        (rebuild_status),
      .rebuild_ckpt_i          (rebuild_ckpt),
      .rebuild_progress_i      (rebuild_progress),
      .rebuild_ckpt_wr_valid_o (rebuild_ckpt_wr_valid),
      .rebuild_ckpt_wr_o       (rebuild_ckpt_wr),
      .rebuild_done_evt_i      (rebuild_done_evt),
      .rebuild_second_evt_i    (rebuild_second_evt),
      .err_valid_i        (err_valid),
      .err_ready_o        (err_ready),
      .err_i              (err),
      .irq_o              (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  mdn_front u_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .no_space_i        (gc_no_space && (credit_wait || host_sb_wait)),
      .host_cmd_valid_i  (host_cmd_valid_i),
      .host_cmd_ready_o  (host_cmd_ready_o),
      .host_cmd_i        (host_cmd_i),
      .host_cpl_valid_o  (host_cpl_valid_o),
      .host_cpl_ready_i  (host_cpl_ready_i),
      .host_cpl_o        (host_cpl_o),
      .map_req_valid_o   (map_src_req_valid[MSRC_FRONT]),
      .map_req_ready_i   (map_src_req_ready[MSRC_FRONT]),
      .map_req_o         (map_src_req[MSRC_FRONT]),
      .map_rsp_valid_i   (map_src_rsp_valid[MSRC_FRONT]),
      .map_rsp_ready_o   (map_src_rsp_ready[MSRC_FRONT]),
      .map_rsp_i         (map_src_rsp[MSRC_FRONT]),
      .wr_unit_valid_o   (wr_unit_valid),
      .wr_unit_ready_i   (wr_unit_ready),
      .wr_unit_o         (wr_unit),
      .pad_req_o         (pad_req),
      .win_retire_valid_i(win_retire_valid),
      .win_retire_idx_i  (win_retire_idx),
      .wr_done_valid_i   (wr_done_valid),
      .wr_done_ready_o   (wr_done_ready),
      .wr_done_i         (wr_done),
      .rd_req_valid_o    (host_rd_valid),
      .rd_req_ready_i    (host_rd_ready),
      .rd_req_o          (host_rd),
      .rd_cpl_valid_i    (host_rd_cpl_valid),
      .rd_cpl_ready_o    (host_rd_cpl_ready),
      .rd_cpl_i          (host_rd_cpl),
      .recon_cpl_valid_i (recon_cpl_valid),
      .recon_cpl_ready_o (recon_cpl_ready),
      .recon_cpl_i       (recon_cpl),
      .stamp_next_o      (stamp_next),
      .stamp_lookup_o    (stamp_lookup),
      .stamp_oldest_o    (stamp_oldest),
      .idle_o            (front_idle),
      .err_valid_o       (err_valid[ERR_SRC_FRONT]),
      .err_ready_i       (err_ready[ERR_SRC_FRONT]),
      .err_o             (err[ERR_SRC_FRONT])
  );

  // ---------------------------------------------------------------------------
  // Map cache
  // ---------------------------------------------------------------------------

  // Write-back entries that the map cache offers to modifying requests during a clean pass
  mdn_mapc_pkg::map_copy_t map_copy;
  mdn_mapc_pkg::map_ask_t  map_ask;

  mdn_map_arb u_map_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .src_req_valid_i(map_src_req_valid),
      .src_req_ready_o(map_src_req_ready),
      .src_req_i      (map_src_req),
      .src_rsp_valid_o(map_src_rsp_valid),
      .src_rsp_ready_i(map_src_rsp_ready),
      .src_rsp_o      (map_src_rsp),
      .req_valid_o    (map_req_valid),
      .req_ready_i    (map_req_ready),
      .req_o          (map_req),
      .rsp_valid_i    (map_rsp_valid),
      .rsp_ready_o    (map_rsp_ready),
      .rsp_i          (map_rsp),
      .copy_i         (map_copy),
      .ask_o          (map_ask)
  );

  // Lookups of the map cache's write-backs into the scheduler's pending programs
  logic       pend_req_valid;
  logic       pend_req_ready;
  page_addr_t pend_req;
  logic       pend_rsp_valid;
  logic       pend_rsp_pending;
  logic       pend_rsp_program;

  mdn_mapc u_mapc (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .req_valid_i (map_req_valid),
      .req_ready_o (map_req_ready),
      .req_i       (map_req),
      .copy_o      (map_copy),
      .ask_i       (map_ask),
      .rsp_valid_o (map_rsp_valid),
      .rsp_ready_i (map_rsp_ready),
      .rsp_o       (map_rsp),
      .vc_valid_o  (vc_valid),
      .vc_ready_i  (vc_ready),
      .vc_o        (vc),
      .clean_i     (clean),
      .clean_busy_o(clean_busy),
      .clean_pass_req_i(clean_pass_req),
      .clean_pass_start_o(clean_pass_start),
      .clean_pass_end_o(clean_pass_end),
      .ar_valid_o  (dram_ar_valid[DRAM_PORT_MAPC]),
      .ar_ready_i  (dram_ar_ready[DRAM_PORT_MAPC]),
      .ar_o        (dram_ar[DRAM_PORT_MAPC]),
      .r_valid_i   (dram_r_valid[DRAM_PORT_MAPC]),
      .r_ready_o   (dram_r_ready[DRAM_PORT_MAPC]),
      .r_i         (dram_r[DRAM_PORT_MAPC]),
      .aw_valid_o  (dram_aw_valid[DRAM_PORT_MAPC]),
      .aw_ready_i  (dram_aw_ready[DRAM_PORT_MAPC]),
      .aw_o        (dram_aw[DRAM_PORT_MAPC]),
      .w_valid_o   (dram_w_valid[DRAM_PORT_MAPC]),
      .w_ready_i   (dram_w_ready[DRAM_PORT_MAPC]),
      .w_o         (dram_w[DRAM_PORT_MAPC]),
      .b_valid_i   (dram_b_valid[DRAM_PORT_MAPC]),
      .b_ready_o   (dram_b_ready[DRAM_PORT_MAPC]),
      .b_i         (dram_b[DRAM_PORT_MAPC]),
      .pend_req_valid_o(pend_req_valid),
      .pend_req_ready_i(pend_req_ready),
      .pend_req_o(pend_req),
      .pend_rsp_valid_i(pend_rsp_valid),
      .pend_rsp_pending_i(pend_rsp_pending),
      .pend_rsp_program_i(pend_rsp_program),
      .evt_lookup_o(evt_lookup),
      .evt_miss_o  (evt_miss),
      .err_valid_o (err_valid[ERR_SRC_MAPC]),
      .err_ready_i (err_ready[ERR_SRC_MAPC]),
      .err_o       (err[ERR_SRC_MAPC])
  );

  // ---------------------------------------------------------------------------
  // Write streams
  // ---------------------------------------------------------------------------

  mdn_alloc u_alloc (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .wr_unit_valid_i   (wr_unit_valid),
      .wr_unit_ready_o   (wr_unit_ready),
      .wr_unit_i         (wr_unit),
      .pad_req_i         (pad_req),
      .win_retire_valid_o(win_retire_valid),
      .win_retire_idx_o  (win_retire_idx),
      .wr_done_valid_o   (wr_done_valid),
      .wr_done_ready_i   (wr_done_ready),
      .wr_done_o         (wr_done),
      .gc_unit_valid_i   (gc_unit_valid),
      .gc_unit_ready_o   (gc_unit_ready),
      .gc_unit_i         (gc_unit),
      .gc_pad_req_i      (gc_pad_req),
      .gc_feed_idle_i    (gc_feed_idle),
      .gc_idle_o         (gc_idle),
      .gc_committed_o    (gc_committed),
      .gc_done_valid_o   (gc_done_valid),
      .gc_done_ready_i   (gc_done_ready),
      .gc_done_o         (gc_done),
      .gc_pages_out_o    (gc_pages_out),
      .stripe_pad_req_i  (stripe_pad_req),
      .map_req_valid_o   (map_src_req_valid[MSRC_ALLOC]),
      .map_req_ready_i   (map_src_req_ready[MSRC_ALLOC]),
      .map_req_o         (map_src_req[MSRC_ALLOC]),
      .map_rsp_valid_i   (map_src_rsp_valid[MSRC_ALLOC]),
      .map_rsp_ready_o   (map_src_rsp_ready[MSRC_ALLOC]),
      .map_rsp_i         (map_src_rsp[MSRC_ALLOC]),
      .prog_valid_o      (prog_valid),
      .prog_ready_i      (prog_ready),
      .prog_o            (prog),
      .prog_cpl_valid_i  (prog_cpl_valid),
      .prog_cpl_ready_o  (prog_cpl_ready),
      .prog_cpl_i        (prog_cpl),
      .fail_clear_valid_o(fail_clear_valid),
      .fail_clear_ready_i(fail_clear_ready),
      .fail_clear_o      (fail_clear),
      .slot_want_o       (slot_want),
      .slot_valid_i      (slot_valid),
      .slot_i            (slot),
      .slot_take_o       (slot_take),
      .xor_valid_o       (xor_valid),
      .xor_ready_i       (xor_ready),
      .xor_o             (xor_req),
      .xor_retired_i     (xor_retired),
      .par_desc_valid_o  (par_desc_valid),
      .par_desc_ready_i  (par_desc_ready),
      .par_desc_o        (par_desc),
      .slot_free_valid_o (slot_free_valid),
      .slot_free_ready_i (slot_free_ready),
      .slot_free_o       (slot_free),
      .held_valid_i      (held_valid),
      .slot_stripe_o     (slot_stripe),
      .unprot_valid_i    (unprot_valid),
      .unprot_ready_o    (unprot_ready),
      .unprot_slot_i     (unprot_slot),
      .erased_valid_i    (erased_valid && erased_ready),
      .erased_i          (erased),
      .p2l_valid_o       (p2l_valid),
      .p2l_ready_i       (p2l_ready),
      .p2l_o             (p2l),
      .p2l_query_valid_o (p2l_query_valid),
      .p2l_query_ready_i (p2l_query_ready),
      .p2l_query_o       (p2l_query),
      .p2l_answer_valid_i(p2l_answer_valid),
      .p2l_answer_ready_o(p2l_answer_ready),
      .p2l_answer_i      (p2l_answer),
      .sum_req_valid_o   (sum_req_valid),
      .sum_req_ready_i   (sum_req_ready),
      .sum_req_o         (sum_req),
      .sum_done_valid_i  (sum_done_valid),
      .sum_done_ready_o  (sum_done_ready),
      .rec_req_valid_o   (rec_req_valid),
      .rec_req_ready_i   (rec_req_ready),
      .rec_req_o         (rec_req),
      .rec_rsp_valid_i   (rec_rsp_valid),
      .rec_rsp_ready_o   (rec_rsp_ready),
      .rec_rsp_i         (rec_rsp),
      .claim_valid_o     (claim_valid[0]),
      .claim_ready_i     (claim_ready[0]),
      .claim_o           (claim[0]),
      .claim_rsp_valid_i (claim_rsp_valid[0]),
      .claim_rsp_ready_o (claim_rsp_ready[0]),
      .claim_rsp_i       (claim_rsp[0]),
      .flag_valid_o      (flag_valid[0]),
      .flag_ready_i      (flag_ready[0]),
      .flag_o            (flag[0]),
      .free_cand_valid_i (free_cand_valid),
      .free_cand_i       (free_cand),
      .free_count_i      (free_count),
      .die_excl_mask_i   (die_excl_mask),
      .die_failed_mask_i (die_failed_mask),
      .die_room_i        (die_prog_room),
      .credit_valid_i    (credit_valid),
      .credit_i          (credit),
      .credit_wait_o     (credit_wait),
      .sb_wait_o         (host_sb_wait),
      .close_req_valid_i (close_req_valid),
      .close_req_ready_o (close_req_ready),
      .close_req_die_i   (close_req_die),
      .open_valid_o      (open_valid),
      .open_sb_o         (open_sb),
      .open_failed_o     (open_failed),
      .opened_valid_o    (opened_valid),
      .opened_member_o   (opened_member),
      .evt_stripe_close_o(evt_stripe_close),
      .evt_pad_page_o    (evt_pad_page),
      .host_idle_o       (host_idle),
      .err_valid_o       (err_valid[ERR_SRC_ALLOC]),
      .err_ready_i       (err_ready[ERR_SRC_ALLOC]),
      .err_o             (err[ERR_SRC_ALLOC])
  );

  // ---------------------------------------------------------------------------
  // Parity slots
  // ---------------------------------------------------------------------------

  mdn_parity u_parity (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .slot_want_i      (slot_want),
      .slot_valid_o     (slot_valid),
      .slot_o           (slot),
      .slot_take_i      (slot_take),
      .xor_valid_i      (xor_valid),
      .xor_ready_o      (xor_ready),
      .xor_i            (xor_req),
      .xor_retired_o    (xor_retired),
      .par_desc_valid_i (par_desc_valid),
      .par_desc_ready_o (par_desc_ready),
      .par_desc_i       (par_desc),
      .prog_valid_o     (par_prog_valid),
      .prog_ready_i     (par_prog_ready),
      .prog_o           (par_prog),
      .unprot_valid_o   (unprot_valid),
      .unprot_ready_i   (unprot_ready),
      .unprot_slot_o    (unprot_slot),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_ready_o(slot_free_ready),
      .slot_free_i      (slot_free),
      .qtr_req_valid_i  (qtr_req_valid),
      .qtr_req_ready_o  (qtr_req_ready),
      .qtr_o            (qtr),
      .qtr_ret_valid_i  (qtr_ret_valid),
      .qtr_ret_i        (qtr_ret),
      .held_valid_o     (held_valid),
      .held_slot_o      (held_slot),
      .rx_valid_i       (rx_valid),
      .rx_ready_o       (rx_ready),
      .rx_i             (rx),
      .rx_done_valid_o  (rx_done_valid),
      .rx_done_ready_i  (rx_done_ready),
      .rx_done_o        (rx_done),
      .ar_valid_o       (buf_ar_valid[BUF_PORT_PARITY]),
      .ar_ready_i       (buf_ar_ready[BUF_PORT_PARITY]),
      .ar_o             (buf_ar[BUF_PORT_PARITY]),
      .r_valid_i        (buf_r_valid[BUF_PORT_PARITY]),
      .r_ready_o        (buf_r_ready[BUF_PORT_PARITY]),
      .r_i              (buf_r[BUF_PORT_PARITY]),
      .aw_valid_o       (buf_aw_valid[BUF_PORT_PARITY]),
      .aw_ready_i       (buf_aw_ready[BUF_PORT_PARITY]),
      .aw_o             (buf_aw[BUF_PORT_PARITY]),
      .aw_lock_o        (buf_aw_lock[BUF_PORT_PARITY]),
      .aw_lock_end_o    (buf_aw_end[BUF_PORT_PARITY]),
      .w_valid_o        (buf_w_valid[BUF_PORT_PARITY]),
      .w_ready_i        (buf_w_ready[BUF_PORT_PARITY]),
      .w_o              (buf_w[BUF_PORT_PARITY]),
      .b_valid_i        (buf_b_valid[BUF_PORT_PARITY]),
      .b_ready_o        (buf_b_ready[BUF_PORT_PARITY]),
      .b_i              (buf_b[BUF_PORT_PARITY]),
      .pad_ready_o      (pad_ready),
      .idle_o           (parity_idle),
      .err_valid_o      (err_valid[ERR_SRC_PARITY]),
      .err_ready_i      (err_ready[ERR_SRC_PARITY]),
      .err_o            (err[ERR_SRC_PARITY])
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  mdn_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .host_rd_valid_i    (host_rd_valid),
      .host_rd_ready_o    (host_rd_ready),
      .host_rd_i          (host_rd),
      .host_cpl_valid_o   (host_rd_cpl_valid),
      .host_cpl_ready_i   (host_rd_cpl_ready),
      .host_cpl_o         (host_rd_cpl),
      .addr_rd_valid_i    (gc_rd_valid),
      .addr_rd_ready_o    (gc_rd_ready),
      .addr_rd_i          (gc_rd),
      .recon_rd_valid_i   (recon_rd_valid),
      .recon_rd_ready_o   (recon_rd_ready),
      .recon_rd_i         (recon_rd),
      .addr_cpl_valid_o   (addr_cpl_valid),
      .addr_cpl_ready_i   (addr_cpl_ready),
      .addr_cpl_o         (addr_cpl),
      .recon_valid_o      (recon_valid),
      .recon_ready_i      (recon_ready),
      .recon_o            (recon),
      .prog_valid_i       (prog_valid),
      .prog_ready_o       (prog_ready),
      .prog_i             (prog),
      .par_prog_valid_i   (par_prog_valid),
      .par_prog_ready_o   (par_prog_ready),
      .par_prog_i         (par_prog),
      .prog_cpl_valid_o   (prog_cpl_valid),
      .prog_cpl_ready_i   (prog_cpl_ready),
      .prog_cpl_o         (prog_cpl),
      .fail_clear_valid_i (fail_clear_valid),
      .fail_clear_ready_o (fail_clear_ready),
      .fail_clear_i       (fail_clear),
      .pend_req_valid_i   (pend_req_valid),
      .pend_req_ready_o   (pend_req_ready),
      .pend_req_i         (pend_req),
      .pend_rsp_valid_o   (pend_rsp_valid),
      .pend_rsp_pending_o (pend_rsp_pending),
      .pend_rsp_program_o (pend_rsp_program),
      .erase_valid_i      (erase_valid),
      .erase_ready_o      (erase_ready),
      .erase_i            (erase),
      .erase_cpl_valid_o  (erase_cpl_valid),
      .erase_cpl_ready_i  (erase_cpl_ready),
      .erase_cpl_o        (erase_cpl),
      .gc_fwd_valid_o     (gc_fwd_valid),
      .gc_fwd_handle_o    (gc_fwd_handle),
      .refresh_valid_o    (flag_valid[1]),
      .refresh_ready_i    (flag_ready[1]),
      .refresh_o          (flag[1]),
      .chan_cmd_valid_o   (chan_cmd_valid_o),
      .chan_cmd_ready_i   (chan_cmd_ready_i),
      .chan_cmd_o         (chan_cmd_o),
      .chan_cpl_valid_i   (chan_cpl_valid_i),
      .chan_cpl_ready_o   (chan_cpl_ready_o),
      .chan_cpl_i         (chan_cpl_i),
      .die_declare_valid_i(die_declare_valid),
      .die_declare_i      (die_declare),
      .die_clear_valid_i  (die_clear_valid),
      .die_clear_i        (die_clear),
      .die_failed_mask_o  (die_failed_mask),
      .die_excl_mask_o    (die_excl_mask),
      .die_fail_evt_o     (die_fail_evt),
      .die_fail_evt_die_o (die_fail_evt_die),
      .die_sel_i          (die_sel),
      .die_fail_count_o   (die_fail_count),
      .evt_read_o         (evt_read),
      .evt_program_o      (evt_program),
      .evt_erase_o        (evt_erase),
      .idle_o             (sched_idle),
      .err_valid_o        (err_valid[ERR_SRC_SCHED]),
      .err_ready_i        (err_ready[ERR_SRC_SCHED]),
      .err_o              (err[ERR_SRC_SCHED]),
      .prog_room_o        (die_prog_room)
  );

  // ---------------------------------------------------------------------------
  // Metadata
  // ---------------------------------------------------------------------------

  mdn_meta u_meta (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .vc_valid_i        (vc_valid),
      .vc_ready_o        (vc_ready),
      .vc_i              (vc),
      .p2l_valid_i       (p2l_valid),
      .p2l_ready_o       (p2l_ready),
      .p2l_i             (p2l),
      .p2l_query_valid_i (p2l_query_valid),
      .p2l_query_ready_o (p2l_query_ready),
      .p2l_query_i       (p2l_query),
      .p2l_answer_valid_o(p2l_answer_valid),
      .p2l_answer_ready_i(p2l_answer_ready),
      .p2l_answer_o      (p2l_answer),
      .sum_req_valid_i   (sum_req_valid),
      .sum_req_ready_o   (sum_req_ready),
      .sum_req_i         (sum_req),
      .sum_done_valid_o  (sum_done_valid),
      .sum_done_ready_i  (sum_done_ready),
      .rec_req_valid_i   (rec_req_valid),
      .rec_req_ready_o   (rec_req_ready),
      .rec_req_i         (rec_req),
      .rec_rsp_valid_o   (rec_rsp_valid),
      .rec_rsp_ready_i   (rec_rsp_ready),
      .rec_rsp_o         (rec_rsp),
      .claim_valid_i     (claim_valid),
      .claim_ready_o     (claim_ready),
      .claim_i           (claim),
      .claim_rsp_valid_o (claim_rsp_valid),
      .claim_rsp_ready_i (claim_rsp_ready),
      .claim_rsp_o       (claim_rsp),
      .flag_valid_i      (flag_valid),
      .flag_ready_o      (flag_ready),
      .flag_i            (flag),
      .erased_valid_i    (erased_valid),
      .erased_ready_o    (erased_ready),
      .erased_i          (erased),
      .free_cand_valid_o (free_cand_valid),
      .free_cand_o       (free_cand),
      .free_count_o      (free_count),
      .scan_valid_o      (scan_valid),
      .scan_o            (scan),
      .table_cmd_valid_i (table_cmd_valid),
      .table_cmd_i       (table_cmd),
      .table_busy_o      (table_busy),
      .table_ready_o     (table_ready),
      .table_done_o      (table_done),
      .rec_write_busy_o  (rec_write_busy),
      .dram_ar_valid_o   (dram_ar_valid[DRAM_PORT_META]),
      .dram_ar_ready_i   (dram_ar_ready[DRAM_PORT_META]),
      .dram_ar_o         (dram_ar[DRAM_PORT_META]),
      .dram_r_valid_i    (dram_r_valid[DRAM_PORT_META]),
      .dram_r_ready_o    (dram_r_ready[DRAM_PORT_META]),
      .dram_r_i          (dram_r[DRAM_PORT_META]),
      .dram_aw_valid_o   (dram_aw_valid[DRAM_PORT_META]),
      .dram_aw_ready_i   (dram_aw_ready[DRAM_PORT_META]),
      .dram_aw_o         (dram_aw[DRAM_PORT_META]),
      .dram_w_valid_o    (dram_w_valid[DRAM_PORT_META]),
      .dram_w_ready_i    (dram_w_ready[DRAM_PORT_META]),
      .dram_w_o          (dram_w[DRAM_PORT_META]),
      .dram_b_valid_i    (dram_b_valid[DRAM_PORT_META]),
      .dram_b_ready_o    (dram_b_ready[DRAM_PORT_META]),
      .dram_b_i          (dram_b[DRAM_PORT_META]),
      .buf_ar_valid_o    (buf_ar_valid[BUF_PORT_META]),
      .buf_ar_ready_i    (buf_ar_ready[BUF_PORT_META]),
      .buf_ar_o          (buf_ar[BUF_PORT_META]),
      .buf_r_valid_i     (buf_r_valid[BUF_PORT_META]),
      .buf_r_ready_o     (buf_r_ready[BUF_PORT_META]),
      .buf_r_i           (buf_r[BUF_PORT_META]),
      .buf_aw_valid_o    (buf_aw_valid[BUF_PORT_META]),
      .buf_aw_ready_i    (buf_aw_ready[BUF_PORT_META]),
      .buf_aw_o          (buf_aw[BUF_PORT_META]),
      .buf_w_valid_o     (buf_w_valid[BUF_PORT_META]),
      .buf_w_ready_i     (buf_w_ready[BUF_PORT_META]),
      .buf_w_o           (buf_w[BUF_PORT_META]),
      .buf_b_valid_i     (buf_b_valid[BUF_PORT_META]),
      .buf_b_ready_o     (buf_b_ready[BUF_PORT_META]),
      .buf_b_i           (buf_b[BUF_PORT_META]),
      .err_valid_o       (err_valid[ERR_SRC_META]),
      .err_ready_i       (err_ready[ERR_SRC_META]),
      .err_o             (err[ERR_SRC_META])
  );

  // ---------------------------------------------------------------------------
  // Reconstruction
  // ---------------------------------------------------------------------------

  mdn_recon u_recon (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .req_valid_i      (recon_valid),
      .req_ready_o      (recon_ready),
      .req_i            (recon),
      .cpl_valid_o      (result_valid),
      .cpl_ready_i      (result_ready),
      .cpl_o            (result),
      .rd_valid_o       (recon_rd_valid),
      .rd_ready_i       (recon_rd_ready),
      .rd_o             (recon_rd),
      .rd_cpl_valid_i   (recon_rd_cpl_valid),
      .rd_cpl_ready_o   (recon_rd_cpl_ready),
      .rd_cpl_i         (recon_rd_cpl),
      .qtr_req_valid_o  (qtr_req_valid),
      .qtr_req_ready_i  (qtr_req_ready),
      .qtr_i            (qtr),
      .qtr_ret_valid_o  (qtr_ret_valid),
      .qtr_ret_o        (qtr_ret),
      .rx_valid_o       (rx_valid),
      .rx_ready_i       (rx_ready),
      .rx_o             (rx),
      .rx_done_valid_i  (rx_done_valid),
      .rx_done_ready_o  (rx_done_ready),
      .rx_done_i        (rx_done),
      .slot_stripe_i    (slot_stripe_unpacked),
      .stripe_pad_o     (stripe_pad_req),
      .die_failed_mask_i(die_failed_mask),
      .rec_write_busy_i (rec_write_busy),
      .dram_ar_valid_o  (dram_ar_valid[DRAM_PORT_RECON]),
      .dram_ar_ready_i  (dram_ar_ready[DRAM_PORT_RECON]),
      .dram_ar_o        (dram_ar[DRAM_PORT_RECON]),
      .dram_r_valid_i   (dram_r_valid[DRAM_PORT_RECON]),
      .dram_r_ready_o   (dram_r_ready[DRAM_PORT_RECON]),
      .dram_r_i         (dram_r[DRAM_PORT_RECON]),
      .idle_o           (recon_idle),
      .evt_recon_o      (evt_recon),
      .err_valid_o      (err_valid[ERR_SRC_RECON]),
      .err_ready_i      (err_ready[ERR_SRC_RECON]),
      .err_o            (err[ERR_SRC_RECON])
  );

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_stripe
    assign slot_stripe_unpacked[s] = slot_stripe[s];
  end

  // Reconstruction only reads DRAM and reaches the buffer through the parity unit
  assign dram_aw_valid[DRAM_PORT_RECON] = 1'b0;
  assign dram_aw[DRAM_PORT_RECON] = '0;
  assign dram_w_valid[DRAM_PORT_RECON] = 1'b0;
  assign dram_w[DRAM_PORT_RECON] = '0;
  assign dram_b_ready[DRAM_PORT_RECON] = 1'b1;
  assign buf_ar_valid[BUF_PORT_RECON] = 1'b0;
  assign buf_ar[BUF_PORT_RECON] = '0;
  assign buf_r_ready[BUF_PORT_RECON] = 1'b1;
  assign buf_aw_valid[BUF_PORT_RECON] = 1'b0;
  assign buf_aw[BUF_PORT_RECON] = '0;
  assign buf_w_valid[BUF_PORT_RECON] = 1'b0;
  assign buf_w[BUF_PORT_RECON] = '0;
  assign buf_b_ready[BUF_PORT_RECON] = 1'b1;

  // ---------------------------------------------------------------------------
  // Rebuild
  // ---------------------------------------------------------------------------

  mdn_rebuild u_rebuild (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .die_failed_mask_i(die_failed_mask),
      .close_req_valid_o(close_req_valid),
      .close_req_ready_i(close_req_ready),
      .close_req_die_o  (close_req_die),
      .open_valid_i     (open_valid),
      .open_sb_i        (open_sb),
      .open_failed_i    (open_failed),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .job_done_valid_i (job_done_valid),
      .job_done_ready_o (job_done_ready),
      .job_done_i       (job_done),
      .ckpt_wr_valid_i  (rebuild_ckpt_wr_valid),
      .ckpt_wr_i        (rebuild_ckpt_wr),
      .ckpt_o           (rebuild_ckpt),
      .progress_o       (rebuild_progress),
      .status_o         (rebuild_status),
      .idle_o           (rebuild_idle),
      .evt_done_o       (rebuild_done_evt),
      .evt_second_o     (rebuild_second_evt)
  );

  // ---------------------------------------------------------------------------
  // Read routing
  // ---------------------------------------------------------------------------

  mdn_rd_route u_rd_route (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .sched_cpl_valid_i  (addr_cpl_valid),
      .sched_cpl_ready_o  (addr_cpl_ready),
      .sched_cpl_i        (addr_cpl),
      .gc_cpl_valid_o     (gc_rd_cpl_valid),
      .gc_cpl_ready_i     (gc_rd_cpl_ready),
      .gc_cpl_o           (gc_rd_cpl),
      .recon_cpl_valid_o  (recon_rd_cpl_valid),
      .recon_cpl_ready_i  (recon_rd_cpl_ready),
      .recon_cpl_o        (recon_rd_cpl),
      .result_valid_i     (result_valid),
      .result_ready_o     (result_ready),
      .result_i           (result),
      .host_result_valid_o(recon_cpl_valid),
      .host_result_ready_i(recon_cpl_ready),
      .host_result_o      (recon_cpl),
      .gc_result_valid_o  (gc_result_valid),
      .gc_result_ready_i  (gc_result_ready),
      .gc_result_o        (gc_result)
  );


  // ---------------------------------------------------------------------------
  // Garbage collection
  // ---------------------------------------------------------------------------

  mdn_gc u_gc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .scan_valid_i     (scan_valid),
      .scan_i           (scan),
      .free_count_i     (free_count),
      .claim_valid_o    (claim_valid[1]),
      .claim_ready_i    (claim_ready[1]),
      .claim_o          (claim[1]),
      .claim_rsp_valid_i(claim_rsp_valid[1]),
      .claim_rsp_ready_o(claim_rsp_ready[1]),
      .claim_rsp_i      (claim_rsp[1]),
      .credit_valid_o   (credit_valid),
      .credit_o         (credit),
      .credit_wait_i    (credit_wait),
      .sb_wait_i        (host_sb_wait),
      .opened_valid_i   (opened_valid),
      .opened_member_i  (opened_member),
      .die_excl_mask_i  (die_excl_mask),
      .die_failed_mask_i(die_failed_mask),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .job_done_valid_o (job_done_valid),
      .job_done_ready_i (job_done_ready),
      .job_done_o       (job_done),
      .map_req_valid_o  (map_src_req_valid[MSRC_GC]),
      .map_req_ready_i  (map_src_req_ready[MSRC_GC]),
      .map_req_o        (map_src_req[MSRC_GC]),
      .map_rsp_valid_i  (map_src_rsp_valid[MSRC_GC]),
      .map_rsp_ready_o  (map_src_rsp_ready[MSRC_GC]),
      .map_rsp_i        (map_src_rsp[MSRC_GC]),
      .rd_valid_o       (gc_rd_valid),
      .rd_ready_i       (gc_rd_ready),
      .rd_o             (gc_rd),
      .rd_cpl_valid_i   (gc_rd_cpl_valid),
      .rd_cpl_ready_o   (gc_rd_cpl_ready),
      .rd_cpl_i         (gc_rd_cpl),
      .recon_cpl_valid_i(gc_result_valid),
      .recon_cpl_ready_o(gc_result_ready),
      .recon_cpl_i      (gc_result),
      .gc_unit_valid_o  (gc_unit_valid),
      .gc_unit_ready_i  (gc_unit_ready),
      .gc_unit_o        (gc_unit),
      .gc_pad_req_o     (gc_pad_req),
      .gc_committed_i   (gc_committed),
      .gc_done_valid_i  (gc_done_valid),
      .gc_done_ready_o  (gc_done_ready),
      .gc_done_i        (gc_done),
      .gc_pages_out_i   (gc_pages_out),
      .erase_valid_o    (erase_valid),
      .erase_ready_i    (erase_ready),
      .erase_o          (erase),
      .erase_cpl_valid_i(erase_cpl_valid),
      .erase_cpl_ready_o(erase_cpl_ready),
      .erase_cpl_i      (erase_cpl),
      .erased_valid_o   (erased_valid),
      .erased_ready_i   (erased_ready),
      .erased_o         (erased),
      .gc_fwd_valid_i   (gc_fwd_valid),
      .gc_fwd_handle_i  (gc_fwd_handle),
      .rel_valid_i      (host_rel_valid_i),
      .rel_ready_o      (host_rel_ready_o),
      .rel_i            (host_rel_i),
      .stamp_next_i     (stamp_lookup),
      .stamp_oldest_i   (stamp_oldest),
      .clean_pass_req_o (clean_pass_req),
      .clean_pass_start_i(clean_pass_start),
      .clean_pass_end_i (clean_pass_end),
      .rec_write_busy_i (rec_write_busy),
      .dram_ar_valid_o  (dram_ar_valid[DRAM_PORT_GC]),
      .dram_ar_ready_i  (dram_ar_ready[DRAM_PORT_GC]),
      .dram_ar_o        (dram_ar[DRAM_PORT_GC]),
      .dram_r_valid_i   (dram_r_valid[DRAM_PORT_GC]),
      .dram_r_ready_o   (dram_r_ready[DRAM_PORT_GC]),
      .dram_r_i         (dram_r[DRAM_PORT_GC]),
      .buf_ar_valid_o   (buf_ar_valid[BUF_PORT_GC]),
      .buf_ar_ready_i   (buf_ar_ready[BUF_PORT_GC]),
      .buf_ar_o         (buf_ar[BUF_PORT_GC]),
      .buf_r_valid_i    (buf_r_valid[BUF_PORT_GC]),
      .buf_r_ready_o    (buf_r_ready[BUF_PORT_GC]),
      .buf_r_i          (buf_r[BUF_PORT_GC]),
      .idle_o           (gc_busy_idle),
      .feed_idle_o      (gc_feed_idle),
      .no_space_o       (gc_no_space),
      .evt_victim_o     (evt_victim),
      .evt_reloc_o      (evt_reloc),
      .evt_erase_o      (evt_gc_erase),
      .err_valid_o      (err_valid[ERR_SRC_GC]),
      .err_ready_i      (err_ready[ERR_SRC_GC]),
      .err_o            (err[ERR_SRC_GC])
  );

  // The GC unit only reads
  assign dram_aw_valid[DRAM_PORT_GC] = 1'b0;
  assign dram_aw[DRAM_PORT_GC] = '0;
  assign dram_w_valid[DRAM_PORT_GC] = 1'b0;
  assign dram_w[DRAM_PORT_GC] = '0;
  assign dram_b_ready[DRAM_PORT_GC] = 1'b1;
  assign buf_aw_valid[BUF_PORT_GC] = 1'b0;
  assign buf_aw[BUF_PORT_GC] = '0;
  assign buf_w_valid[BUF_PORT_GC] = 1'b0;
  assign buf_w[BUF_PORT_GC] = '0;
  assign buf_b_ready[BUF_PORT_GC] = 1'b1;

  // Collect what only the GC, reconstruction and rebuild units consume
  // The erase fence takes the lookup stamp, so the next stamp is left to the bench
  assign unused_stamp_next = ^stamp_next;

  assign unused_next_stage = ^{
    evt_victim,
    evt_reloc,
    evt_gc_erase,
    evt_recon,
    held_slot,
    die_fail_evt_die
  };

  assign map_src_req_valid[MSRC_REBUILD] = 1'b0;
  assign map_src_req[MSRC_REBUILD] = '0;
  assign map_src_rsp_ready[MSRC_REBUILD] = 1'b1;

  assign err_valid[ERR_SRC_REBUILD] = 1'b0;
  assign err[ERR_SRC_REBUILD] = '0;


  // ---------------------------------------------------------------------------
  // AXI masters
  // ---------------------------------------------------------------------------

  mdn_axi_rd_arb #(
      .NumPorts(4)
  ) u_dram_rd_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_ar_valid_i(dram_ar_valid),
      .port_ar_ready_o(dram_ar_ready),
      .port_ar_i      (dram_ar),
      .port_r_valid_o (dram_r_valid),
      .port_r_ready_i (dram_r_ready),
      .port_r_o       (dram_r),
      .m_ar_valid_o   (dram_arvalid_o),
      .m_ar_ready_i   (dram_arready_i),
      .m_ar_id_o      (dram_arid_o),
      .m_ar_addr_o    (dram_araddr_o),
      .m_ar_len_o     (dram_arlen_o),
      .m_r_valid_i    (dram_rvalid_i),
      .m_r_ready_o    (dram_rready_o),
      .m_r_id_i       (dram_rid_i),
      .m_r_data_i     (dram_rdata_i),
      .m_r_resp_i     (dram_rresp_i),
      .m_r_last_i     (dram_rlast_i)
  );

  // Only the parity unit locks a write address channel
  for (genvar port = 0; port < 4; port++) begin : g_dram_aw_lock
    assign dram_aw_lock[port] = 1'b0;
    assign dram_aw_end[port]  = 1'b0;
  end

  assign buf_aw_lock[BUF_PORT_META] = 1'b0;
  assign buf_aw_lock[BUF_PORT_RECON] = 1'b0;
  assign buf_aw_lock[BUF_PORT_GC] = 1'b0;
  assign buf_aw_end[BUF_PORT_META] = 1'b0;
  assign buf_aw_end[BUF_PORT_RECON] = 1'b0;
  assign buf_aw_end[BUF_PORT_GC] = 1'b0;

  mdn_axi_wr_arb #(
      .NumPorts(4)
  ) u_dram_wr_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_aw_valid_i(dram_aw_valid),
      .port_aw_ready_o(dram_aw_ready),
      .port_aw_i      (dram_aw),
      .port_aw_lock_i (dram_aw_lock),
      .port_aw_end_i  (dram_aw_end),
      .port_w_valid_i (dram_w_valid),
      .port_w_ready_o (dram_w_ready),
      .port_w_i       (dram_w),
      .port_b_valid_o (dram_b_valid),
      .port_b_ready_i (dram_b_ready),
      .port_b_o       (dram_b),
      .m_aw_valid_o   (dram_awvalid_o),
      .m_aw_ready_i   (dram_awready_i),
      .m_aw_id_o      (dram_awid_o),
      .m_aw_addr_o    (dram_awaddr_o),
      .m_aw_len_o     (dram_awlen_o),
      .m_w_valid_o    (dram_wvalid_o),
      .m_w_ready_i    (dram_wready_i),
      .m_w_data_o     (dram_wdata_o),
      .m_w_strb_o     (dram_wstrb_o),
      .m_w_last_o     (dram_wlast_o),
      .m_b_valid_i    (dram_bvalid_i),
      .m_b_ready_o    (dram_bready_o),
      .m_b_id_i       (dram_bid_i),
      .m_b_resp_i     (dram_bresp_i)
  );

  mdn_axi_rd_arb #(
      .NumPorts(4)
  ) u_buf_rd_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_ar_valid_i(buf_ar_valid),
      .port_ar_ready_o(buf_ar_ready),
      .port_ar_i      (buf_ar),
      .port_r_valid_o (buf_r_valid),
      .port_r_ready_i (buf_r_ready),
      .port_r_o       (buf_r),
      .m_ar_valid_o   (buf_arvalid_o),
      .m_ar_ready_i   (buf_arready_i),
      .m_ar_id_o      (buf_arid_o),
      .m_ar_addr_o    (buf_araddr_o),
      .m_ar_len_o     (buf_arlen_o),
      .m_r_valid_i    (buf_rvalid_i),
      .m_r_ready_o    (buf_rready_o),
      .m_r_id_i       (buf_rid_i),
      .m_r_data_i     (buf_rdata_i),
      .m_r_resp_i     (buf_rresp_i),
      .m_r_last_i     (buf_rlast_i)
  );

  mdn_axi_wr_arb #(
      .NumPorts  (4),
      .LockGrants(SectorsPerPage)
  ) u_buf_wr_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .port_aw_valid_i(buf_aw_valid),
      .port_aw_ready_o(buf_aw_ready),
      .port_aw_i      (buf_aw),
      .port_aw_lock_i (buf_aw_lock),
      .port_aw_end_i  (buf_aw_end),
      .port_w_valid_i (buf_w_valid),
      .port_w_ready_o (buf_w_ready),
      .port_w_i       (buf_w),
      .port_b_valid_o (buf_b_valid),
      .port_b_ready_i (buf_b_ready),
      .port_b_o       (buf_b),
      .m_aw_valid_o   (buf_awvalid_o),
      .m_aw_ready_i   (buf_awready_i),
      .m_aw_id_o      (buf_awid_o),
      .m_aw_addr_o    (buf_awaddr_o),
      .m_aw_len_o     (buf_awlen_o),
      .m_w_valid_o    (buf_wvalid_o),
      .m_w_ready_i    (buf_wready_i),
      .m_w_data_o     (buf_wdata_o),
      .m_w_strb_o     (buf_wstrb_o),
      .m_w_last_o     (buf_wlast_o),
      .m_b_valid_i    (buf_bvalid_i),
      .m_b_ready_o    (buf_bready_o),
      .m_b_id_i       (buf_bid_i),
      .m_b_resp_i     (buf_bresp_i)
  );

  // 16-byte INCR bursts only
  assign dram_arsize_o  = 3'd4;
  assign dram_arburst_o = 2'b01;
  assign dram_awsize_o  = 3'd4;
  assign dram_awburst_o = 2'b01;
  assign buf_arsize_o   = 3'd4;
  assign buf_arburst_o  = 2'b01;
  assign buf_awsize_o   = 3'd4;
  assign buf_awburst_o  = 2'b01;

  // ---------------------------------------------------------------------------
  // Build checks and port assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_channels_in_range, NumChannels >= MinChannels && NumChannels <= MaxChannels)
  `MDN_ASSERT_INIT(mdn_ways_in_range, WaysPerChannel >= MinWays && WaysPerChannel <= MaxWays)
  `MDN_ASSERT_INIT(mdn_group_in_range, GroupWidth >= MinGroupWidth && GroupWidth <= MaxGroupWidth)
  `MDN_ASSERT_INIT(mdn_blocks_in_range, NumBlocks >= MinBlocks && NumBlocks <= MaxBlocks)
  `MDN_ASSERT_INIT(
      mdn_pages_in_range,
      PagesPerBlock == ProofPages || (PagesPerBlock >= MinPages && PagesPerBlock <= MaxPages))
  `MDN_ASSERT_INIT(mdn_lines_in_range, CacheLines >= MinCacheLines && CacheLines <= MaxCacheLines)

  `MDN_ASSERT_HANDSHAKE(mdn_host_cpl, host_cpl_valid_o, host_cpl_ready_i, host_cpl_o, clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_dram_ar, dram_arvalid_o, dram_arready_i, {dram_arid_o, dram_araddr_o,
                                                                      dram_arlen_o}, clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_dram_aw, dram_awvalid_o, dram_awready_i, {dram_awid_o, dram_awaddr_o,
                                                                      dram_awlen_o}, clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_dram_w, dram_wvalid_o, dram_wready_i, {dram_wdata_o, dram_wlast_o},
                        clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_buf_ar, buf_arvalid_o, buf_arready_i, {buf_arid_o, buf_araddr_o,
                                                                   buf_arlen_o}, clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_buf_aw, buf_awvalid_o, buf_awready_i, {buf_awid_o, buf_awaddr_o,
                                                                   buf_awlen_o}, clk_i, rst_n)
  `MDN_ASSERT_HANDSHAKE(mdn_buf_w, buf_wvalid_o, buf_wready_i, {buf_wdata_o, buf_wlast_o}, clk_i,
                        rst_n)
  `MDN_ASSERT(mdn_no_cmd_in_reset, !rst_n |-> !host_cmd_ready_o, clk_i, 1'b1)
  `MDN_ASSERT(mdn_no_cmd_disabled, !cfg.enable |-> !host_cmd_ready_o, clk_i, rst_n)

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_chan_assert
    `MDN_ASSERT_HANDSHAKE(mdn_chan_cmd, chan_cmd_valid_o[channel], chan_cmd_ready_i[channel],
                          chan_cmd_o[channel], clk_i, rst_n)
  end

endmodule
