// Host and GC write streams

`include "mdn_assert.svh"

module mdn_alloc
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Host write units and flush markers
    input  logic                   wr_unit_valid_i,
    output logic                   wr_unit_ready_o,
    input  wr_unit_t               wr_unit_i,
    input  logic                   pad_req_i,
    output logic                   win_retire_valid_o,
    output logic     [WinIdxW-1:0] win_retire_idx_o,
    output logic                   wr_done_valid_o,
    input  logic                   wr_done_ready_i,
    output wr_done_t               wr_done_o,

    // Relocated units for the GC stream
    input  logic     gc_unit_valid_i,
    output logic     gc_unit_ready_o,
    input  gc_unit_t gc_unit_i,
    input  logic     gc_pad_req_i,
    input  logic     gc_feed_idle_i,
    output logic     gc_idle_o,
    output logic [GcUnitSeqW-1:0] gc_committed_o,
    output logic                  gc_done_valid_o,
    input  logic                  gc_done_ready_i,
    output gc_page_done_t         gc_done_o,
    output logic                  gc_pages_out_o,

    // Stripe pads asked for by reconstruction, per stream
    input logic [1:0] stripe_pad_req_i,

    // Map updates
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Program descriptors and their completions
    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    output prog_desc_t prog_o,
    input  logic       prog_cpl_valid_i,
    output logic       prog_cpl_ready_o,
    input  prog_cpl_t  prog_cpl_i,
    output logic       fail_clear_valid_o,
    input  logic       fail_clear_ready_i,
    output page_addr_t fail_clear_o,

    // Parity slots and XOR requests
    output logic                                slot_want_o,
    input  logic                                slot_valid_i,
    input  logic       [SlotW-1:0]              slot_i,
    output logic                                slot_take_o,
    output logic                                xor_valid_o,
    input  logic                                xor_ready_i,
    output xor_req_t                            xor_o,
    input  logic       [      1:0][XorSeqW-1:0] xor_retired_i,
    output logic                                par_desc_valid_o,
    input  logic                                par_desc_ready_i,
    output prog_desc_t                          par_desc_o,
    output logic                                slot_free_valid_o,
    input  logic                                slot_free_ready_i,
    output slot_free_t                          slot_free_o,
    input  logic                                held_valid_i,
    output slot_stripe_t [NumSlots-1:0]         slot_stripe_o,
    input  logic                                unprot_valid_i,
    output logic                                unprot_ready_o,
    input  logic         [        SlotW-1:0]    unprot_slot_i,

    // Erase results taken by the metadata unit
    input logic       erased_valid_i,
    input erase_cpl_t erased_i,

    // P2L beats, staged LBAs of a failed page and summary copies
    output logic         p2l_valid_o,
    input  logic         p2l_ready_i,
    output p2l_beat_t    p2l_o,
    output logic         p2l_query_valid_o,
    input  logic         p2l_query_ready_i,
    output p2l_query_t   p2l_query_o,
    input  logic         p2l_answer_valid_i,
    output logic         p2l_answer_ready_o,
    input  p2l_answer_t  p2l_answer_i,
    output logic         sum_req_valid_o,
    input  logic         sum_req_ready_i,
    output summary_req_t sum_req_o,
    input  logic         sum_done_valid_i,
    output logic         sum_done_ready_o,

    // Superblock records, claims, flags and the free candidate
    output logic                       rec_req_valid_o,
    input  logic                       rec_req_ready_i,
    output sb_rec_req_t                rec_req_o,
    input  logic                       rec_rsp_valid_i,
    output logic                       rec_rsp_ready_o,
    input  sb_rec_rsp_t                rec_rsp_i,
    output logic                       claim_valid_o,
    input  logic                       claim_ready_i,
    output sb_claim_t                  claim_o,
    input  logic                       claim_rsp_valid_i,
    output logic                       claim_rsp_ready_o,
    input  sb_claim_rsp_t              claim_rsp_i,
    output logic                       flag_valid_o,
    input  logic                       flag_ready_i,
    output sb_flag_t                   flag_o,
    input  logic                       free_cand_valid_i,
    input  logic          [BlockW-1:0] free_cand_i,
    input  logic          [  BlockW:0] free_count_i,

    // Dies left out of newly opened superblocks, and failed dies
    input logic [NumDies-1:0] die_excl_mask_i,
    input logic [NumDies-1:0] die_failed_mask_i,

    // Dies whose next program the scheduler can take at once
    input logic [NumDies-1:0] die_room_i,

    // Host credits granted by GC victims
    input  logic                   credit_valid_i,
    input  logic [ValidCountW-1:0] credit_i,
    output logic                   credit_wait_o,
    output logic                   sb_wait_o,

    // Early close of superblocks holding a failed die
    input  logic            close_req_valid_i,
    output logic            close_req_ready_o,
    input  logic [DieW-1:0] close_req_die_i,

    // Open superblocks per stream, and whether their members hold a failed die
    output logic [1:0]             open_valid_o,
    output logic [1:0][BlockW-1:0] open_sb_o,
    output logic [1:0]             open_failed_o,

    // Member mask of the superblock opened last by either stream
    output logic               opened_valid_o,
    output logic [NumDies-1:0] opened_member_o,

    // Events, status and error log
    output logic       evt_stripe_close_o,
    output logic       evt_pad_page_o,
    output logic       host_idle_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);


  import mdn_alloc_pkg::*;

  localparam int unsigned NumStreams = 2;
  localparam logic [XorSeqW-1:0] XorWindow = XorSeqW'(XorOutstandingMax + SectorsPerPage);

  logic active_q;

  // Slot release through commit tracking
  logic cpl_free_valid;
  logic cpl_free_ready;
  slot_free_t cpl_free;
  logic hold_pending;
  logic parity_die_gone;
  logic cpl_given_up;
  logic gc_drained;

  // Stream to shared stages
  logic [NumStreams-1:0] open_req;
  logic [NumStreams-1:0] open_done;
  logic [BlockW-1:0] rec_open_sb;
  logic [NumDies-1:0] rec_open_member;
  logic [GroupPosW-1:0] rec_open_rotation;
  logic [NumStreams-1:0] close_req;
  alloc_close_t [NumStreams-1:0] close_info;
  logic [NumStreams-1:0] close_done;
  stream_e slot_take_stream;
  logic gc_order_full;
  logic host_sb_wait;
  logic [NumStreams-1:0] page_valid;
  logic [NumStreams-1:0] page_ready;
  alloc_page_t [NumStreams-1:0] page;
  logic [NumStreams-1:0] rewrite_valid;
  logic [NumStreams-1:0] rewrite_ready;
  alloc_rewrite_t rewrite;
  logic [NumStreams-1:0] stream_idle;


  // Completion and issue signals
  logic done_any;
  stream_e done_stream;
  logic [BlockW-1:0] done_sb;
  prog_kind_e done_kind;
  logic done_fail;
  logic done_set;
  logic [PageSeqW-1:0] done_seq;
  logic clear_any;
  stream_e clear_stream;
  logic [BlockW-1:0] clear_sb;
  logic [MapPendW-1:0] map_pending;
  logic map_acc;
  logic [CommitTagW-1:0] gc_tag;
  logic [2:0] gc_map_owed;
  logic gc_map_rsp;
  logic p2l_pending;
  logic issue_busy;
  logic [NumStreams-1:0][XorSeqW-1:0] xor_end;
  logic [NumStreams-1:0] xor_drained;
  logic [NumStreams-1:0][XorSeqW-1:0] xor_ahead;
  logic cpl_ready;
  logic cpl_idle;
  logic flush_done_valid;
  logic flush_done_ready;
  logic [TagW-1:0] flush_tag;
  logic unprot_ready;
  slot_stripe_t unprot_stripe;
  logic [1:0] unprot_close;
  logic retire_valid;
  logic retire_ready;
  logic unprot_done;
  logic [BlockW-1:0] unprot_done_sb;
  logic held_close;
  logic [BlockW-1:0] held_close_sb;
  alloc_retire_t retire;

  // Credits
  logic throttle;
  logic host_allow;
  logic [CreditW-1:0] credit_q;
  logic credit_use;

  // Outputs and inputs with no use here
  logic unused_claim_rsp_ready;
  logic unused_rec_rsp_ready;
  logic unused_in;

  // Error log
  logic rec_err_valid;
  err_entry_t rec_err;
  logic cpl_err_valid;
  err_entry_t cpl_err;
  logic lost_err_valid;
  logic lost_err_ready;
  logic [31:0] lost_err_info;
  logic err_valid_q;
  err_entry_t err_q;
  logic err_overflow_q;

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end


  // Consume one credit per host unit while free space is low
  assign throttle = (free_count_i <= cfg_i.gc_threshold);
  assign host_allow = !throttle || (credit_q != '0);
  assign credit_use = throttle && wr_unit_valid_i && wr_unit_ready_o && (wr_unit_i.kind == WU_DATA);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (credit_valid_i ? CreditW'(credit_i) : '0) - CreditW'(credit_use);
    end
  end

  // Report host units held back for want of credits, and the host stream waiting to open a
  // superblock while only those kept for GC are free
  assign credit_wait_o = active_q && throttle && (credit_q == '0) && wr_unit_valid_i &&
                         (wr_unit_i.kind == WU_DATA);
  assign sb_wait_o = active_q && host_sb_wait;

  // Streams, their inputs and the ports they share
  mdn_alloc_streams #(
      .NumStreams(NumStreams)
  ) u_streams (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .active_i           (active_q),
      .wr_unit_valid_i    (wr_unit_valid_i),
      .wr_unit_ready_o    (wr_unit_ready_o),
      .wr_unit_i          (wr_unit_i),
      .host_allow_i       (host_allow),
      .pad_req_i          (pad_req_i),
      .gc_unit_valid_i    (gc_unit_valid_i),
      .gc_unit_ready_o    (gc_unit_ready_o),
      .gc_unit_i          (gc_unit_i),
      .gc_pad_req_i       (gc_pad_req_i),
      .gc_feed_idle_i     (gc_feed_idle_i),
      .stripe_pad_req_i   (stripe_pad_req_i),
      .close_req_valid_i  (close_req_valid_i),
      .close_req_ready_o  (close_req_ready_o),
      .close_req_die_i    (close_req_die_i),
      .die_failed_mask_i  (die_failed_mask_i),
      .unprot_close_i     (unprot_close),
      .unprot_sb_i        (unprot_stripe.sb),
      .open_req_o         (open_req),
      .open_done_i        (open_done),
      .rec_open_sb_i      (rec_open_sb),
      .rec_open_member_i  (rec_open_member),
      .rec_open_rotation_i(rec_open_rotation),
      .close_req_o        (close_req),
      .close_o            (close_info),
      .close_done_i       (close_done),
      .slot_want_o        (slot_want_o),
      .slot_valid_i       (slot_valid_i),
      .slot_i             (slot_i),
      .slot_take_o        (slot_take_o),
      .slot_take_stream_o (slot_take_stream),
      .gc_order_full_i    (gc_order_full),
      .page_valid_o       (page_valid),
      .page_ready_i       (page_ready),
      .page_o             (page),
      .rewrite_valid_i    (rewrite_valid),
      .rewrite_ready_o    (rewrite_ready),
      .rewrite_i          (rewrite),
      .p2l_query_valid_o  (p2l_query_valid_o),
      .p2l_query_ready_i  (p2l_query_ready_i),
      .p2l_query_o        (p2l_query_o),
      .p2l_answer_valid_i (p2l_answer_valid_i),
      .p2l_answer_ready_o (p2l_answer_ready_o),
      .p2l_answer_i       (p2l_answer_i),
      .p2l_pending_i      (p2l_pending),
      .sum_req_valid_o    (sum_req_valid_o),
      .sum_req_ready_i    (sum_req_ready_i),
      .sum_req_o          (sum_req_o),
      .sum_done_valid_i   (sum_done_valid_i),
      .sum_done_ready_o   (sum_done_ready_o),
      .done_any_i         (done_any),
      .done_stream_i      (done_stream),
      .done_sb_i          (done_sb),
      .done_kind_i        (done_kind),
      .done_fail_i        (done_fail),
      .done_set_i         (done_set),
      .done_seq_i         (done_seq),
      .clear_any_i        (clear_any),
      .clear_stream_i     (clear_stream),
      .clear_sb_i         (clear_sb),
      .flush_done_valid_o (flush_done_valid),
      .flush_done_ready_i (flush_done_ready),
      .flush_tag_o        (flush_tag),
      .open_valid_o       (open_valid_o),
      .open_sb_o          (open_sb_o),
      .open_failed_o      (open_failed_o),
      .stream_idle_o      (stream_idle),
      .evt_pad_page_o     (evt_pad_page_o)
  );


  mdn_alloc_rec u_rec (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .open_req_i       (open_req),
      .open_done_o      (open_done),
      .open_sb_o        (rec_open_sb),
      .open_member_o    (rec_open_member),
      .open_rotation_o  (rec_open_rotation),
      .free_cand_valid_i(free_cand_valid_i),
      .free_cand_i      (free_cand_i),
      .free_count_i     (free_count_i),
      .die_excl_mask_i  (die_excl_mask_i),
      .die_failed_mask_i(die_failed_mask_i),
      .retire_valid_i   (retire_valid),
      .retire_ready_o   (retire_ready),
      .retire_i         (retire),
      .close_req_i      (close_req),
      .close_i          (close_info),
      .close_done_o     (close_done),
      .held_close_o     (held_close),
      .held_close_sb_o  (held_close_sb),
      .unprot_done_o    (unprot_done),
      .unprot_done_sb_o (unprot_done_sb),
      .claim_valid_o    (claim_valid_o),
      .claim_ready_i    (claim_ready_i),
      .claim_o          (claim_o),
      .claim_rsp_valid_i(claim_rsp_valid_i && active_q),
      .claim_rsp_ready_o(unused_claim_rsp_ready),
      .claim_rsp_i      (claim_rsp_i),
      .rec_req_valid_o  (rec_req_valid_o),
      .rec_req_ready_i  (rec_req_ready_i),
      .rec_req_o        (rec_req_o),
      .rec_rsp_valid_i  (rec_rsp_valid_i && active_q),
      .rec_rsp_ready_o  (unused_rec_rsp_ready),
      .rec_rsp_i        (rec_rsp_i),
      .err_valid_o      (rec_err_valid),
      .err_o            (rec_err),
      .host_sb_wait_o   (host_sb_wait)
  );

  assign claim_rsp_ready_o = active_q;
  assign rec_rsp_ready_o   = active_q;

  mdn_alloc_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .die_room_i        (die_room_i),
      .page_valid_i      (page_valid),
      .page_ready_o      (page_ready),
      .page_i            (page),
      .prog_valid_o      (prog_valid_o),
      .prog_ready_i      (prog_ready_i),
      .prog_o            (prog_o),
      .xor_valid_o       (xor_valid_o),
      .xor_ready_i       (xor_ready_i),
      .xor_o             (xor_o),
      .xor_end_o         (xor_end),
      .par_desc_valid_o  (par_desc_valid_o),
      .par_desc_ready_i  (par_desc_ready_i),
      .par_desc_o        (par_desc_o),
      .p2l_valid_o       (p2l_valid_o),
      .p2l_ready_i       (p2l_ready_i),
      .p2l_o             (p2l_o),
      .map_req_valid_o   (map_req_valid_o),
      .map_req_ready_i   (map_req_ready_i),
      .map_req_o         (map_req_o),
      .win_retire_valid_o(win_retire_valid_o),
      .win_retire_idx_o  (win_retire_idx_o),
      .fail_clear_valid_o(fail_clear_valid_o),
      .fail_clear_ready_i(fail_clear_ready_i),
      .fail_clear_o      (fail_clear_o),
      .gc_tag_i          (gc_tag),
      .gc_map_owed_o     (gc_map_owed),
      .clear_acc_o       (clear_any),
      .clear_stream_o    (clear_stream),
      .clear_sb_o        (clear_sb),
      .map_pending_o     (map_pending),
      .map_acc_o         (map_acc),
      .p2l_pending_o     (p2l_pending),
      .busy_o            (issue_busy),
      .evt_stripe_close_o(evt_stripe_close_o),
      .lost_valid_o      (lost_err_valid),
      .lost_ready_i      (lost_err_ready),
      .lost_info_o       (lost_err_info)
  );

  // Take every map response at once. Only those of the GC stream's updates are used, by the
  // commit count.
  assign map_rsp_ready_o = active_q;
  assign gc_map_rsp = map_rsp_valid_i && map_rsp_ready_o && map_rsp_i.ctx[MapCtxGcBit];

  mdn_alloc_cpl u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .prog_cpl_valid_i  (prog_cpl_valid_i && active_q),
      .prog_cpl_ready_o  (cpl_ready),
      .prog_cpl_i        (prog_cpl_i),
      .map_pending_i     (map_pending),
      .map_acc_i         (map_acc),
      .xor_end_i         (xor_end[STREAM_HOST]),
      .xor_retired_i     (xor_retired_i[STREAM_HOST]),
      .gc_issue_i        (prog_valid_o && prog_ready_i && (prog_o.kind == PK_DATA) &&
                          (prog_o.stream == STREAM_GC)),
      .gc_xor_end_i      (xor_end[STREAM_GC]),
      .gc_xor_retired_i  (xor_retired_i[STREAM_GC]),
      .gc_done_valid_o   (gc_done_valid_o),
      .gc_done_ready_i   (gc_done_ready_i),
      .gc_done_o         (gc_done_o),
      .gc_pages_out_o    (gc_pages_out_o),
      .wr_done_valid_o   (wr_done_valid_o),
      .wr_done_ready_i   (wr_done_ready_i),
      .wr_done_o         (wr_done_o),
      .flush_done_valid_i(flush_done_valid),
      .flush_done_ready_o(flush_done_ready),
      .flush_tag_i       (flush_tag),
      .held_valid_i      (held_valid_i || hold_pending),
      .given_up_i        (cpl_given_up),
      .die_failed_mask_i (die_failed_mask_i),
      .parity_die_gone_o (parity_die_gone),
      .unprot_valid_i    (unprot_valid_i && active_q),
      .unprot_ready_o    (unprot_ready),
      .unprot_stripe_i   (unprot_stripe),
      .slot_free_valid_o (cpl_free_valid),
      .slot_free_ready_i (cpl_free_ready),
      .slot_free_o       (cpl_free),
      .flag_valid_o      (flag_valid_o),
      .flag_ready_i      (flag_ready_i),
      .flag_o            (flag_o),
      .retire_valid_o    (retire_valid),
      .retire_ready_i    (retire_ready),
      .retire_o          (retire),
      .rewrite_valid_o   (rewrite_valid),
      .rewrite_ready_i   (rewrite_ready),
      .rewrite_o         (rewrite),
      .done_valid_o      (done_any),
      .done_stream_o     (done_stream),
      .done_sb_o         (done_sb),
      .done_kind_o       (done_kind),
      .done_fail_o       (done_fail),
      .done_set_o        (done_set),
      .done_seq_o        (done_seq),
      .err_valid_o       (cpl_err_valid),
      .err_o             (cpl_err),
      .idle_o            (cpl_idle)
  );

  assign prog_cpl_ready_o = active_q && cpl_ready;
  assign unprot_ready_o = active_q && unprot_ready;

  // Close a stream's superblock early when one of its stripes is left without parity, so GC
  // picks it at once by its flag instead of when the stream has filled it
  assign unprot_close[STREAM_HOST] = unprot_valid_i && unprot_ready_o &&
                                     (unprot_stripe.stream == STREAM_HOST);
  assign unprot_close[STREAM_GC] = unprot_valid_i && unprot_ready_o &&
                                   (unprot_stripe.stream == STREAM_GC);

  // Look up the stripe of an unprotected slot without indexing past the slots
  always_comb begin
    unprot_stripe = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (unprot_slot_i == SlotW'(s)) begin
        unprot_stripe = slot_stripe_o[s];
      end
    end
  end

  // Release a slot only after every page of its stripe has reported
  assign gc_drained = gc_idle_o && !gc_unit_valid_i;

  mdn_alloc_commit u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (slot_take_o),
      .take_stream_i (slot_take_stream),
      .take_slot_i   (slot_i),
      .issue_i       (prog_valid_o && prog_ready_i),
      .issue_desc_i  (prog_o),
      .cpl_i         (prog_cpl_valid_i && prog_cpl_ready_o),
      .cpl_desc_i    (prog_cpl_i),
      .issue_map_owed_i(gc_map_owed),
      .issue_tag_o   (gc_tag),
      .map_rsp_i     (gc_map_rsp),
      .map_rsp_tag_i (map_rsp_i.ctx[CommitTagW-1:0]),
      .free_valid_i  (cpl_free_valid),
      .free_ready_o  (cpl_free_ready),
      .free_i        (cpl_free),
      .free_valid_o  (slot_free_valid_o),
      .free_ready_i  (slot_free_ready_i),
      .free_o        (slot_free_o),
      .hold_pending_o(hold_pending),
      .held_valid_i  (held_valid_i),
      .parity_die_gone_i(parity_die_gone),
      .cpl_given_up_o(cpl_given_up),
      .unprot_i      (unprot_valid_i && unprot_ready_o),
      .unprot_slot_i (unprot_slot_i),
      .unprot_done_i (unprot_done),
      .unprot_done_sb_i(unprot_done_sb),
      .erased_i      (erased_valid_i),
      .erased_sb_i   (erased_i.block),
      .held_close_i  (held_close),
      .held_close_sb_i(held_close_sb),
      .gc_accept_i   (gc_unit_valid_i && gc_unit_ready_o),
      .gc_drained_i  (gc_drained),
      .slot_stripe_o (slot_stripe_o),
      .gc_committed_o(gc_committed_o),
      .gc_order_full_o(gc_order_full)
  );

  // Take a lost rewrite only in a cycle that nothing else logs, because its source waits
  assign lost_err_ready = !rec_err_valid && !cpl_err_valid && (!err_valid_q || err_ready_i);

  // Keep one error entry and count what is dropped behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_overflow_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if ((rec_err_valid || cpl_err_valid) && (!err_valid_q || err_ready_i)) begin
        err_valid_q <= 1'b1;
        err_q <= cpl_err_valid ? cpl_err : rec_err;
      end else if (lost_err_valid && lost_err_ready) begin
        err_valid_q <= 1'b1;
        err_q <= '{src: ERR_SRC_ALLOC, code: ERR_LOST, info: lost_err_info};
      end
      if ((rec_err_valid && cpl_err_valid) ||
          ((rec_err_valid || cpl_err_valid) && err_valid_q && !err_ready_i)) begin
        err_overflow_q <= 1'b1;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign unused_in = ^{unused_claim_rsp_ready, unused_rec_rsp_ready, map_rsp_i.src,
                       map_rsp_i.ctx[MapCtxGcBit-1:CommitTagW], map_rsp_i.op, map_rsp_i.old_entry,
                       map_rsp_i.applied, map_rsp_i.error, erased_i.die, erased_i.ok};

  // Status and events
  assign xor_drained[STREAM_HOST] = (xor_retired_i[STREAM_HOST] == xor_end[STREAM_HOST]);
  assign xor_drained[STREAM_GC] = (xor_retired_i[STREAM_GC] == xor_end[STREAM_GC]);
  assign xor_ahead[STREAM_HOST] = xor_end[STREAM_HOST] - xor_retired_i[STREAM_HOST];
  assign xor_ahead[STREAM_GC] = xor_end[STREAM_GC] - xor_retired_i[STREAM_GC];

  // Idle also waits for the shared issue stage, which may still owe a finished page's requests,
  // and for the parity unit to finish reading the stream's handles
  assign host_idle_o = stream_idle[STREAM_HOST] && !issue_busy && (map_pending == '0) &&
                       cpl_idle && xor_drained[STREAM_HOST];
  assign gc_idle_o = stream_idle[STREAM_GC] && !issue_busy && (map_pending == '0) &&
                     xor_drained[STREAM_GC];

  // Show the members of each open to GC, which sizes a destination superblock from them
  assign opened_valid_o = |open_done;
  assign opened_member_o = rec_open_member;


  `MDN_ASSERT_HANDSHAKE(mdn_alloc_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_map_rsp, map_rsp_valid_i, map_rsp_ready_o, map_rsp_i)
  `MDN_ASSERT(mdn_alloc_map_rsp_src, map_rsp_valid_i |-> map_rsp_i.src == MSRC_ALLOC)
  `MDN_ASSERT(mdn_alloc_map_rsp_gc_cond,
              gc_map_rsp |-> map_rsp_i.op == MAP_COND_UPDATE)
  `MDN_ASSERT_KNOWN(mdn_alloc_map_rsp_valid_known, map_rsp_valid_i)
  `MDN_ASSERT(mdn_alloc_xor_window_host, xor_ahead[STREAM_HOST] <= XorWindow)
  `MDN_ASSERT(mdn_alloc_xor_window_gc, xor_ahead[STREAM_GC] <= XorWindow)

  // Keep a slot waiting for its record flag only when the completion stage writes that flag
  for (genvar s = 0; s < NumSlots; s++) begin : g_unprot_logged
    `MDN_ASSERT(mdn_alloc_unprot_logged,
                $rose(slot_stripe_o[s].unprotected) |-> cpl_err_valid && cpl_err.code == ERR_UNPROTECTED)
  end

  `MDN_COVER(mdn_alloc_cover_err_overflow, err_overflow_q)
  `MDN_ASSERT_KNOWN(mdn_alloc_wr_unit_valid_known, wr_unit_valid_i)
  `MDN_ASSERT_KNOWN(mdn_alloc_gc_unit_valid_known, gc_unit_valid_i)

endmodule
