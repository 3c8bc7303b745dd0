// Failed-die queue

`include "mdn_assert.svh"

module mdn_rebuild_queue
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumDies-1:0] die_failed_mask_i,
    input logic               busy_i,

    output logic                     die_valid_o,
    input  logic                     die_ready_i,
    output logic [         DieW-1:0] die_o,
    output logic [RebuildQueueW-1:0] count_o,
    output logic                     evt_second_o
);

  localparam int unsigned RiseGroupW = 32;
  localparam int unsigned RiseIdxW = $clog2(RiseGroupW);
  localparam int unsigned NumRiseGroups = (NumDies + RiseGroupW - 1) / RiseGroupW;
  localparam int unsigned RiseGroupIdxW = (NumRiseGroups > 1) ? $clog2(NumRiseGroups) : 1;
  localparam int unsigned PendW = NumRiseGroups * RiseGroupW;
  localparam logic [RiseGroupIdxW-1:0] LastGroup = RiseGroupIdxW'(NumRiseGroups - 1);
  localparam logic [PendW-1:0] DieBits = PendW'({NumDies{1'b1}});

  logic active_q;
  logic [NumDies-1:0] mask_q;
  logic [PendW-1:0] pend_q;
  logic [RiseGroupIdxW-1:0] group_q;
  logic evt_second_q;

  logic [NumDies-1:0] rise;
  logic [RiseGroupW-1:0] group_bits;
  logic group_any;
  logic [RiseIdxW-1:0] group_first;
  logic [PendW-1:0] take_mask;
  logic push_valid;
  logic push_ready;
  logic [DieW-1:0] push_die;
  logic push;

  // Hold the inputs off until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Find the rising bits of the failed-die mask
  assign rise = active_q ? (die_failed_mask_i & ~mask_q) : '0;

  // Take the lowest pending die of one group a cycle, visiting the groups in turn
  always_comb begin
    group_bits = '0;
    for (int group = 0; group < NumRiseGroups; group++) begin
      if (group_q == RiseGroupIdxW'(group)) begin
        group_bits = pend_q[group*RiseGroupW+:RiseGroupW];
      end
    end
  end

  assign group_any = (group_bits != '0);

  always_comb begin
    group_first = '0;
    for (int index = RiseGroupW - 1; index >= 0; index--) begin
      if (group_bits[index]) begin
        group_first = RiseIdxW'(index);
      end
    end
  end

  assign push_valid = group_any;
  assign push_die = DieW'({group_q, group_first});
  assign push = push_valid && push_ready;
  assign take_mask = push ? (PendW'(1) << {group_q, group_first}) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      pend_q <= '0;
      group_q <= '0;
      evt_second_q <= 1'b0;
    end else begin
      if (active_q) begin
        mask_q <= die_failed_mask_i;
      end
      pend_q <= (pend_q | PendW'(rise)) & ~take_mask;
      group_q <= (group_q == LastGroup) ? '0 : group_q + 1'b1;
      evt_second_q <= (rise != '0) && (busy_i || (count_o != '0) || (pend_q != '0));
    end
  end

  // Keep the dies waiting for their rebuild
  mdn_fifo #(
      .Width(DieW),
      .Depth(RebuildQueueDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_die),
      .pop_valid_o (die_valid_o),
      .pop_ready_i (die_ready_i),
      .pop_data_o  (die_o),
      .count_o     (count_o)
  );

  assign evt_second_o = evt_second_q;

  `MDN_ASSERT_INIT(mdn_rebuild_queue_die_width, PendW <= (1 << DieW))
  `MDN_ASSERT(mdn_rebuild_queue_push_pending, push |-> (pend_q & take_mask) != '0)
  `MDN_ASSERT(mdn_rebuild_queue_no_phantom, (pend_q & ~DieBits) == '0)
  `MDN_ASSERT(mdn_rebuild_queue_failed,
              push |-> mask_q[DieIdxW'(push_die)] || rise[DieIdxW'(push_die)])
  `MDN_ASSERT_KNOWN(mdn_rebuild_queue_out_known, {die_valid_o, evt_second_o})

endmodule
