// Stream rewrite queue

`include "mdn_assert.svh"

module mdn_alloc_rewrite
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Failed pages to place again
    input  logic           rewrite_valid_i,
    output logic           rewrite_ready_o,
    input  alloc_rewrite_t rewrite_i,

    // Staged LBAs of the queued pages
    output logic                       query_valid_o,
    input  logic                       query_ready_i,
    output logic        [PageSeqW-1:0] query_seq_o,
    input  logic                       answer_valid_i,
    input  p2l_answer_t                answer_i,

    // Queue state and its head entry
    output logic                                          push_o,
    input  logic                                          pop_i,
    output logic                                          valid_o,
    output logic                                          lba_valid_o,
    output logic                                          fetching_o,
    output alloc_rewrite_t                                head_o,
    output logic           [SectorsPerPage-1:0][LbaW-1:0] head_lba_o,
    output logic                                          head_unknown_o,
    output logic           [        BlockW-1:0]           held_sb_o
);

  localparam int unsigned RewriteIdxW = $clog2(RewriteQueueDepth);
  localparam int unsigned RewriteCountW = $clog2(RewriteQueueDepth + 1);

  // Rewrite queue with the staged LBAs of its entries
  alloc_rewrite_t [RewriteQueueDepth-1:0] rw_entry_q;
  logic [RewriteQueueDepth-1:0][SectorsPerPage-1:0][LbaW-1:0] rw_lba_q;
  logic [RewriteQueueDepth-1:0] rw_unknown_q;
  logic answer_blank;
  logic [RewriteIdxW-1:0] rw_head_q;
  logic [RewriteIdxW-1:0] rw_tail_q;
  logic [RewriteCountW-1:0] rw_count_q;
  logic [RewriteCountW-1:0] rw_fetched_q;
  logic query_sent_q;

  logic rw_valid;
  logic rw_lba_valid;
  logic [RewriteIdxW-1:0] rw_fetch_idx;
  logic rw_push;

  // Queue failed pages in order. Entries from the head up to the fetch index have their LBAs.
  assign rewrite_ready_o = (rw_count_q != RewriteCountW'(RewriteQueueDepth));
  assign rw_push = rewrite_valid_i && rewrite_ready_o;
  assign rw_valid = (rw_count_q != '0);
  assign rw_lba_valid = (rw_fetched_q != '0);
  assign rw_fetch_idx = rw_head_q + RewriteIdxW'(rw_fetched_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_entry_q <= '0;
      rw_lba_q <= '0;
      rw_unknown_q <= '0;
      rw_head_q <= '0;
      rw_tail_q <= '0;
      rw_count_q <= '0;
      rw_fetched_q <= '0;
      query_sent_q <= 1'b0;
    end else begin
      if (rw_push) begin
        rw_entry_q[rw_tail_q] <= rewrite_i;
        rw_tail_q <= rw_tail_q + 1'b1;
      end
      if (pop_i) begin
        rw_head_q <= rw_head_q + 1'b1;
      end
      rw_count_q <= rw_count_q + RewriteCountW'(rw_push) - RewriteCountW'(pop_i);

      // Fetch the staged LBAs of each entry as soon as it arrives
      if (query_valid_o && query_ready_i) begin
        query_sent_q <= 1'b1;
      end
      // Keep no LBA of a beat that could not be read, so nothing maps a wrong one
      if (answer_valid_i) begin
        query_sent_q <= 1'b0;
        rw_lba_q[rw_fetch_idx] <= answer_i.error ? '1 : answer_i.lba;
        rw_unknown_q[rw_fetch_idx] <= answer_i.error || answer_blank;
      end
      rw_fetched_q <= rw_fetched_q + RewriteCountW'(answer_valid_i) - RewriteCountW'(pop_i);
    end
  end

  // Treat a real unit staged as all ones as unknown. Only an unmapped rewrite stages one, and
  // it may fail again.
  always_comb begin
    answer_blank = 1'b0;
    for (int s = 0; s < SectorsPerPage; s++) begin
      if (rw_entry_q[rw_fetch_idx].unit_mask[s] && (answer_i.lba[s] == '1)) begin
        answer_blank = 1'b1;
      end
    end
  end

  assign query_valid_o = (rw_fetched_q != rw_count_q) && !query_sent_q;
  assign query_seq_o = rw_entry_q[rw_fetch_idx].page_seq;

  assign push_o = rw_push;
  assign valid_o = rw_valid;
  assign lba_valid_o = rw_lba_valid;
  assign fetching_o = (rw_fetched_q != rw_count_q);
  assign head_o = rw_entry_q[rw_head_q];
  assign head_lba_o = rw_lba_q[rw_head_q];
  assign head_unknown_o = rw_unknown_q[rw_head_q];
  assign held_sb_o = rw_entry_q[rw_fetch_idx].addr.block;

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_query, query_valid_o, query_ready_i, query_seq_o)
  `MDN_ASSERT(mdn_alloc_stream_answer_expected, answer_valid_i |-> query_sent_q)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_fetched, pop_i |-> rw_lba_valid)
  `MDN_ASSERT(mdn_alloc_stream_fetch_range, rw_fetched_q <= rw_count_q)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_pointers,
              RewriteIdxW'(rw_tail_q - rw_head_q) == RewriteIdxW'(rw_count_q))
  `MDN_ASSERT(mdn_alloc_rewrite_pop_valid, pop_i |-> rw_valid)
  `MDN_ASSERT_KNOWN(mdn_alloc_rewrite_ready_known, {rewrite_ready_o, query_valid_o})

  `MDN_COVER(mdn_alloc_stream_cover_two_fetched, rw_fetched_q > RewriteCountW'(1))

endmodule
