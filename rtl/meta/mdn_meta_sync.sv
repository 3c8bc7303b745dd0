// Table image write-through

`include "mdn_assert.svh"

module mdn_meta_sync
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Words of the table whose entries changed state
    input  logic       push_valid_i,
    output logic       push_ready_o,
    input  meta_sync_t push_i,

    // Write of the oldest word to the image in DRAM
    output logic                sync_valid_o,
    output logic [WordIdxW-1:0] sync_word_idx_o,
    output logic [ SbWordW-1:0] sync_word_o,
    input  logic                sync_sent_i,
    input  logic                sync_b_valid_i,
    input  logic                sync_b_error_i,

    // Claim responses held until their word is in DRAM
    output logic [1:0] release_o,

    output logic busy_o
);

  localparam int unsigned Depth = 2;

  logic head_valid;
  meta_sync_t head;
  logic pop;
  logic sent_q;
  logic retry_q;
  logic [$clog2(Depth+1)-1:0] unused_count;

  mdn_fifo #(
      .Width($bits(meta_sync_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (unused_count)
  );

  // Send the head, then wait for its response. A failed write is sent again until DRAM takes
  // it, because a claim released on a word that DRAM never took leaves a superblock open that a
  // load would find free.
  assign pop = sync_b_valid_i && !sync_b_error_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q  <= 1'b0;
      retry_q <= 1'b0;
    end else begin
      if (sync_sent_i) begin
        sent_q <= 1'b1;
      end else if (sync_b_valid_i) begin
        sent_q <= 1'b0;
      end
      if (pop) begin
        retry_q <= 1'b0;
      end else if (sync_b_valid_i) begin
        retry_q <= 1'b1;
      end
    end
  end

  assign sync_valid_o = head_valid && !sent_q;
  assign sync_word_idx_o = head.word_idx;
  assign sync_word_o = head.word;

  // Release a held claim response once its word has a good response
  always_comb begin
    release_o = '0;
    if (pop && head.hold) begin
      release_o[head.port] = 1'b1;
    end
  end

  assign busy_o = head_valid;

  `MDN_ASSERT(mdn_meta_sync_sent_head, sync_sent_i |-> head_valid && !sent_q)
  `MDN_ASSERT(mdn_meta_sync_b_expected, sync_b_valid_i |-> head_valid && sent_q)
  `MDN_ASSERT(mdn_meta_sync_b_after_send, sync_b_valid_i |-> !sync_sent_i)
  `MDN_COVER(mdn_meta_sync_cover_full, !push_ready_o)
  `MDN_ASSERT(mdn_meta_sync_release_good,
              (release_o != '0) |-> sync_b_valid_i && !sync_b_error_i)
  `MDN_ASSERT(mdn_meta_sync_failed_kept,
              sync_b_valid_i && sync_b_error_i |=> head_valid && $stable(head))
  `MDN_COVER(mdn_meta_sync_cover_retry, sync_valid_o && retry_q)

endmodule
