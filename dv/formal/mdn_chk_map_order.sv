// Map order and valid-count change checker

module mdn_chk_map_order
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
  import mdn_chk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       req_fire_i,
    input map_req_t   req_i,
    input logic       rsp_push_i,
    input op_t        s5_op_i,
    input map_rsp_t   rsp_data_i,
    input l2p_entry_t new_entry_i,
    input logic       vc_fire_i,
    input vc_change_t vc_i
);

  typedef struct packed {
    map_op_e    op;
    l2p_entry_t new_entry;
  } pending_t;

  l2p_entry_t model[logic [LbaW-1:0]];
  pending_t accepted[logic [LbaW-1:0]][$];
  vc_change_t changes[$];

  logic [LbaW-1:0] rsp_lba;
  logic model_known;
  l2p_entry_t model_entry;
  logic order_known;
  pending_t order_head;
  logic change;
  logic change_known;
  vc_change_t change_head;

  // Look up the reference for the answer in stage 5
  assign rsp_lba = {s5_op_i.line, s5_op_i.entry_idx};
  assign change  = rsp_data_i.applied && (rsp_data_i.old_entry != new_entry_i);

  always_comb begin
    model_known  = model.exists(rsp_lba);
    model_entry  = model_known ? model[rsp_lba] : rsp_data_i.old_entry;
    order_known  = accepted.exists(rsp_lba) && (accepted[rsp_lba].size() != 0);
    order_head   = order_known ? accepted[rsp_lba][0] : '0;
    change_known = (changes.size() != 0);
    change_head  = change_known ? changes[0] : '0;
  end

  // Apply requests in acceptance order, dropping everything at reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      accepted.delete();
      changes.delete();
    end else begin
      if (req_fire_i) begin
        accepted[req_i.lba].push_back('{op: req_i.op, new_entry: req_i.new_entry});
      end
      if (rsp_push_i) begin
        if (order_known) begin
          void'(accepted[rsp_lba].pop_front());
        end
        model[rsp_lba] = rsp_data_i.applied ? new_entry_i : rsp_data_i.old_entry;
        if (change) begin
          changes.push_back(change_of(rsp_data_i.old_entry, new_entry_i));
        end
      end
      if (vc_fire_i && change_known) begin
        void'(changes.pop_front());
      end
    end
  end

  // Answers of one LBA come in acceptance order and hold the last applied entry
  mdn_chk_map_order_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push_i |-> order_known && order_head.op == s5_op_i.op
      && order_head.new_entry == new_entry_i)
  else $error("mdn map order: answer of LBA %0h out of acceptance order", rsp_lba);

  mdn_chk_map_order_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push_i |-> rsp_data_i.old_entry == model_entry)
  else
    $error(
        "mdn map order: LBA %0h answered %08h, expected %08h",
        rsp_lba,
        rsp_data_i.old_entry,
        model_entry
    );

  // Valid-count changes leave in the order of their answers, once each
  mdn_chk_map_order_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vc_fire_i |-> change_known && vc_i == change_head)
  else $error("mdn map order: valid-count change does not match its answer");

endmodule

bind mdn_mapc mdn_chk_map_order u_chk_map_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_fire_i (req_valid_i && req_ready_o),
    .req_i      (req_i),
    .rsp_push_i (u_out.rsp_push),
    .s5_op_i    (s5_q),
    .rsp_data_i (u_out.rsp_push_data),
    .new_entry_i(s5_rec_q.new_entry),
    .vc_fire_i  (vc_valid_o && vc_ready_i),
    .vc_i       (vc_o)
);
