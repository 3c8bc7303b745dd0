// Valid-count checker

module mdn_chk_valid_count
  import mdn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     rsp_push_i,
    input logic          [LbaW-1:0] rsp_lba_i,
    input map_rsp_t                 rsp_data_i,
    input l2p_entry_t               new_entry_i,
    input logic                     busy_i,
    input logic                     table_cmd_valid_i,
    input table_cmd_e               table_cmd_i,
    input logic                     table_done_i,
    input logic                     scan_valid_i,
    input sb_scan_beat_t            scan_i
);

  localparam int unsigned QuietCycles = 8;

  l2p_entry_t l2p[logic [LbaW-1:0]];
  int mapped[NumBlocks];
  logic armed_q;
  int resets = 0;
  logic init_running_q;
  int quiet_q;

  function automatic logic is_mapped(l2p_entry_t entry);
    return (entry != L2pUnmapped) && (entry != L2pLost);
  endfunction

  // Count the LBAs of a reference L2P that starts empty at the first initialization after
  // power-up, and stop at any later reset or table load, which leave the table and the L2P apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      init_running_q <= 1'b0;
      quiet_q <= 0;
    end else begin
      quiet_q <= busy_i ? 0 : ((quiet_q < QuietCycles) ? quiet_q + 1 : quiet_q);
      if (table_cmd_valid_i && table_cmd_i == TBL_INIT && resets == 1) begin
        init_running_q <= 1'b1;
      end
      if (table_cmd_valid_i && table_cmd_i == TBL_LOAD) begin
        armed_q <= 1'b0;
      end
      if (table_done_i && init_running_q) begin
        init_running_q <= 1'b0;
        armed_q <= 1'b1;
        l2p.delete();
        for (int sb = 0; sb < NumBlocks; sb++) begin
          mapped[sb] = 0;
        end
      end
      if (rsp_push_i && rsp_data_i.applied) begin
        l2p[rsp_lba_i] = new_entry_i;
        if (is_mapped(rsp_data_i.old_entry) && rsp_data_i.old_entry.block < NumBlocks) begin
          mapped[rsp_data_i.old_entry.block] = mapped[rsp_data_i.old_entry.block] - 1;
        end
        if (is_mapped(new_entry_i) && new_entry_i.block < NumBlocks) begin
          mapped[new_entry_i.block] = mapped[new_entry_i.block] + 1;
        end
      end
    end
  end

  // Only the first reset counts as power-up
  always @(negedge rst_ni) begin
    resets <= resets + 1;
  end

  logic [SbPerWord-1:0] entry_bad;

  always_comb begin
    entry_bad = '0;
    for (int slot = 0; slot < SbPerWord; slot++) begin
      automatic int sb = int'(scan_i.word) * SbPerWord + slot;
      automatic sb_entry_t entry = sb_entry_t'(scan_i.entry[slot]);
      if (sb < NumBlocks && int'(entry.valid_count) != mapped[sb]) begin
        entry_bad[slot] = 1'b1;
      end
    end
  end

  // A scanned count equals the LBAs mapped into its superblock once the changes have settled
  mdn_chk_valid_count_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_i && armed_q && quiet_q >= QuietCycles |-> entry_bad == '0)
  else
    $error(
        "mdn valid count: word %0d differs from the mapped LBAs (slots %b)", scan_i.word, entry_bad
    );

endmodule

bind mdn_ftl mdn_chk_valid_count u_chk_valid_count (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rsp_push_i(u_mapc.u_out.rsp_push),
    .rsp_lba_i({u_mapc.s5_q.line, u_mapc.s5_q.entry_idx}),
    .rsp_data_i(u_mapc.u_out.rsp_push_data),
    .new_entry_i(u_mapc.s5_rec_q.new_entry),
    .busy_i           (u_mapc.s5_valid_q || vc_valid || u_meta.u_vc_buf.pop_valid_o
        || u_meta.u_table.a_valid_q || u_meta.u_table.l_valid_q || u_meta.u_table.p1_valid_q
        || u_meta.u_table.p2_valid_q),
    .table_cmd_valid_i(table_cmd_valid),
    .table_cmd_i(table_cmd),
    .table_done_i(u_meta.table_done_o),
    .scan_valid_i(scan_valid),
    .scan_i(scan)
);
