// Valid-count proof harness

module mdn_fv_meta
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic             change_load_i,
    input logic       [4:0] change_lba_i,
    input logic       [3:0] change_code_i,
    input l2p_entry_t       change_entry_i,
    input logic       [1:0] claim_load_i,
    input sb_claim_t  [1:0] claim_i,
    input logic       [1:0] claim_rsp_ready_i,
    input logic       [1:0] flag_load_i,
    input sb_flag_t   [1:0] flag_i
);

  localparam int unsigned ProofLbas = 32;
  localparam int unsigned CodeW = 4;
  localparam logic [CodeW-1:0] CodeUnmapped = 4'd8;
  localparam logic [CodeW-1:0] CodeLost = 4'd9;

  // Build an entry from its code, keeping the solver's die, page and sector
  function automatic l2p_entry_t entry_of(logic [CodeW-1:0] code, l2p_entry_t fields);
    l2p_entry_t entry;
    if (code == CodeUnmapped) begin
      entry = l2p_entry_t'(L2pUnmapped);
    end else if (code == CodeLost) begin
      entry = l2p_entry_t'(L2pLost);
    end else begin
      entry = fields;
      entry.block = BlockW'(code[2:0]);
    end
    return entry;
  endfunction

  // Reduce an update to the valid-count change that the map cache sends
  function automatic vc_change_t change_of(l2p_entry_t old_entry, l2p_entry_t new_entry);
    vc_change_t change;
    change.old_mapped = (old_entry != L2pUnmapped) && (old_entry != L2pLost);
    change.old_sb = old_entry.block;
    change.new_mapped = (new_entry != L2pUnmapped) && (new_entry != L2pLost);
    change.new_sb = new_entry.block;
    return change;
  endfunction

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked superblock once
  logic [BlockW-1:0] watch_sb_q;

  always_ff @(posedge clk_i) begin
    watch_sb_q <= watch_sb_q;
  end

  always_comb begin
    assume (watch_sb_q < NumBlocks);
  end

  // ---------------------------------------------------------------------------
  // Map cache model: a flat L2P of the proof's LBAs, one change per update
  // ---------------------------------------------------------------------------

  logic [CodeW-1:0] l2p_q[ProofLbas];
  logic change_valid_q;
  logic [4:0] change_lba_q;
  logic [CodeW-1:0] change_code_q;
  l2p_entry_t change_fields_q;
  l2p_entry_t old_fields_q[ProofLbas];
  l2p_entry_t change_old_entry;
  l2p_entry_t change_new_entry;
  vc_change_t change;
  logic change_ready;

  always_comb begin
    assume (change_code_i <= CodeLost);
  end

  // Read the changed LBA's entry through a mux, so no index can fall outside the array
  always_comb begin
    change_old_entry = '0;
    for (int unsigned lba = 0; lba < ProofLbas; lba++) begin
      if (change_lba_q == 5'(lba)) begin
        change_old_entry = entry_of(l2p_q[lba], old_fields_q[lba]);
      end
    end
  end

  assign change_new_entry = entry_of(change_code_q, change_fields_q);
  assign change = change_of(change_old_entry, change_new_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_valid_q <= 1'b0;
      change_lba_q <= '0;
      change_code_q <= CodeUnmapped;
      change_fields_q <= '0;
    end else if (!change_valid_q || change_ready) begin
      change_valid_q <= change_load_i;
      change_lba_q <= change_lba_i;
      change_code_q <= change_code_i;
      change_fields_q <= change_entry_i;
    end
  end

  // Every LBA starts unmapped, as after an initialized table
  for (genvar lba = 0; lba < ProofLbas; lba++) begin : gen_l2p
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l2p_q[lba] <= CodeUnmapped;
        old_fields_q[lba] <= '0;
      end else if (change_valid_q && change_ready && change_lba_q == 5'(lba)) begin
        l2p_q[lba] <= change_code_q;
        old_fields_q[lba] <= change_fields_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claims and flags share the table port, held until taken
  // ---------------------------------------------------------------------------

  logic claim_valid[2];
  logic claim_ready[2];
  sb_claim_t claim[2];
  logic claim_rsp_valid[2];
  logic claim_rsp_ready[2];
  sb_claim_rsp_t claim_rsp[2];
  logic flag_valid[2];
  logic flag_ready[2];
  sb_flag_t flag[2];
  logic [1:0] claim_valid_q;
  sb_claim_t [1:0] claim_q;
  logic [1:0] flag_valid_q;
  sb_flag_t [1:0] flag_q;

  for (genvar port = 0; port < 2; port++) begin : gen_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_valid_q[port] <= 1'b0;
        claim_q[port] <= '0;
        flag_valid_q[port] <= 1'b0;
        flag_q[port] <= '0;
      end else begin
        if (!claim_valid_q[port] || claim_ready[port]) begin
          claim_valid_q[port] <= claim_load_i[port];
          claim_q[port] <= claim_i[port];
        end
        if (!flag_valid_q[port] || flag_ready[port]) begin
          flag_valid_q[port] <= flag_load_i[port];
          flag_q[port] <= flag_i[port];
        end
      end
    end

    always_comb begin
      assume (claim_i[port].sb < NumBlocks);
      assume (flag_i[port].sb < NumBlocks);
    end

    assign claim_valid[port] = claim_valid_q[port];
    assign claim[port] = claim_q[port];
    assign claim_rsp_ready[port] = claim_rsp_ready_i[port];
    assign flag_valid[port] = flag_valid_q[port];
    assign flag[port] = flag_q[port];
  end

  // ---------------------------------------------------------------------------
  // Change buffer and table, initialized once after reset
  // ---------------------------------------------------------------------------

  logic pop_valid;
  logic pop_ready;
  logic [BlockW-1:0] pop_sb;
  logic signed [DeltaW-1:0] pop_delta;
  logic [3:0] buffer_used;
  logic init_sent_q;
  logic retire_valid;
  meta_retire_t retire;
  logic event_valid;
  err_entry_t event_entry;
  logic free_cand_valid;
  logic [BlockW-1:0] free_cand;
  logic [BlockW:0] free_count;
  logic scan_valid;
  sb_scan_beat_t scan;
  logic table_busy;
  logic table_ready;
  logic table_done;
  logic img_load_start;
  logic img_save_start;
  logic img_save_valid;
  logic [SbWordW-1:0] img_save_word;
  logic sync_valid;
  logic [WordIdxW-1:0] sync_word_idx;
  logic [SbWordW-1:0] sync_word;
  logic count_start;
  logic erased_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_sent_q <= 1'b0;
    end else begin
      init_sent_q <= 1'b1;
    end
  end

  mdn_meta_vc_buf u_vc_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vc_valid_i (change_valid_q),
      .vc_ready_o (change_ready),
      .vc_i       (change),
      .pop_valid_o(pop_valid),
      .pop_ready_i(pop_ready),
      .pop_sb_o   (pop_sb),
      .pop_delta_o(pop_delta),
      .used_o     (buffer_used)
  );

  mdn_meta_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .claim_valid_i    (claim_valid),
      .claim_ready_o    (claim_ready),
      .claim_i          (claim),
      .claim_rsp_valid_o(claim_rsp_valid),
      .claim_rsp_ready_i(claim_rsp_ready),
      .claim_rsp_o      (claim_rsp),
      .flag_valid_i     (flag_valid),
      .flag_ready_o     (flag_ready),
      .flag_i           (flag),
      .erased_valid_i   (1'b0),
      .erased_ready_o   (erased_ready),
      .erased_i         ('0),
      .vc_valid_i       (pop_valid),
      .vc_ready_o       (pop_ready),
      .vc_sb_i          (pop_sb),
      .vc_delta_i       (pop_delta),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (1'b1),
      .retire_o         (retire),
      .rec_write_busy_i (1'b0),
      .err_valid_o      (event_valid),
      .err_o            (event_entry),
      .free_cand_valid_o(free_cand_valid),
      .free_cand_o      (free_cand),
      .free_count_o     (free_count),
      .scan_valid_o     (scan_valid),
      .scan_o           (scan),
      .table_cmd_valid_i(!init_sent_q && !first_q),
      .table_cmd_i      (TBL_INIT),
      .table_busy_o     (table_busy),
      .table_ready_o    (table_ready),
      .table_done_o     (table_done),
      .img_load_start_o (img_load_start),
      .img_save_start_o (img_save_start),
      .img_load_valid_i (1'b0),
      .img_load_word_i  ('0),
      .img_save_valid_o (img_save_valid),
      .img_save_ready_i (1'b1),
      .img_save_word_o  (img_save_word),
      .img_done_i       (1'b0),
      .img_error_i      (1'b0),
      .count_start_o    (count_start),
      .count_idle_i     (1'b1),
      .sync_valid_o     (sync_valid),
      .sync_word_idx_o  (sync_word_idx),
      .sync_word_o      (sync_word),
      .sync_sent_i      (1'b0),
      .sync_b_valid_i   (1'b0),
      .sync_b_error_i   (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Tracked superblock: its table entry, the deltas on their way, the mapped LBAs
  // ---------------------------------------------------------------------------

  localparam int unsigned BufferEntries = 8;

  typedef logic [ValidCountW-1:0] count_t;

  // Find the word of a superblock by compares, so no division is needed
  function automatic logic [WordIdxW-1:0] word_of(logic [BlockW-1:0] sb);
    logic [WordIdxW-1:0] word;
    word = '0;
    for (int unsigned index = 1; index < SbWords; index++) begin
      if (sb >= BlockW'(index * SbPerWord)) begin
        word = WordIdxW'(index);
      end
    end
    return word;
  endfunction

  function automatic logic [SlotIdxW-1:0] slot_of(logic [BlockW-1:0] sb);
    return SlotIdxW'(sb - BlockW'(word_of(sb)) * BlockW'(SbPerWord));
  endfunction

  // Read the valid count of one slot of a table word
  function automatic count_t count_in(logic [SbWordW-1:0] word, logic [SlotIdxW-1:0] slot);
    sb_entry_t entry;
    entry = sb_entry_t'(word[SbEntryW-1:0]);
    for (int unsigned index = 1; index < SbPerWord; index++) begin
      if (slot == SlotIdxW'(index)) begin
        entry = sb_entry_t'(word[SbEntryW*index+:SbEntryW]);
      end
    end
    return entry.valid_count;
  endfunction

  // Tell whether a stage holds a count change of the tracked superblock
  function automatic logic tracked_op(logic valid, meta_op_t op, logic [BlockW-1:0] sb);
    return valid && op.kind == OP_VC && op.sb == sb;
  endfunction

  logic [WordIdxW-1:0] watch_word;
  logic [SlotIdxW-1:0] watch_slot;
  logic [SbWordW-1:0] stored_word;
  logic [SbWordW-1:0] read_word;
  count_t stored_count;
  count_t held_count;
  logic a_tracked;
  logic l_tracked;
  logic p1_tracked;
  logic p2_tracked;
  logic entry_tracked;
  count_t entry_delta;
  count_t stage_delta;
  count_t p2_after;
  count_t p1_after;
  count_t l_after;
  count_t a_after;
  count_t p2_chain;
  count_t p1_chain;
  count_t l_chain;
  count_t a_chain;
  logic [CodeW-1:0] change_old_code;
  count_t change_step;
  logic [ProofLbas-1:0] in_sb;
  count_t tree_q[1:ProofLbas-1];
  count_t tree_sum[1:ProofLbas-1];
  count_t mapped_count;
  logic settled;

  assign watch_word = word_of(watch_sb_q);
  assign watch_slot = slot_of(watch_sb_q);
  assign stored_word = u_table.gen_one_ram.u_ram.gen_flops.storage_q[watch_word];
  assign read_word = u_table.gen_one_ram.u_ram.gen_flops.rdata_q;
  assign stored_count = count_in(stored_word, watch_slot);

  // The table holds a count only once the initialization has written it
  assign held_count = u_table.u_image.table_ready_q ? stored_count : '0;

  // Count the LBAs mapped into the superblock in a tree of partial sums. Node n (1 to 31) is
  // the sum of nodes 2n and 2n+1, and nodes 32 to 63 are the LBAs. A change moves the nodes on
  // one path, so every tree invariant adds two terms. One sum over all LBAs did not close.
  always_comb begin
    change_old_code = CodeUnmapped;
    for (int unsigned lba = 0; lba < ProofLbas; lba++) begin
      if (change_lba_q == 5'(lba)) begin
        change_old_code = l2p_q[lba];
      end
    end
  end

  assign change_step = count_t'(change_code_q == {1'b0, watch_sb_q[2:0]})
      - count_t'(change_old_code == {1'b0, watch_sb_q[2:0]});

  for (genvar lba = 0; lba < ProofLbas; lba++) begin : gen_leaf
    assign in_sb[lba] = (l2p_q[lba] == {1'b0, watch_sb_q[2:0]});
  end

  for (genvar node = 1; node < ProofLbas; node++) begin : gen_tree
    localparam int unsigned Shift = 6 - $clog2(node + 1);
    logic on_path;

    assign on_path = ((6'(ProofLbas) + 6'(change_lba_q)) >> Shift) == 6'(node);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tree_q[node] <= '0;
      end else if (change_valid_q && change_ready && on_path) begin
        tree_q[node] <= tree_q[node] + change_step;
      end
    end

    if (2 * node >= ProofLbas) begin : gen_leaves
      assign tree_sum[node] = count_t'(in_sb[2*node-ProofLbas]) + count_t'(in_sb[2*node+1-ProofLbas]);
    end else begin : gen_nodes
      assign tree_sum[node] = tree_q[2*node] + tree_q[2*node+1];
    end
  end

  assign mapped_count = tree_q[1];

  // Find the buffer entry of the superblock, of which there is at most one
  always_comb begin
    entry_tracked = 1'b0;
    entry_delta   = '0;
    for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
      if (u_vc_buf.valid_q[entry] && u_vc_buf.sb_q[entry] == watch_sb_q) begin
        entry_tracked = 1'b1;
        entry_delta   = count_t'(u_vc_buf.delta_q[entry]);
      end
    end
  end

  // Take the staged change as +1, -1 or 0
  always_comb begin
    stage_delta = '0;
    if (u_vc_buf.stage_valid_q && u_vc_buf.stage_inc_q && u_vc_buf.stage_new_q == watch_sb_q) begin
      stage_delta = count_t'(1);
    end
    if (u_vc_buf.stage_valid_q && u_vc_buf.stage_dec_q && u_vc_buf.stage_old_q == watch_sb_q) begin
      stage_delta = '1;
    end
  end

  assign a_tracked  = tracked_op(u_table.a_valid_q, u_table.a_op_q, watch_sb_q);
  assign l_tracked  = tracked_op(u_table.l_valid_q, u_table.l_op_q, watch_sb_q);
  assign p1_tracked = tracked_op(u_table.p1_valid_q, u_table.p1_op_q, watch_sb_q);
  assign p2_tracked = tracked_op(u_table.p2_valid_q, u_table.p2_op_q, watch_sb_q);

  // Carry with each table stage the count that its write will leave, so that every invariant
  // below adds one delta. A single sum over all stages did not close in ten minutes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_after  <= '0;
      l_after  <= '0;
      p1_after <= '0;
      p2_after <= '0;
    end else begin
      if (u_table.src_accept) begin
        a_after <= a_chain + count_t'(u_table.src_op.delta);
      end
      if (u_table.a_to_l) begin
        l_after <= a_after;
      end
      if (u_table.l_issue) begin
        p1_after <= l_after;
      end
      if (u_table.p1_valid_q) begin
        p2_after <= p1_after;
      end
    end
  end

  // Chain the counts from the table to the youngest stage, skipping stages of other superblocks
  assign p2_chain = p2_tracked ? p2_after : held_count;
  assign p1_chain = p1_tracked ? p1_after : p2_chain;
  assign l_chain = l_tracked ? l_after : p1_chain;
  assign a_chain = a_tracked ? a_after : l_chain;

  // Nothing waits in the buffer, its input stage or the read-modify-write stages
  assign settled = table_ready && !table_busy && buffer_used == '0 && !u_table.a_valid_q
      && !u_table.l_valid_q && !u_table.p1_valid_q && !u_table.p2_valid_q;

  // ---------------------------------------------------------------------------
  // Property: the table count equals the LBAs mapped into the superblock
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q && settled) begin
      assert (stored_count == mapped_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants, proved along with the property
  // ---------------------------------------------------------------------------

  // Count each stage's write from the one before, and the buffer and input stage from the
  // youngest, against the mapped LBAs
  always_comb begin
    if (!first_q) begin
      if (p2_tracked) begin
        assert (p2_after == held_count + count_t'(u_table.p2_op_q.delta));
      end
      if (p1_tracked) begin
        assert (p1_after == p2_chain + count_t'(u_table.p1_op_q.delta));
      end
      if (l_tracked) begin
        assert (l_after == p1_chain + count_t'(u_table.l_op_q.delta));
      end
      if (a_tracked) begin
        assert (a_after == l_chain + count_t'(u_table.a_op_q.delta));
      end
      assert (a_chain + entry_delta + stage_delta == mapped_count);
    end
  end

  // Keep each node of the count tree the sum of its children
  always_comb begin
    if (!first_q) begin
      for (int unsigned node = 1; node < ProofLbas; node++) begin
        assert (tree_q[node] == tree_sum[node]);
      end
    end
  end

  // Keep every L2P code and the offered change inside the coded range
  always_comb begin
    if (!first_q) begin
      assert (change_code_q <= CodeLost);
      for (int unsigned lba = 0; lba < ProofLbas; lba++) begin
        assert (l2p_q[lba] <= CodeLost);
      end
    end
  end

  // Keep the held claims and flags on real superblocks
  always_comb begin
    if (!first_q) begin
      for (int unsigned port = 0; port < 2; port++) begin
        if (claim_valid_q[port]) begin
          assert (claim_q[port].sb < NumBlocks);
        end
        if (flag_valid_q[port]) begin
          assert (flag_q[port].sb < NumBlocks);
        end
      end
    end
  end

  // Give each buffer entry a real superblock, and no superblock two entries
  always_comb begin
    if (!first_q) begin
      for (int unsigned entry = 0; entry < BufferEntries; entry++) begin
        if (u_vc_buf.valid_q[entry]) begin
          assert (u_vc_buf.sb_q[entry] < NumBlocks);
        end
        for (int unsigned other = entry + 1; other < BufferEntries; other++) begin
          if (u_vc_buf.valid_q[entry] && u_vc_buf.valid_q[other]) begin
            assert (u_vc_buf.sb_q[entry] != u_vc_buf.sb_q[other]);
          end
        end
      end
    end
  end

  // Check the staged change: real superblocks, and two different ones when it moves a count
  always_comb begin
    if (!first_q && u_vc_buf.stage_valid_q) begin
      if (u_vc_buf.stage_dec_q) begin
        assert (u_vc_buf.stage_old_q < NumBlocks);
      end
      if (u_vc_buf.stage_inc_q) begin
        assert (u_vc_buf.stage_new_q < NumBlocks);
      end
      if (u_vc_buf.stage_dec_q && u_vc_buf.stage_inc_q) begin
        assert (u_vc_buf.stage_old_q != u_vc_buf.stage_new_q);
      end
    end
  end

  // Check the superblock, word and slot of each table stage
  always_comb begin
    if (!first_q) begin
      if (u_table.a_valid_q) begin
        assert (u_table.a_op_q.sb < NumBlocks);
      end
      if (u_table.l_valid_q) begin
        assert (u_table.l_op_q.sb < NumBlocks);
        assert (u_table.l_word_q == word_of(u_table.l_op_q.sb));
      end
      if (u_table.p1_valid_q) begin
        assert (u_table.p1_op_q.sb < NumBlocks);
        assert (u_table.p1_word_q == word_of(u_table.p1_op_q.sb));
        assert (u_table.p1_slot_q == slot_of(u_table.p1_op_q.sb));
      end
      if (u_table.p2_valid_q) begin
        assert (u_table.p2_op_q.sb < NumBlocks);
        assert (u_table.p2_word_q == word_of(u_table.p2_op_q.sb));
        assert (u_table.p2_slot_q == slot_of(u_table.p2_op_q.sb));
      end
    end
  end

  // Keep one read-modify-write in flight, with the scan's turn after its read
  always_comb begin
    if (!first_q) begin
      assert (!(u_table.p1_valid_q && u_table.p2_valid_q));
      if (u_table.p1_valid_q) begin
        assert (u_table.scan_turn_q);
      end
      if (u_table.p1_valid_q || u_table.p2_valid_q) begin
        assert (u_table.u_image.table_ready_q);
      end
    end
  end

  // Follow the one initialization: sent, drained, written, then idle for good
  always_comb begin
    if (!first_q) begin
      if (!init_sent_q) begin
        assert (u_table.u_image.tstate_q == T_IDLE && !u_table.u_image.table_ready_q);
      end else if (!u_table.u_image.table_ready_q) begin
        assert (u_table.u_image.tstate_q == T_DRAIN || u_table.u_image.tstate_q == T_INIT);
        assert (u_table.u_image.cmd_q == TBL_INIT);
      end else begin
        assert (u_table.u_image.tstate_q == T_IDLE);
      end
      if (u_table.u_image.tstate_q == T_INIT && watch_word < u_table.u_image.tptr_q) begin
        assert (stored_count == '0);
      end
    end
  end

  // Carry the tracked count unchanged from the table read to the write-back
  always_comb begin
    if (!first_q) begin
      if (u_table.p1_valid_q && u_table.p1_word_q == watch_word) begin
        assert (count_in(read_word, watch_slot) == stored_count);
      end
      if (u_table.p2_valid_q && u_table.p2_word_q == watch_word) begin
        assert (count_in(u_table.p2_data_q, watch_slot) == stored_count);
      end
    end
  end

endmodule
