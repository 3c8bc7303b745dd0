// Map cache entry update and response queues

`include "mdn_assert.svh"

module mdn_mapc_out
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Last data stage
    input  logic                        s5_valid_i,
    input  act_e                        s5_act_i,
    input  map_op_e                     s5_op_i,
    input  logic        [EntryIdxW-1:0] s5_entry_idx_i,
    input  logic                        s5_rsp_i,
    input  replay_rec_t                 s5_rec_i,
    input  logic        [    LineW-1:0] s5_line_i,
    output logic                        s5_applied_o,
    output logic        [    LineW-1:0] s5_new_line_o,

    // Responses
    output logic                              rsp_valid_o,
    input  logic                              rsp_ready_i,
    output map_rsp_t                          rsp_o,
    output logic     [$clog2(RspDepth+1)-1:0] rsp_count_o,

    // Valid-count changes
    output logic                               vc_valid_o,
    input  logic                               vc_ready_i,
    output vc_change_t                         vc_o,
    output logic       [$clog2(VcDepth+1)-1:0] vc_count_o
);

  localparam int unsigned RspW = $bits(map_rsp_t);
  localparam int unsigned VcW = $bits(vc_change_t);

  l2p_entry_t s5_old;
  logic s5_applied;
  logic [LineW-1:0] s5_new_line;
  logic rsp_push;
  map_rsp_t rsp_push_data;
  logic rsp_push_ready;
  logic [RspW-1:0] rsp_pop_data;
  logic vc_push;
  vc_change_t vc_push_data;
  logic vc_push_ready;
  logic [VcW-1:0] vc_pop_data;

  // Apply the request to its entry
  always_comb begin
    s5_old = l2p_entry_t'(s5_line_i[s5_entry_idx_i*EntryW+:EntryW]);
    s5_applied = 1'b0;
    if (s5_act_i == ACT_HIT || s5_act_i == ACT_INSTALL) begin
      s5_applied = (s5_op_i == MAP_UPDATE)
                || (s5_op_i == MAP_COND_UPDATE && s5_old == s5_rec_i.expect_entry);
    end
    s5_new_line = s5_line_i;
    if (s5_applied) begin
      s5_new_line[s5_entry_idx_i*EntryW+:EntryW] = s5_rec_i.new_entry;
    end
  end

  assign s5_applied_o = s5_applied;
  assign s5_new_line_o = s5_new_line;

  // Queue the response and the valid-count change
  assign rsp_push = s5_valid_i && s5_rsp_i;
  assign rsp_push_data.src = s5_rec_i.src;
  assign rsp_push_data.ctx = s5_rec_i.ctx;
  assign rsp_push_data.op = s5_op_i;
  assign rsp_push_data.old_entry = s5_old;
  assign rsp_push_data.applied = s5_applied;
  assign rsp_push_data.error = 1'b0;

  assign vc_push = s5_valid_i && s5_applied && (s5_old != s5_rec_i.new_entry);
  assign vc_push_data = vc_change_of(s5_old, s5_rec_i.new_entry);

  mdn_fifo #(
      .Width(RspW),
      .Depth(RspDepth)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_push_data),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_pop_data),
      .count_o     (rsp_count_o)
  );

  assign rsp_o = map_rsp_t'(rsp_pop_data);

  mdn_fifo #(
      .Width(VcW),
      .Depth(VcDepth)
  ) u_vc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(vc_push),
      .push_ready_o(vc_push_ready),
      .push_data_i (vc_push_data),
      .pop_valid_o (vc_valid_o),
      .pop_ready_i (vc_ready_i),
      .pop_data_o  (vc_pop_data),
      .count_o     (vc_count_o)
  );

  assign vc_o = vc_change_t'(vc_pop_data);

  // Assertions
  `MDN_ASSERT_HANDSHAKE(mdn_mapc_out_rsp, rsp_valid_o, rsp_ready_i, rsp_o)
  `MDN_ASSERT_HANDSHAKE(mdn_mapc_out_vc, vc_valid_o, vc_ready_i, vc_o)
  `MDN_ASSERT(mdn_mapc_out_rsp_room, rsp_push |-> rsp_push_ready)
  `MDN_ASSERT(mdn_mapc_out_vc_room, vc_push |-> vc_push_ready)

endmodule
