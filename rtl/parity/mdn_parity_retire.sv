// Parity request retire ring

`include "mdn_assert.svh"

module mdn_parity_retire
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requests accepted in order, pads already done
    input  logic               push_valid_i,
    input  logic               push_done_i,
    input  logic [XorSeqW-1:0] push_seq_i,
    output logic               room_o,

    // Buffer reads finished in any order, and failed bursts sent again
    input logic               mark_valid_i,
    input logic [XorSeqW-1:0] mark_seq_i,
    input logic               hold_valid_i,
    input logic [XorSeqW-1:0] hold_seq_i,

    output logic [XorSeqW-1:0] retired_o,
    output logic               empty_o
);

  logic [XorSeqW-1:0] head_q;
  logic [XorSeqW-1:0] tail_q;
  logic [PartsW-1:0] parts_q[RetireDepth];
  logic [XorSeqW-1:0] count;
  logic [RetireIdxW-1:0] head_idx;
  logic [RetireIdxW-1:0] tail_idx;
  logic [RetireIdxW-1:0] mark_idx;
  logic [RetireIdxW-1:0] hold_idx;
  logic advance;

  assign head_idx = head_q[RetireIdxW-1:0];
  assign tail_idx = tail_q[RetireIdxW-1:0];
  assign mark_idx = mark_seq_i[RetireIdxW-1:0];
  assign hold_idx = hold_seq_i[RetireIdxW-1:0];
  assign count = tail_q - head_q;
  assign room_o = (count < XorSeqW'(RetireDepth));
  assign empty_o = (count == '0);

  // Step the head over one finished entry a cycle
  assign advance = !empty_o && (parts_q[head_idx] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (advance) begin
        head_q <= head_q + 1'b1;
      end
      if (push_valid_i) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // Count the parts of each entry still to read. A burst that is sent again adds a part, which
  // its last pass takes away, so the handle stays in use until every retry has finished.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < RetireDepth; e++) begin
        parts_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < RetireDepth; e++) begin
        if (push_valid_i && tail_idx == RetireIdxW'(e)) begin
          parts_q[e] <= PartsW'(!push_done_i);
        end else begin
          parts_q[e] <= parts_q[e] + PartsW'(hold_valid_i && hold_idx == RetireIdxW'(e))
                        - PartsW'(mark_valid_i && mark_idx == RetireIdxW'(e));
        end
      end
    end
  end

  assign retired_o = head_q;

  `MDN_ASSERT(mdn_parity_retire_push_room, push_valid_i |-> room_o)
  `MDN_ASSERT(mdn_parity_retire_push_order, push_valid_i |-> push_seq_i == tail_q)
  `MDN_ASSERT(mdn_parity_retire_count, count <= XorSeqW'(RetireDepth))
  `MDN_ASSERT(mdn_parity_retire_mark_outstanding,
              mark_valid_i |-> XorSeqW'(mark_seq_i - head_q) < count && parts_q[mark_idx] != '0)
  `MDN_ASSERT(mdn_parity_retire_hold_outstanding,
              hold_valid_i |-> XorSeqW'(hold_seq_i - head_q) < count && parts_q[hold_idx] != '1)
  `MDN_ASSERT(mdn_parity_retire_mark_apart, mark_valid_i && push_valid_i |-> mark_idx != tail_idx)
  `MDN_ASSERT(mdn_parity_retire_hold_apart, hold_valid_i && push_valid_i |-> hold_idx != tail_idx)
  `MDN_ASSERT(mdn_parity_retire_one_event, !(hold_valid_i && mark_valid_i))
  `MDN_ASSERT(mdn_parity_retire_forward, XorSeqW'(head_q - $past(head_q)) <= XorSeqW'(1))
  `MDN_ASSERT_KNOWN(mdn_parity_retire_push_known, push_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_retire_mark_known, mark_valid_i)
  `MDN_COVER(mdn_parity_retire_cover_full, !room_o)
  `MDN_COVER(mdn_parity_retire_cover_out_of_order, mark_valid_i && mark_seq_i != head_q)

endmodule
