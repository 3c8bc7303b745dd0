// Valid-count checker

module mdn_chk_valid_count
  import mdn_pkg::*;
  import mdn_chk_pkg::*;
  import mdn_meta_pkg::*;
#(
    parameter int unsigned BufferEntries = 8
) (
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
    input sb_scan_beat_t            scan_i,

    // Change buffer and table pipeline of the metadata unit
    input logic                            vc_take_i,
    input vc_change_t                      vc_i,
    input logic        [BufferEntries-1:0] buf_valid_i,
    input logic        [       BlockW-1:0] buf_sb_i      [BufferEntries],
    input logic signed [       DeltaW-1:0] buf_delta_i   [BufferEntries],
    input logic                            stage_valid_i,
    input logic                            stage_dec_i,
    input logic                            stage_inc_i,
    input logic        [       BlockW-1:0] stage_old_i,
    input logic        [       BlockW-1:0] stage_new_i,
    input logic                            a_valid_i,
    input meta_op_t                        a_op_i,
    input logic                            l_valid_i,
    input meta_op_t                        l_op_i,
    input logic        [     WordIdxW-1:0] l_word_i,
    input logic                            p1_valid_i,
    input meta_op_t                        p1_op_i,
    input logic        [     WordIdxW-1:0] p1_word_i,
    input logic        [     SlotIdxW-1:0] p1_slot_i,
    input logic                            p2_valid_i,
    input meta_op_t                        p2_op_i,
    input logic        [     WordIdxW-1:0] p2_word_i,
    input logic        [     SlotIdxW-1:0] p2_slot_i,
    input sb_entry_t                       p2_old_i,
    input logic                            table_ready_i,
    input logic                            scan_turn_i
);

  localparam int unsigned QuietCycles = 8;

  l2p_entry_t l2p[logic [LbaW-1:0]];
  int mapped[NumBlocks];
  logic armed_q;
  int resets = 0;
  logic init_running_q;
  int quiet_q;
  logic [ValidCountW-1:0] expected[NumBlocks];
  logic [ValidCountW-1:0] mirror[NumBlocks];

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
          expected[sb] = '0;
          mirror[sb] = '0;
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

      // Count each change as the metadata unit takes it, and each count the table writes back
      if (vc_take_i) begin
        if (vc_i.old_mapped && vc_i.old_sb < NumBlocks) begin
          expected[vc_i.old_sb] = expected[vc_i.old_sb] - 1'b1;
        end
        if (vc_i.new_mapped && vc_i.new_sb < NumBlocks) begin
          expected[vc_i.new_sb] = expected[vc_i.new_sb] + 1'b1;
        end
      end
      if (p2_valid_i && p2_op_i.kind == OP_VC && p2_op_i.sb < NumBlocks) begin
        mirror[p2_op_i.sb] = mirror[p2_op_i.sb] + ValidCountW'(p2_op_i.delta);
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

  // ---------------------------------------------------------------------------
  // Change buffer and table pipeline, as in the valid-count proof
  // ---------------------------------------------------------------------------

  localparam int unsigned Candidates = BufferEntries + 6;

  logic entries_bad;
  logic stage_bad;
  logic located_bad;
  logic rmw_bad;
  logic read_bad;
  logic account_bad;
  int account_sb;

  // Find the word and slot of a superblock
  function automatic logic located(int sb, int word, int slot, logic check_slot);
    return (sb < NumBlocks) && (word == sb / SbPerWord) && (!check_slot || slot == sb % SbPerWord);
  endfunction

  // Give each buffer entry a real superblock, and no superblock two entries
  always_comb begin
    entries_bad = 1'b0;
    for (int entry = 0; entry < BufferEntries; entry++) begin
      if (buf_valid_i[entry] && buf_sb_i[entry] >= NumBlocks) begin
        entries_bad = 1'b1;
      end
      for (int other = entry + 1; other < BufferEntries; other++) begin
        if (buf_valid_i[entry] && buf_valid_i[other] && buf_sb_i[entry] == buf_sb_i[other]) begin
          entries_bad = 1'b1;
        end
      end
    end
  end

  // Check the staged change, the stage locations and the single read-modify-write
  always_comb begin
    stage_bad = stage_valid_i && ((stage_dec_i && stage_old_i >= NumBlocks)
        || (stage_inc_i && stage_new_i >= NumBlocks)
        || (stage_dec_i && stage_inc_i && stage_old_i == stage_new_i));
    located_bad = (a_valid_i && a_op_i.sb >= NumBlocks)
        || (l_valid_i && !located(int'(l_op_i.sb), int'(l_word_i), 0, 1'b0))
        || (p1_valid_i && !located(int'(p1_op_i.sb), int'(p1_word_i), int'(p1_slot_i), 1'b1))
        || (p2_valid_i && !located(int'(p2_op_i.sb), int'(p2_word_i), int'(p2_slot_i), 1'b1));
    rmw_bad = (p1_valid_i && p2_valid_i) || (p1_valid_i && !scan_turn_i)
        || ((p1_valid_i || p2_valid_i) && !table_ready_i);
    read_bad = p2_valid_i && p2_op_i.sb < NumBlocks
        && p2_old_i.valid_count != mirror[p2_op_i.sb];
  end

  // Add the table count and every delta on its way for each superblock in the pipeline
  always_comb begin
    account_bad = 1'b0;
    account_sb  = 0;
    for (int pick = 0; pick < Candidates; pick++) begin
      automatic logic present = 1'b0;
      automatic int sb = 0;
      automatic logic [ValidCountW-1:0] total;
      if (pick < BufferEntries) begin
        present = buf_valid_i[pick];
        sb = int'(buf_sb_i[pick]);
      end else if (pick == BufferEntries) begin
        present = stage_valid_i && stage_dec_i;
        sb = int'(stage_old_i);
      end else if (pick == BufferEntries + 1) begin
        present = stage_valid_i && stage_inc_i;
        sb = int'(stage_new_i);
      end else if (pick == BufferEntries + 2) begin
        present = a_valid_i && a_op_i.kind == OP_VC;
        sb = int'(a_op_i.sb);
      end else if (pick == BufferEntries + 3) begin
        present = l_valid_i && l_op_i.kind == OP_VC;
        sb = int'(l_op_i.sb);
      end else if (pick == BufferEntries + 4) begin
        present = p1_valid_i && p1_op_i.kind == OP_VC;
        sb = int'(p1_op_i.sb);
      end else begin
        present = p2_valid_i && p2_op_i.kind == OP_VC;
        sb = int'(p2_op_i.sb);
      end
      if (present && sb < NumBlocks) begin
        total = table_ready_i ? mirror[sb] : '0;
        for (int entry = 0; entry < BufferEntries; entry++) begin
          if (buf_valid_i[entry] && int'(buf_sb_i[entry]) == sb) begin
            total = total + ValidCountW'(buf_delta_i[entry]);
          end
        end
        if (stage_valid_i && stage_inc_i && int'(stage_new_i) == sb) begin
          total = total + 1'b1;
        end
        if (stage_valid_i && stage_dec_i && int'(stage_old_i) == sb) begin
          total = total - 1'b1;
        end
        if (a_valid_i && a_op_i.kind == OP_VC && int'(a_op_i.sb) == sb) begin
          total = total + ValidCountW'(a_op_i.delta);
        end
        if (l_valid_i && l_op_i.kind == OP_VC && int'(l_op_i.sb) == sb) begin
          total = total + ValidCountW'(l_op_i.delta);
        end
        if (p1_valid_i && p1_op_i.kind == OP_VC && int'(p1_op_i.sb) == sb) begin
          total = total + ValidCountW'(p1_op_i.delta);
        end
        if (p2_valid_i && p2_op_i.kind == OP_VC && int'(p2_op_i.sb) == sb) begin
          total = total + ValidCountW'(p2_op_i.delta);
        end
        if (total != expected[sb]) begin
          account_bad = 1'b1;
          account_sb  = sb;
        end
      end
    end
  end

  mdn_chk_vc_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !entries_bad)
  else $error("mdn valid count: two buffer entries share a superblock, or one has none");

  mdn_chk_vc_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !stage_bad)
  else $error("mdn valid count: the staged change names a bad superblock");

  mdn_chk_vc_located :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !located_bad)
  else $error("mdn valid count: a table stage holds the wrong word or slot");

  mdn_chk_vc_one_rmw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !rmw_bad)
  else $error("mdn valid count: two read-modify-writes overlap");

  // A read-modify-write reads the count that the table last wrote
  mdn_chk_vc_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !read_bad)
  else $error("mdn valid count: superblock %0d read back %0d, written %0d", p2_op_i.sb,
              p2_old_i.valid_count, mirror[p2_op_i.sb]);

  // The table count plus the deltas on their way equals the changes taken
  mdn_chk_vc_accounting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> !account_bad)
  else $error("mdn valid count: superblock %0d does not add up to its changes", account_sb);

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
    .scan_i(scan),
    .vc_take_i(vc_valid && vc_ready),
    .vc_i(vc),
    .buf_valid_i(u_meta.u_vc_buf.valid_q),
    .buf_sb_i(u_meta.u_vc_buf.sb_q),
    .buf_delta_i(u_meta.u_vc_buf.delta_q),
    .stage_valid_i(u_meta.u_vc_buf.stage_valid_q),
    .stage_dec_i(u_meta.u_vc_buf.stage_dec_q),
    .stage_inc_i(u_meta.u_vc_buf.stage_inc_q),
    .stage_old_i(u_meta.u_vc_buf.stage_old_q),
    .stage_new_i(u_meta.u_vc_buf.stage_new_q),
    .a_valid_i(u_meta.u_table.a_valid_q),
    .a_op_i(u_meta.u_table.a_op_q),
    .l_valid_i(u_meta.u_table.l_valid_q),
    .l_op_i(u_meta.u_table.l_op_q),
    .l_word_i(u_meta.u_table.l_word_q),
    .p1_valid_i(u_meta.u_table.p1_valid_q),
    .p1_op_i(u_meta.u_table.p1_op_q),
    .p1_word_i(u_meta.u_table.p1_word_q),
    .p1_slot_i(u_meta.u_table.p1_slot_q),
    .p2_valid_i(u_meta.u_table.p2_valid_q),
    .p2_op_i(u_meta.u_table.p2_op_q),
    .p2_word_i(u_meta.u_table.p2_word_q),
    .p2_slot_i(u_meta.u_table.p2_slot_q),
    .p2_old_i(u_meta.u_table.p2_old),
    .table_ready_i(u_meta.u_table.u_image.table_ready_q),
    .scan_turn_i(u_meta.u_table.scan_turn_q)
);
