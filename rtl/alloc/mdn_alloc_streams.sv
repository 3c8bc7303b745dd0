// Host and GC streams and the ports they share

`include "mdn_assert.svh"

module mdn_alloc_streams
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
#(
    parameter int unsigned NumStreams = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic active_i,

    // Host write units and flush markers
    input  logic     wr_unit_valid_i,
    output logic     wr_unit_ready_o,
    input  wr_unit_t wr_unit_i,
    input  logic     host_allow_i,
    input  logic     pad_req_i,

    // Relocated units for the GC stream
    input  logic     gc_unit_valid_i,
    output logic     gc_unit_ready_o,
    input  gc_unit_t gc_unit_i,
    input  logic     gc_pad_req_i,
    input  logic     gc_feed_idle_i,

    // Stripe pads asked for by reconstruction, per stream
    input logic [1:0] stripe_pad_req_i,

    // Early closes
    input  logic                  close_req_valid_i,
    output logic                  close_req_ready_o,
    input  logic [      DieW-1:0] close_req_die_i,
    input  logic [   NumDies-1:0] die_failed_mask_i,
    input  logic [NumStreams-1:0] unprot_close_i,
    input  logic [    BlockW-1:0] unprot_sb_i,

    // Superblock opens and closes through the record engine
    output logic         [NumStreams-1:0] open_req_o,
    input  logic         [NumStreams-1:0] open_done_i,
    input  logic         [    BlockW-1:0] rec_open_sb_i,
    input  logic         [   NumDies-1:0] rec_open_member_i,
    input  logic         [ GroupPosW-1:0] rec_open_rotation_i,
    output logic         [NumStreams-1:0] close_req_o,
    output alloc_close_t [NumStreams-1:0] close_o,
    input  logic         [NumStreams-1:0] close_done_i,

    // Parity slots
    output logic                slot_want_o,
    input  logic                slot_valid_i,
    input  logic    [SlotW-1:0] slot_i,
    output logic                slot_take_o,
    output stream_e             slot_take_stream_o,
    input  logic                gc_order_full_i,

    // Placed pages and rewrites
    output logic           [NumStreams-1:0] page_valid_o,
    input  logic           [NumStreams-1:0] page_ready_i,
    output alloc_page_t    [NumStreams-1:0] page_o,
    input  logic           [NumStreams-1:0] rewrite_valid_i,
    output logic           [NumStreams-1:0] rewrite_ready_o,
    input  alloc_rewrite_t                  rewrite_i,

    // Shared P2L query and summary ports
    output logic         p2l_query_valid_o,
    input  logic         p2l_query_ready_i,
    output p2l_query_t   p2l_query_o,
    input  logic         p2l_answer_valid_i,
    output logic         p2l_answer_ready_o,
    input  p2l_answer_t  p2l_answer_i,
    input  logic         p2l_pending_i,
    output logic         sum_req_valid_o,
    input  logic         sum_req_ready_i,
    output summary_req_t sum_req_o,
    input  logic         sum_done_valid_i,
    output logic         sum_done_ready_o,

    // Completions and cleared failures
    input logic                      done_any_i,
    input stream_e                   done_stream_i,
    input logic       [  BlockW-1:0] done_sb_i,
    input prog_kind_e                done_kind_i,
    input logic                      done_fail_i,
    input logic                      done_set_i,
    input logic       [PageSeqW-1:0] done_seq_i,
    input logic                      clear_any_i,
    input stream_e                   clear_stream_i,
    input logic       [  BlockW-1:0] clear_sb_i,

    // Host flush completions
    output logic            flush_done_valid_o,
    input  logic            flush_done_ready_i,
    output logic [TagW-1:0] flush_tag_o,

    // Status and events
    output logic [NumStreams-1:0]             open_valid_o,
    output logic [NumStreams-1:0][BlockW-1:0] open_sb_o,
    output logic [NumStreams-1:0]             open_failed_o,
    output logic [NumStreams-1:0]             stream_idle_o,
    output logic                              evt_pad_page_o
);


  // Stream inputs
  alloc_unit_t host_unit;
  alloc_unit_t gc_unit;
  logic host_unit_ready;
  logic gc_unit_ready;
  logic gc_pad_q;
  logic gc_pad_pulse;
  logic [1:0] stripe_pad_q;
  logic [1:0] stripe_pad_pulse;

  // Stream to shared ports
  logic [1:0][NumDies-1:0] open_member;
  logic [NumStreams-1:0] want_slot;
  logic [NumStreams-1:0] slot_grant;
  logic [NumStreams-1:0] slot_asks;
  logic slot_prio_q;
  logic [NumStreams-1:0] query_valid;
  logic [NumStreams-1:0] query_ready;
  logic [NumStreams-1:0][PageSeqW-1:0] query_seq;
  logic [NumStreams-1:0] answer_valid;
  logic [NumStreams-1:0] sum_valid;
  logic [NumStreams-1:0] sum_ready;
  summary_req_t [NumStreams-1:0] sum;
  logic [NumStreams-1:0] sum_done;
  logic [NumStreams-1:0] done_valid;
  logic [NumStreams-1:0] clear_acc;
  logic [NumStreams-1:0] unit_waiting;
  logic [NumStreams-1:0] pad_page_evt;
  logic pad_evt_extra_q;


  // Shared query and summary ports, one request in flight each
  logic query_lock_q;
  logic query_wait_q;
  logic query_sel_q;
  logic query_sel;
  logic sum_lock_q;
  logic sum_wait_q;
  logic sum_sel_q;
  logic sum_sel;

  // Outputs with no use here
  logic unused_gc_flush_valid;
  logic [TagW-1:0] unused_gc_flush_tag;
  logic unused_in;

  // Map the port units onto stream units
  always_comb begin
    host_unit = '0;
    host_unit.lba = wr_unit_i.lba;
    host_unit.handle = wr_unit_i.handle;
    host_unit.tag = wr_unit_i.tag;
    host_unit.aux = EntryW'(wr_unit_i.win);
    gc_unit = '0;
    gc_unit.lba = gc_unit_i.lba;
    gc_unit.handle = gc_unit_i.handle;
    gc_unit.aux = gc_unit_i.source;
    gc_unit.lost = gc_unit_i.lost;
  end

  assign wr_unit_ready_o = active_i && host_unit_ready;
  assign gc_unit_ready_o = active_i && gc_unit_ready;

  // Take the pad requests on their rising edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_pad_q <= 1'b0;
      stripe_pad_q <= '0;
    end else begin
      gc_pad_q <= gc_pad_req_i;
      stripe_pad_q <= stripe_pad_req_i;
    end
  end

  assign gc_pad_pulse = gc_pad_req_i && !gc_pad_q;
  assign stripe_pad_pulse = stripe_pad_req_i & ~stripe_pad_q;
  assign close_req_ready_o = active_i;

  mdn_alloc_stream #(
      .Stream(STREAM_HOST)
  ) u_host (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .unit_valid_i      (wr_unit_valid_i && active_i),
      .unit_ready_o      (host_unit_ready),
      .unit_i            (host_unit),
      .unit_flush_i      (wr_unit_i.kind == WU_FLUSH),
      .unit_allow_i      (host_allow_i),
      .pad_req_i         (pad_req_i),
      .stripe_pad_i      (stripe_pad_pulse[STREAM_HOST]),
      .quiesce_hold_i    (1'b0),
      .flush_done_valid_o(flush_done_valid_o),
      .flush_done_ready_i(flush_done_ready_i),
      .flush_tag_o       (flush_tag_o),
      .close_die_valid_i (close_req_valid_i && close_req_ready_o),
      .close_die_i       (close_req_die_i),
      .member_failed_i   (open_failed_o[STREAM_HOST]),
      .unprot_close_i    (unprot_close_i[STREAM_HOST]),
      .unprot_sb_i       (unprot_sb_i),
      .open_req_o        (open_req_o[STREAM_HOST]),
      .open_done_i       (open_done_i[STREAM_HOST]),
      .open_sb_i         (rec_open_sb_i),
      .open_member_i     (rec_open_member_i),
      .open_rotation_i   (rec_open_rotation_i),
      .close_req_o       (close_req_o[STREAM_HOST]),
      .close_o           (close_o[STREAM_HOST]),
      .close_done_i      (close_done_i[STREAM_HOST]),
      .slot_want_o       (want_slot[STREAM_HOST]),
      .slot_grant_i      (slot_grant[STREAM_HOST]),
      .slot_i            (slot_i),
      .page_valid_o      (page_valid_o[STREAM_HOST]),
      .page_ready_i      (page_ready_i[STREAM_HOST]),
      .page_o            (page_o[STREAM_HOST]),
      .rewrite_valid_i   (rewrite_valid_i[STREAM_HOST]),
      .rewrite_ready_o   (rewrite_ready_o[STREAM_HOST]),
      .rewrite_i         (rewrite_i),
      .query_valid_o     (query_valid[STREAM_HOST]),
      .query_ready_i     (query_ready[STREAM_HOST]),
      .query_seq_o       (query_seq[STREAM_HOST]),
      .answer_valid_i    (answer_valid[STREAM_HOST]),
      .answer_i          (p2l_answer_i),
      .sum_valid_o       (sum_valid[STREAM_HOST]),
      .sum_ready_i       (sum_ready[STREAM_HOST]),
      .sum_o             (sum[STREAM_HOST]),
      .sum_done_i        (sum_done[STREAM_HOST]),
      .done_valid_i      (done_valid[STREAM_HOST]),
      .done_sb_i         (done_sb_i),
      .done_kind_i       (done_kind_i),
      .done_fail_i       (done_fail_i),
      .done_set_i        (done_set_i),
      .done_seq_i        (done_seq_i),
      .clear_acc_i       (clear_acc[STREAM_HOST]),
      .clear_sb_i        (clear_sb_i),
      .open_valid_o      (open_valid_o[STREAM_HOST]),
      .open_sb_o         (open_sb_o[STREAM_HOST]),
      .open_member_o     (open_member[STREAM_HOST]),
      .idle_o            (stream_idle_o[STREAM_HOST]),
      .unit_waiting_o    (unit_waiting[STREAM_HOST]),
      .evt_pad_page_o    (pad_page_evt[STREAM_HOST])
  );

  mdn_alloc_stream #(
      .Stream(STREAM_GC)
  ) u_gc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .unit_valid_i      (gc_unit_valid_i && active_i),
      .unit_ready_o      (gc_unit_ready),
      .unit_i            (gc_unit),
      .unit_flush_i      (1'b0),
      .unit_allow_i      (1'b1),
      .pad_req_i         (1'b0),
      .stripe_pad_i      (gc_pad_pulse || stripe_pad_pulse[STREAM_GC]),
      .quiesce_hold_i    (!gc_feed_idle_i),
      .flush_done_valid_o(unused_gc_flush_valid),
      .flush_done_ready_i(1'b0),
      .flush_tag_o       (unused_gc_flush_tag),
      .close_die_valid_i (close_req_valid_i && close_req_ready_o),
      .close_die_i       (close_req_die_i),
      .member_failed_i   (open_failed_o[STREAM_GC]),
      .unprot_close_i    (unprot_close_i[STREAM_GC]),
      .unprot_sb_i       (unprot_sb_i),
      .open_req_o        (open_req_o[STREAM_GC]),
      .open_done_i       (open_done_i[STREAM_GC]),
      .open_sb_i         (rec_open_sb_i),
      .open_member_i     (rec_open_member_i),
      .open_rotation_i   (rec_open_rotation_i),
      .close_req_o       (close_req_o[STREAM_GC]),
      .close_o           (close_o[STREAM_GC]),
      .close_done_i      (close_done_i[STREAM_GC]),
      .slot_want_o       (want_slot[STREAM_GC]),
      .slot_grant_i      (slot_grant[STREAM_GC]),
      .slot_i            (slot_i),
      .page_valid_o      (page_valid_o[STREAM_GC]),
      .page_ready_i      (page_ready_i[STREAM_GC]),
      .page_o            (page_o[STREAM_GC]),
      .rewrite_valid_i   (rewrite_valid_i[STREAM_GC]),
      .rewrite_ready_o   (rewrite_ready_o[STREAM_GC]),
      .rewrite_i         (rewrite_i),
      .query_valid_o     (query_valid[STREAM_GC]),
      .query_ready_i     (query_ready[STREAM_GC]),
      .query_seq_o       (query_seq[STREAM_GC]),
      .answer_valid_i    (answer_valid[STREAM_GC]),
      .answer_i          (p2l_answer_i),
      .sum_valid_o       (sum_valid[STREAM_GC]),
      .sum_ready_i       (sum_ready[STREAM_GC]),
      .sum_o             (sum[STREAM_GC]),
      .sum_done_i        (sum_done[STREAM_GC]),
      .done_valid_i      (done_valid[STREAM_GC]),
      .done_sb_i         (done_sb_i),
      .done_kind_i       (done_kind_i),
      .done_fail_i       (done_fail_i),
      .done_set_i        (done_set_i),
      .done_seq_i        (done_seq_i),
      .clear_acc_i       (clear_acc[STREAM_GC]),
      .clear_sb_i        (clear_sb_i),
      .open_valid_o      (open_valid_o[STREAM_GC]),
      .open_sb_o         (open_sb_o[STREAM_GC]),
      .open_member_o     (open_member[STREAM_GC]),
      .idle_o            (stream_idle_o[STREAM_GC]),
      .unit_waiting_o    (unit_waiting[STREAM_GC]),
      .evt_pad_page_o    (pad_page_evt[STREAM_GC])
  );

  // Offer free slots to the streams in turn
  assign slot_asks[STREAM_HOST] = want_slot[STREAM_HOST];
  assign slot_asks[STREAM_GC] = want_slot[STREAM_GC] && !gc_order_full_i;
  assign slot_want_o = (slot_asks != '0);
  always_comb begin
    slot_grant = '0;
    if (slot_valid_i) begin
      if (slot_asks == 2'b11) begin
        slot_grant[slot_prio_q] = 1'b1;
      end else begin
        slot_grant = slot_asks;
      end
    end
  end
  assign slot_take_o = (slot_grant != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_prio_q <= 1'b0;
    end else if (slot_take_o) begin
      slot_prio_q <= !slot_grant[1];
    end
  end

  // Share the P2L query port, one query in flight. A new query waits for the beat in the
  // issue stage, which may belong to the failed page itself.
  assign query_sel = query_lock_q ? query_sel_q : !query_valid[STREAM_HOST];
  assign p2l_query_valid_o = !query_wait_q && query_valid[query_sel] &&
                             (query_lock_q || !p2l_pending_i);
  assign p2l_query_o.stream = stream_e'(query_sel);
  assign p2l_query_o.page_seq = query_seq[query_sel];
  assign query_ready[STREAM_HOST] = p2l_query_valid_o && p2l_query_ready_i && !query_sel;
  assign query_ready[STREAM_GC] = p2l_query_valid_o && p2l_query_ready_i && query_sel;
  assign p2l_answer_ready_o = active_i;
  assign answer_valid[STREAM_HOST] = p2l_answer_valid_i && active_i && query_wait_q && !query_sel_q;
  assign answer_valid[STREAM_GC] = p2l_answer_valid_i && active_i && query_wait_q && query_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_lock_q <= 1'b0;
      query_wait_q <= 1'b0;
      query_sel_q  <= 1'b0;
    end else begin
      if (p2l_query_valid_o) begin
        query_sel_q  <= query_sel;
        query_lock_q <= !p2l_query_ready_i;
        if (p2l_query_ready_i) begin
          query_wait_q <= 1'b1;
        end
      end
      if (p2l_answer_valid_i && query_wait_q) begin
        query_wait_q <= 1'b0;
      end
    end
  end

  // Share the summary port, one copy in flight
  assign sum_sel = sum_lock_q ? sum_sel_q : !sum_valid[STREAM_HOST];
  assign sum_req_valid_o = !sum_wait_q && sum_valid[sum_sel];
  assign sum_req_o = sum[sum_sel];
  assign sum_ready[STREAM_HOST] = !sum_wait_q && sum_req_ready_i && !sum_sel;
  assign sum_ready[STREAM_GC] = !sum_wait_q && sum_req_ready_i && sum_sel;
  assign sum_done_ready_o = active_i;
  assign sum_done[STREAM_HOST] = sum_done_valid_i && active_i && sum_wait_q && !sum_sel_q;
  assign sum_done[STREAM_GC] = sum_done_valid_i && active_i && sum_wait_q && sum_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_lock_q <= 1'b0;
      sum_wait_q <= 1'b0;
      sum_sel_q  <= 1'b0;
    end else begin
      if (sum_req_valid_o) begin
        sum_sel_q  <= sum_sel;
        sum_lock_q <= !sum_req_ready_i;
        if (sum_req_ready_i) begin
          sum_wait_q <= 1'b1;
        end
      end
      if (sum_done_valid_i && sum_wait_q) begin
        sum_wait_q <= 1'b0;
      end
    end
  end

  // Completions and cleared failures for each stream
  assign clear_acc[STREAM_HOST] = clear_any_i && (clear_stream_i == STREAM_HOST);
  assign clear_acc[STREAM_GC] = clear_any_i && (clear_stream_i == STREAM_GC);
  assign done_valid[STREAM_HOST] = done_any_i && (done_stream_i == STREAM_HOST);
  assign done_valid[STREAM_GC] = done_any_i && (done_stream_i == STREAM_GC);

  // Flag placing superblocks whose members hold a failed die
  assign open_failed_o[STREAM_HOST] = (open_member[STREAM_HOST] & die_failed_mask_i) != '0;
  assign open_failed_o[STREAM_GC] = (open_member[STREAM_GC] & die_failed_mask_i) != '0;

  // Carry the second of two same-cycle pad events to the next cycle, because the event port
  // counts one per cycle. A stream places at most every second cycle, so one extra is enough.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_evt_extra_q <= 1'b0;
    end else begin
      pad_evt_extra_q <= (pad_page_evt == 2'b11) || (pad_evt_extra_q && pad_page_evt != '0);
    end
  end

  assign evt_pad_page_o = (pad_page_evt != '0) || pad_evt_extra_q;

  assign slot_take_stream_o = slot_grant[STREAM_GC] ? STREAM_GC : STREAM_HOST;

  assign unused_in = ^{unused_gc_flush_valid, unused_gc_flush_tag, unit_waiting};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_query, p2l_query_valid_o, p2l_query_ready_i, p2l_query_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_sum, sum_req_valid_o, sum_req_ready_i, sum_req_o)
  `MDN_ASSERT(mdn_alloc_slot_take_offered, slot_take_o |-> slot_valid_i)
  `MDN_ASSERT(mdn_alloc_answer_expected, p2l_answer_valid_i |-> query_wait_q)
  `MDN_ASSERT(mdn_alloc_sum_done_expected, sum_done_valid_i |-> sum_wait_q)
  `MDN_ASSERT(mdn_alloc_open_distinct, open_valid_o == 2'b11 |-> open_sb_o[0] != open_sb_o[1])
  `MDN_ASSERT(mdn_alloc_no_ready_in_reset_unit, !active_i |-> !wr_unit_ready_o && !gc_unit_ready_o)
  `MDN_ASSERT(mdn_alloc_pad_evt_room, !(pad_evt_extra_q && pad_page_evt == 2'b11))
  `MDN_ASSERT(mdn_alloc_streams_one_grant, $onehot0(slot_grant))
  `MDN_ASSERT_KNOWN(mdn_alloc_streams_ports_known, {p2l_query_valid_o, sum_req_valid_o, slot_take_o
                    })
  `MDN_COVER(mdn_alloc_cover_pad_evt_both, pad_page_evt == 2'b11)

endmodule
