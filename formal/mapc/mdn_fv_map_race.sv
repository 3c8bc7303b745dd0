// Host update racing a relocation, proof harness

module mdn_fv_map_race
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic                        step_i,
    input logic        [          1:0] pick_i,
    input act_e                        act_i,
    input logic        [EntryIdxW-1:0] other_idx_i,
    input map_op_e                     other_op_i,
    input replay_rec_t                 other_rec_i,
    input logic                        rsp_ready_i,
    input logic                        vc_ready_i
);

  localparam int unsigned OpHost = 0;
  localparam int unsigned OpMove = 1;
  localparam int unsigned OpCheck = 2;
  localparam int unsigned OpOther = 3;
  localparam int unsigned MarkLsb = 0;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the entry of the line, its source address and the two new entries once
  logic [EntryIdxW-1:0] watch_idx_q;
  l2p_entry_t source_q;
  l2p_entry_t host_entry_q;
  l2p_entry_t dest_entry_q;

  always_ff @(posedge clk_i) begin
    watch_idx_q <= watch_idx_q;
    source_q <= source_q;
    host_entry_q <= host_entry_q;
    dest_entry_q <= dest_entry_q;
  end

  // A host page is never placed at a relocation's source or destination
  always_comb begin
    assume (source_q != L2pUnmapped && source_q != L2pLost);
    assume (host_entry_q != source_q);
    assume (dest_entry_q != source_q);
    assume (host_entry_q != dest_entry_q);
  end

  // ---------------------------------------------------------------------------
  // Line model: the map cache hands each pass of the line the line left by the pass before
  // ---------------------------------------------------------------------------

  logic [LineW-1:0] line_q;
  logic host_done_q;
  logic move_done_q;
  logic check_done_q;
  logic s5_valid;
  act_e s5_act;
  map_op_e s5_op;
  logic [EntryIdxW-1:0] s5_idx;
  logic s5_rsp;
  replay_rec_t s5_rec;
  logic s5_applied;
  logic [LineW-1:0] s5_new_line;
  logic answers;
  logic [1:0] pick;

  // Answering passes are hits and installs, and every other pass only looks
  assign answers = (act_i == ACT_HIT) || (act_i == ACT_INSTALL);

  // Send the host update and the conditional update once each, in any order and between other
  // requests, and a lookup of the entry after both
  always_comb begin
    pick = pick_i;
    if (pick == 2'(OpHost) && host_done_q) pick = 2'(OpOther);
    if (pick == 2'(OpMove) && move_done_q) pick = 2'(OpOther);
    if (pick == 2'(OpCheck) && !(host_done_q && move_done_q && !check_done_q)) begin
      pick = 2'(OpOther);
    end
  end

  always_comb begin
    s5_valid = step_i && !first_q;
    s5_act = act_i;
    s5_rsp = answers;
    s5_rec = other_rec_i;
    s5_rec.ctx[MarkLsb+:2] = '0;
    s5_op = other_op_i;
    s5_idx = other_idx_i;
    case (pick)
      2'(OpHost): begin
        s5_op = MAP_UPDATE;
        s5_idx = watch_idx_q;
        s5_rec.new_entry = host_entry_q;
        s5_rec.ctx[MarkLsb+:2] = 2'd1;
      end
      2'(OpMove): begin
        s5_op = MAP_COND_UPDATE;
        s5_idx = watch_idx_q;
        s5_rec.new_entry = dest_entry_q;
        s5_rec.expect_entry = source_q;
        s5_rec.ctx[MarkLsb+:2] = 2'd2;
      end
      2'(OpCheck): begin
        s5_op = MAP_LOOKUP;
        s5_idx = watch_idx_q;
        s5_rec.ctx[MarkLsb+:2] = 2'd3;
      end
      default: begin
      end
    endcase
  end

  // Other requests update other entries of the line, and only look the tracked one up
  always_comb begin
    assume (other_op_i != 2'd3);
    if (pick == 2'(OpOther) && other_idx_i == watch_idx_q) begin
      assume (other_op_i == MAP_LOOKUP);
    end
  end

  // Keep room in the answer queues, as the cache's issue stage does
  logic [$clog2(RspDepth+1)-1:0] rsp_count;
  logic [$clog2(VcDepth+1)-1:0] vc_count;

  always_comb begin
    if (step_i) begin
      assume (u_out.rsp_push_ready && u_out.vc_push_ready);
    end
  end

  logic move_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_done_q <= 1'b0;
      move_done_q <= 1'b0;
      check_done_q <= 1'b0;
      move_first_q <= 1'b0;
    end else if (s5_valid && answers) begin
      if (pick == 2'(OpHost)) host_done_q <= 1'b1;
      if (pick == 2'(OpMove)) begin
        move_done_q <= 1'b1;
        move_first_q <= !host_done_q;
      end
      if (pick == 2'(OpCheck)) check_done_q <= 1'b1;
    end
  end

  // The line starts with the source address in the tracked entry
  always_ff @(posedge clk_i) begin
    if (s5_valid && answers) begin
      line_q <= s5_new_line;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < LineEntries; entry++) begin
      if (first_q && watch_idx_q == EntryIdxW'(entry)) begin
        assume (line_q[entry*EntryW+:EntryW] == source_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update and answer queues under proof
  // ---------------------------------------------------------------------------

  logic rsp_valid;
  map_rsp_t rsp;
  logic vc_valid;
  vc_change_t vc;

  mdn_mapc_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s5_valid_i    (s5_valid),
      .s5_act_i      (s5_act),
      .s5_op_i       (s5_op),
      .s5_entry_idx_i(s5_idx),
      .s5_rsp_i      (s5_rsp),
      .s5_rec_i      (s5_rec),
      .s5_line_i     (line_q),
      .s5_applied_o  (s5_applied),
      .s5_new_line_o (s5_new_line),
      .rsp_valid_o   (rsp_valid),
      .rsp_ready_i   (rsp_ready_i),
      .rsp_o         (rsp),
      .rsp_count_o   (rsp_count),
      .vc_valid_o    (vc_valid),
      .vc_ready_i    (vc_ready_i),
      .vc_o          (vc),
      .vc_count_o    (vc_count)
  );

  // ---------------------------------------------------------------------------
  // Answers of the race as they leave the queue
  // ---------------------------------------------------------------------------

  logic rsp_fire;
  logic host_seen_q;
  logic move_seen_q;
  logic move_applied_q;

  assign rsp_fire = rsp_valid && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_seen_q <= 1'b0;
      move_seen_q <= 1'b0;
      move_applied_q <= 1'b0;
    end else if (rsp_fire) begin
      if (rsp.ctx[MarkLsb+:2] == 2'd1) host_seen_q <= 1'b1;
      if (rsp.ctx[MarkLsb+:2] == 2'd2) begin
        move_seen_q <= 1'b1;
        move_applied_q <= rsp.applied;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Property: the entry ends at the host's address, whichever update comes first
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q && rsp_fire) begin
      // The lookup after both updates finds the host's address
      if (rsp.ctx[MarkLsb+:2] == 2'd3) begin
        assert (rsp.old_entry == host_entry_q);
      end

      // A conditional update after the host's is refused
      if (rsp.ctx[MarkLsb+:2] == 2'd2 && host_seen_q) begin
        assert (!rsp.applied);
      end

      // A conditional update before the host's moves the entry, and the host's then replaces it
      if (rsp.ctx[MarkLsb+:2] == 2'd2 && !host_seen_q) begin
        assert (rsp.applied && rsp.old_entry == source_q);
      end
      if (rsp.ctx[MarkLsb+:2] == 2'd1 && move_seen_q) begin
        assert (rsp.old_entry == (move_applied_q ? dest_entry_q : source_q));
      end
    end
  end

  // Reach the lookup's answer after either order, as a check that the harness allows both
  always_comb begin
    if (!first_q) begin
      cover (rsp_fire && rsp.ctx[MarkLsb+:2] == 2'd3 && move_first_q);
      cover (rsp_fire && rsp.ctx[MarkLsb+:2] == 2'd3 && !move_first_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants, proved along with the property
  // ---------------------------------------------------------------------------

  localparam int unsigned QueuePtrW = $clog2(RspDepth);

  l2p_entry_t line_entry;
  logic [RspDepth-1:0][1:0] queued_mark;
  logic [RspDepth-1:0] queued;
  map_rsp_t queued_rsp[RspDepth];
  logic [QueuePtrW-1:0] queued_offset[RspDepth];

  always_comb begin
    line_entry = '0;
    for (int unsigned entry = 0; entry < LineEntries; entry++) begin
      if (watch_idx_q == EntryIdxW'(entry)) begin
        line_entry = line_q[entry*EntryW+:EntryW];
      end
    end
    for (int unsigned slot = 0; slot < RspDepth; slot++) begin
      logic [QueuePtrW-1:0] offset;
      offset = QueuePtrW'(slot) - u_out.u_rsp_queue.rd_ptr_q;
      queued[slot] = ({1'b0, offset} < u_out.u_rsp_queue.count_q);
      queued_offset[slot] = offset;
      queued_rsp[slot] = map_rsp_t'(u_out.u_rsp_queue.storage_q[slot]);
      queued_mark[slot] = queued[slot] ? queued_rsp[slot].ctx[MarkLsb+:2] : 2'd0;
    end
  end

  always_comb begin
    if (!first_q) begin
      // Answer queue pointers
      assert (u_out.u_rsp_queue.count_q <= ($clog2(RspDepth+1))'(RspDepth));
      assert (u_out.u_rsp_queue.wr_ptr_q ==
          u_out.u_rsp_queue.rd_ptr_q + QueuePtrW'(u_out.u_rsp_queue.count_q));

      // The tracked entry in the line
      if (host_done_q) begin
        assert (line_entry == host_entry_q);
      end else if (move_done_q) begin
        assert (line_entry == dest_entry_q);
      end else begin
        assert (line_entry == source_q);
      end
      if (check_done_q) begin
        assert (host_done_q && move_done_q);
      end
      if (host_seen_q) begin
        assert (host_done_q);
      end
      if (move_seen_q) begin
        assert (move_done_q);
        assert (move_applied_q == move_first_q);
      end
      if (move_seen_q && !host_seen_q && host_done_q) begin
        assert (move_first_q);
      end
      if (host_seen_q && !move_seen_q && move_done_q) begin
        assert (!move_first_q);
      end
      if (move_done_q && !host_done_q) begin
        assert (move_first_q);
      end

      // Answers of the race waiting in the queue
      for (int unsigned slot = 0; slot < RspDepth; slot++) begin
        if (queued_mark[slot] == 2'd1) begin
          assert (host_done_q && !host_seen_q);
          assert (queued_rsp[slot].old_entry == ((move_done_q && move_first_q) ? dest_entry_q :
              source_q));
          if (move_done_q && move_first_q) begin
            assert (move_seen_q || queued_mark != '0);
          end
        end
        if (queued_mark[slot] == 2'd2) begin
          assert (move_done_q && !move_seen_q);
          assert (queued_rsp[slot].applied == move_first_q);
          assert (queued_rsp[slot].old_entry == (move_first_q ? source_q : host_entry_q));
        end
        if (queued_mark[slot] == 2'd3) begin
          assert (check_done_q);
          assert (queued_rsp[slot].old_entry == host_entry_q);
        end
        for (int unsigned later = 0; later < RspDepth; later++) begin
          if (later != slot && queued_mark[slot] != 2'd0) begin
            assert (queued_mark[later] != queued_mark[slot]);
          end
          if (queued_mark[slot] == 2'd1 && queued_mark[later] == 2'd2) begin
            assert ((queued_offset[later] < queued_offset[slot]) == move_first_q);
          end
        end
      end
      if (host_done_q && !host_seen_q) begin
        assert (queued_mark[0] == 2'd1 || queued_mark[1] == 2'd1 || queued_mark[2] == 2'd1 ||
            queued_mark[3] == 2'd1 || queued_mark[4] == 2'd1 || queued_mark[5] == 2'd1 ||
            queued_mark[6] == 2'd1 || queued_mark[7] == 2'd1);
      end
      if (move_done_q && !move_seen_q) begin
        assert (queued_mark[0] == 2'd2 || queued_mark[1] == 2'd2 || queued_mark[2] == 2'd2 ||
            queued_mark[3] == 2'd2 || queued_mark[4] == 2'd2 || queued_mark[5] == 2'd2 ||
            queued_mark[6] == 2'd2 || queued_mark[7] == 2'd2);
      end
    end
  end

endmodule
