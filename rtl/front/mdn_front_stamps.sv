// Front end read sequence stamps

`include "mdn_assert.svh"

module mdn_front_stamps
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stamp a read command at intake
    input  logic                 take_i,
    output logic [StampIdxW-1:0] stamp_o,
    output logic                 span_full_o,

    // Read command completion on the port
    input logic                 clear_i,
    input logic [StampIdxW-1:0] clear_idx_i,

    output logic [StampW-1:0] stamp_next_o,
    output logic [StampW-1:0] stamp_oldest_o,
    output logic              settled_o
);

  logic [StampW-1:0] next_q;
  logic [StampW-1:0] oldest_q;
  logic [StampSlots-1:0] open_q;
  logic span_full_q;

  logic [StampSlots-1:0] set_vec;
  logic [StampSlots-1:0] clear_vec;
  logic [StampW-1:0] span;
  logic advance;

  always_comb begin
    set_vec   = '0;
    clear_vec = '0;
    if (take_i) begin
      set_vec[next_q[StampIdxW-1:0]] = 1'b1;
    end
    if (clear_i) begin
      clear_vec[clear_idx_i] = 1'b1;
    end
  end

  // Move the oldest stamp past completed reads, one per cycle
  assign advance = (oldest_q != next_q) && !open_q[oldest_q[StampIdxW-1:0]];

  assign span = next_q - oldest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      oldest_q <= '0;
      open_q <= '0;
      span_full_q <= 1'b0;
    end else begin
      open_q <= (open_q & ~clear_vec) | set_vec;
      if (take_i) begin
        next_q <= next_q + 1'b1;
      end
      if (advance) begin
        oldest_q <= oldest_q + 1'b1;
      end
      span_full_q <= (span >= StampW'(StampSpanLimit));
    end
  end

  assign stamp_o = next_q[StampIdxW-1:0];
  assign span_full_o = span_full_q;
  assign stamp_next_o = next_q;
  assign stamp_oldest_o = oldest_q;
  assign settled_o = (oldest_q == next_q);

  `MDN_ASSERT(mdn_front_stamps_take_room, take_i |-> !span_full_q)
  `MDN_ASSERT(mdn_front_stamps_span, span < StampW'(StampSlots))
  `MDN_ASSERT(mdn_front_stamps_clear_open, clear_i |-> open_q[clear_idx_i])
  `MDN_ASSERT(mdn_front_stamps_take_free, take_i |-> !open_q[next_q[StampIdxW-1:0]])
  `MDN_ASSERT(mdn_front_stamps_oldest_open,
              (oldest_q != next_q) && open_q[oldest_q[StampIdxW-1:0]] |=> oldest_q == $past
              (oldest_q))

endmodule
