// Erase fence checker

module mdn_chk_erase_fence
  import mdn_pkg::*;
  import mdn_chk_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     rsp_push_i,
    input logic          [LbaW-1:0] rsp_lba_i,
    input map_rsp_t                 rsp_data_i,
    input l2p_entry_t               new_entry_i,
    input logic                     table_cmd_valid_i,
    input table_cmd_e               table_cmd_i,
    input logic                     table_done_i,
    input logic                     read_take_i,
    input logic          [StampW-1:0] stamp_next_i,
    input logic          [StampW-1:0] stamp_oldest_i,
    input logic                     erase_fire_i,
    input erase_req_t               erase_i
);

  int mapped[NumBlocks];
  logic [StampW-1:0] fence[NumBlocks];
  logic armed_q;
  int resets = 0;
  logic init_running_q;
  logic erase_known;
  int erase_mapped;
  logic [StampW-1:0] erase_gap;

  // Count the LBAs mapped into each superblock from the first initialization after power-up, and
  // note for each the stamp that follows the last read taken while it held any
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      init_running_q <= 1'b0;
    end else begin
      if (table_cmd_valid_i && table_cmd_i == TBL_INIT && resets == 1) begin
        init_running_q <= 1'b1;
      end
      if (table_cmd_valid_i && table_cmd_i == TBL_LOAD) begin
        armed_q <= 1'b0;
      end
      if (table_done_i && init_running_q) begin
        init_running_q <= 1'b0;
        armed_q <= 1'b1;
        for (int sb = 0; sb < NumBlocks; sb++) begin
          mapped[sb] = 0;
          fence[sb] <= stamp_next_i;
        end
      end
      if (rsp_push_i && rsp_data_i.applied) begin
        if (is_mapped(rsp_data_i.old_entry) && rsp_data_i.old_entry.block < NumBlocks) begin
          mapped[rsp_data_i.old_entry.block] = mapped[rsp_data_i.old_entry.block] - 1;
        end
        if (is_mapped(new_entry_i) && new_entry_i.block < NumBlocks) begin
          mapped[new_entry_i.block] = mapped[new_entry_i.block] + 1;
        end
      end
      if (read_take_i) begin
        for (int sb = 0; sb < NumBlocks; sb++) begin
          if (mapped[sb] != 0) begin
            fence[sb] <= stamp_next_i + 1'b1;
          end
        end
      end
    end
  end

  // Only the first reset counts as power-up
  always @(negedge rst_ni) begin
    resets <= resets + 1;
  end

  always_comb begin
    erase_known = erase_i.block < NumBlocks;
    erase_mapped = erase_known ? mapped[erase_i.block] : 0;
    erase_gap = erase_known ? stamp_oldest_i - fence[erase_i.block] : '0;
  end

  // No erase while an LBA is mapped into the superblock
  mdn_chk_erase_fence_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      erase_fire_i && armed_q |-> erase_mapped == 0)
  else $error("mdn erase fence: superblock %0d erased with %0d LBAs mapped",
              $sampled(erase_i.block), $sampled(erase_mapped));

  // No erase before every read taken while the superblock held data has completed
  mdn_chk_erase_fence_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      erase_fire_i && armed_q |-> !erase_gap[StampW-1])
  else $error("mdn erase fence: superblock %0d erased with a read from stamp %0d outstanding",
              $sampled(erase_i.block), $sampled(stamp_oldest_i));

endmodule

bind mdn_ftl mdn_chk_erase_fence u_chk_erase_fence (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rsp_push_i(u_mapc.u_out.rsp_push),
    .rsp_lba_i({u_mapc.s5_q.line, u_mapc.s5_q.entry_idx}),
    .rsp_data_i(u_mapc.u_out.rsp_push_data),
    .new_entry_i(u_mapc.s5_rec_q.new_entry),
    .table_cmd_valid_i(table_cmd_valid),
    .table_cmd_i(table_cmd),
    .table_done_i(u_meta.table_done_o),
    .read_take_i(u_front.u_route.first_read_fire),
    .stamp_next_i(u_front.u_route.lookup_stamp_valid ? u_front.u_route.lookup_stamp_head :
                                                       stamp_next),
    .stamp_oldest_i(stamp_oldest),
    .erase_fire_i(erase_valid && erase_ready),
    .erase_i(erase)
);
