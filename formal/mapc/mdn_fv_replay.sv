// Map cache replay order proof harness

module mdn_fv_replay
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic                 req_valid_i,
    input logic [          1:0] req_line_i,
    input replay_rec_t          req_rec_i,
    input logic                 fill_valid_i,
    input logic [MshrIdxW-1:0]  fill_mshr_i,
    input logic                 install_valid_i,
    input logic [MshrIdxW-1:0]  install_mshr_i,
    input logic [ WayIdxW-1:0]  install_way_i,
    input logic                 replay_go_i
);

  localparam int unsigned ProofMshrs = 2;
  localparam int unsigned TagW = 6;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked MSHR once
  logic [MshrIdxW-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_comb begin
    assume (32'(watch_q) < ProofMshrs);
  end

  // ---------------------------------------------------------------------------
  // MSHRs and replay lists, driven as the tag and issue stages drive them
  // ---------------------------------------------------------------------------

  logic [LineAddrW-1:0] req_line;
  logic [ProofMshrs-1:0] match;
  logic [ProofMshrs-1:0] match_now;
  logic free_valid;
  logic [MshrIdxW-1:0] free_idx;
  logic [MshrIdxW:0] free_count;
  logic wbfill_valid;
  logic [MshrIdxW-1:0] wbfill_mshr;
  logic [SetIdxW-1:0] wbfill_set;
  replay_key_t wbfill_key;
  logic [WbIdxW-1:0] wbfill_wb_idx;
  logic replay_valid;
  logic [MshrIdxW-1:0] replay_mshr;
  logic [SetIdxW-1:0] replay_set;
  replay_key_t replay_key;
  logic [LineAddrW-1:0] line[ProofMshrs];
  logic [WayIdxW-1:0] way[ProofMshrs];
  mshr_state_e state[ProofMshrs];
  logic [ReplayIdxW-1:0] rq_idx;
  logic [ReplayIdxW:0] rq_free_count;
  replay_rec_t pop_rec;
  logic [ReplayCountW-1:0] count[ProofMshrs];
  replay_key_t head_key[ProofMshrs];

  logic append;
  logic [MshrIdxW-1:0] append_mshr;
  logic open;
  logic fill;
  logic fill_last;
  logic replay;
  logic replay_last;
  logic pop;
  logic [MshrIdxW-1:0] pop_mshr;
  replay_rec_t rec;
  logic [ProofMshrs-1:0] popped_q;

  assign req_line = LineAddrW'(req_line_i);

  mdn_mapc_mshr #(
      .Mshrs(ProofMshrs)
  ) u_mshr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmp_line_i     (req_line),
      .cmp_match_o    (match),
      .alloc_valid_i  (open),
      .alloc_idx_i    (free_idx),
      .alloc_line_i   (req_line),
      .alloc_from_wb_i(1'b0),
      .alloc_wb_idx_i ('0),
      .free_valid_o   (free_valid),
      .free_idx_o     (free_idx),
      .free_count_o   (free_count),
      .fill_valid_i   (fill),
      .fill_mshr_i    (fill_mshr_i),
      .fill_last_i    (fill_last),
      .fill_peek_i    (1'b0),
      .install_valid_i(install_valid_i),
      .install_mshr_i (install_mshr_i),
      .install_way_i  (install_way_i),
      .replay_valid_i (replay),
      .replay_mshr_i  (replay_mshr),
      .replay_last_i  (replay_last),
      .replay_modify_i(1'b0),
      .redirect_i     (1'b0),
      .redirect_mshr_i('0),
      .pass_start_i   (1'b0),
      .walking_i      (1'b0),
      .copy_room_i    (1'b1),
      .head_key_i     (head_key),
      .wb_waits_i     ('0),
      .wbfill_valid_o (wbfill_valid),
      .wbfill_mshr_o  (wbfill_mshr),
      .wbfill_set_o   (wbfill_set),
      .wbfill_key_o   (wbfill_key),
      .wbfill_wb_idx_o(wbfill_wb_idx),
      .replay_valid_o (replay_valid),
      .replay_mshr_o  (replay_mshr),
      .replay_set_o   (replay_set),
      .replay_key_o   (replay_key),
      .replay_prior_o (),
      .line_o         (line),
      .way_o          (way),
      .state_o        (state)
  );

  mdn_mapc_replay #(
      .Mshrs(ProofMshrs)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (append || open),
      .alloc_key_i   ('0),
      .alloc_rec_i   (rec),
      .alloc_idx_o   (rq_idx),
      .free_count_o  (rq_free_count),
      .append_valid_i(append),
      .append_mshr_i (append_mshr),
      .append_idx_i  (rq_idx),
      .start_valid_i (open),
      .start_mshr_i  (free_idx),
      .start_idx_i   (rq_idx),
      .pop_valid_i   (pop),
      .pop_mshr_i    (pop_mshr),
      .pop_rec_o     (pop_rec),
      .count_o       (count),
      .head_key_o    (head_key)
  );

  // A request to a line with an MSHR joins its list, even once the line is installed. Any
  // other request opens a free MSHR, or waits.
  always_comb begin
    append = 1'b0;
    append_mshr = '0;
    for (int unsigned mshr = 0; mshr < ProofMshrs; mshr++) begin
      if (match[mshr]) begin
        append = req_valid_i && rq_free_count != '0;
        append_mshr = MshrIdxW'(mshr);
      end
    end
    open = req_valid_i && match == '0 && free_valid && rq_free_count != '0;
  end

  // The DRAM read of a line ends in a fill, which answers the first request of its list. The
  // fill or a replay is the last of its list when the list holds one request. Each issue
  // pops the head of its list.
  assign fill = fill_valid_i && 32'(fill_mshr_i) < ProofMshrs && state[fill_mshr_i] == MSHR_READ;
  assign fill_last = (count[fill_mshr_i] == ReplayCountW'(1));
  assign replay = replay_go_i && !fill && replay_valid;
  assign replay_last = (count[replay_mshr] == ReplayCountW'(1));
  assign pop = fill || replay;
  assign pop_mshr = fill ? fill_mshr_i : replay_mshr;

  // Keep the issue stage's spacing: a list is popped at most every fourth cycle, and not in a
  // cycle that appends to it. A fill comes at the earliest three cycles after its MSHR opens,
  // because it waits for the read address and both beats of its DRAM read.
  logic [ProofMshrs-1:0][2:0] since_pop_q;
  logic [ProofMshrs-1:0][2:0] since_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_open_q <= '1;
    end else begin
      for (int unsigned mshr = 0; mshr < ProofMshrs; mshr++) begin
        if (open && free_idx == MshrIdxW'(mshr)) begin
          since_open_q[mshr] <= '0;
        end else if (since_open_q[mshr] != '1) begin
          since_open_q[mshr] <= since_open_q[mshr] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_pop_q <= '1;
    end else begin
      for (int unsigned mshr = 0; mshr < ProofMshrs; mshr++) begin
        if (pop && pop_mshr == MshrIdxW'(mshr)) begin
          since_pop_q[mshr] <= '0;
        end else if (since_pop_q[mshr] != '1) begin
          since_pop_q[mshr] <= since_pop_q[mshr] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      if (fill) begin
        assume (since_open_q[fill_mshr_i] >= 3'd3);
      end
      if (pop) begin
        assume (since_pop_q[pop_mshr] >= 3'd3);
        assume (!(append && append_mshr == pop_mshr));
      end
      if (append) begin
        assume (since_pop_q[append_mshr] >= 3'd3);
      end
      if (install_valid_i) begin
        assume (32'(install_mshr_i) < ProofMshrs && state[install_mshr_i] == MSHR_FILLING);
      end
      assume (!(fill && install_valid_i));
      assume (!(replay && install_valid_i));
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked list: records tagged with their place in it
  // ---------------------------------------------------------------------------

  logic [TagW-1:0] added_q;
  logic [TagW-1:0] taken_q;
  logic check_q;
  logic [TagW-1:0] expect_q;
  logic watch_add;
  logic watch_pop;
  logic replayed_q;

  assign watch_add = (open && free_idx == watch_q) || (append && append_mshr == watch_q);
  assign watch_pop = pop && pop_mshr == watch_q;

  // Mark each record with its place in the tracked list
  always_comb begin
    rec = req_rec_i;
    rec.ctx[TagW-1:0] = (open && free_idx == watch_q) ? '0 : added_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      added_q <= '0;
      taken_q <= '0;
      check_q <= 1'b0;
      expect_q <= '0;
      replayed_q <= 1'b0;
    end else begin
      if (open && free_idx == watch_q) begin
        added_q <= TagW'(1);
        taken_q <= '0;
      end else if (watch_add) begin
        added_q <= added_q + 1'b1;
      end
      check_q <= watch_pop;
      replayed_q <= watch_pop && replay;
      if (watch_pop) begin
        taken_q <= taken_q + 1'b1;
        expect_q <= taken_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      // Records leave the tracked list in the order they joined it
      if (check_q) begin
        assert (pop_rec.ctx[TagW-1:0] == expect_q);
      end

      // A list is popped only while it holds a record, and its MSHR frees with the last one
      if (watch_pop) begin
        assert (taken_q != added_q);
        assert ((fill ? fill_last : replay_last) == (taken_q + 1'b1 == added_q));
      end

      // A request joins only a list that is still held
      if (watch_add && !(open && free_idx == watch_q)) begin
        assert (state[watch_q] != MSHR_FREE && taken_q != added_q);
      end

      // A replayed record of the tracked list that joined behind the first one
      cover (replayed_q && check_q && expect_q != '0);
    end
  end

endmodule
