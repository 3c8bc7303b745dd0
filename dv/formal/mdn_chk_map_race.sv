// Conditional update checker

module mdn_chk_map_race
  import mdn_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       rsp_push_i,
    input map_op_e    op_i,
    input map_rsp_t   rsp_data_i,
    input l2p_entry_t expect_entry_i
);

  // A conditional update applies exactly when the entry still holds the expected address
  mdn_chk_map_race_cond :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push_i && op_i == MAP_COND_UPDATE |->
      rsp_data_i.applied == (rsp_data_i.old_entry == expect_entry_i))
  else $error("mdn map race: conditional update applied %0b with entry %h, expected %h",
              $sampled(rsp_data_i.applied), $sampled(rsp_data_i.old_entry),
              $sampled(expect_entry_i));

  // A plain update always applies, so a host write wins over a relocation in either order
  mdn_chk_map_race_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_push_i && op_i == MAP_UPDATE |-> rsp_data_i.applied)
  else $error("mdn map race: update not applied");

endmodule

bind mdn_mapc mdn_chk_map_race u_chk_map_race (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rsp_push_i    (u_out.rsp_push),
    .op_i          (s5_q.op),
    .rsp_data_i    (u_out.rsp_push_data),
    .expect_entry_i(s5_rec_q.expect_entry)
);
