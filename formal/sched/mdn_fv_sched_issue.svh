// Shared part of the dispatch fairness harnesses

(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic      [    NumDies-1:0]              rd_work_i,
    input logic      [    NumDies-1:0]              pg_work_i,
    input logic                                     rd_more_i,
    input logic                                     pg_more_i,
    input logic                                     declare_i,
    input logic      [    DieIdxW-1:0]              declare_die_i,
    input logic      [NumChannels-1:0]              cpl_load_i,
    input logic      [NumChannels-1:0][WayIdxW-1:0] cpl_way_i,
    input chan_cpl_t [NumChannels-1:0]              cpl_i,
    input out_use_t                                 space_i,
    input logic      [NumChannels-1:0]              chan_space_i,

    // Requests and pool state, which only lower-priority operations read
    input logic                                               hrd_valid_i,
    input rd_req_t                                            hrd_i,
    input logic                                               ard_valid_i,
    input rd_req_t                                            ard_i,
    input logic                                               rrd_valid_i,
    input rd_req_t                                            rrd_i,
    input logic                                               prog_valid_i,
    input prog_desc_t                                         prog_i,
    input logic                                               par_valid_i,
    input prog_desc_t                                         par_i,
    input logic                                               erase_valid_i,
    input erase_req_t                                         erase_i,
    input logic                                               clear_valid_i,
    input page_addr_t                                         clear_i,
    input logic       [       NumDies-1:0][RecordsPerDie-1:0] rec_valid_i,
    input logic                                               host_free_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    host_free_idx_i,
    input logic                                               addr_free_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    addr_free_idx_i,
    input logic       [    AddrCountW-1:0]                    addr_other_count_i,
    input logic                                               pg_free_valid_i,
    input logic       [  ProgPoolIdxW-1:0]                    pg_free_idx_i,
    input logic       [    ProgPoolIdxW:0]                    pg_np_count_i,
    input logic       [    ProgPoolIdxW:0]                    pg_er_count_i,
    input logic                                               park_pick_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    park_pick_rd_i,
    input logic       [       DieIdxW-1:0]                    park_pick_die_i,
    input logic       [        ParkIdxW:0]                    park_free_count_i,
    input logic                                               hold_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    hold_rd_i,
    input logic       [SectorsPerPage-1:0]                    hold_mask_i,
    input logic                                               hold_failed_i,
    input logic                                               hold_host_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    hold_host_rd_i,
    input logic                                               hold_host_refresh_i,
    input logic                                               hold_addr_valid_i,
    input logic       [  ReadPoolIdxW-1:0]                    hold_addr_rd_i,
    input logic                                               hold_addr_refresh_i,
    input logic       [SectorsPerPage-1:0]                    hold_addr_mask_i,
    input logic                                               hold_addr_recon_i,
    input logic                                               rep_prog_valid_i,
    input logic       [  ProgPoolIdxW-1:0]                    rep_prog_idx_i,
    input logic                                               rep_erase_valid_i,
    input logic       [  ProgPoolIdxW-1:0]                    rep_erase_idx_i,

    // Selection changes, which only the extended harness allows
    input logic               sample_valid_i,
    input logic [DieIdxW-1:0] sample_die_i
);

  localparam int unsigned CountW = 8;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked die once
  logic [DieIdxW-1:0] watch_die_q;

  always_ff @(posedge clk_i) begin
    watch_die_q <= watch_die_q;
  end

  always_comb begin
    assume (32'(watch_die_q) < NumDies);
  end

  // ---------------------------------------------------------------------------
  // Die flags of the core: work, busy and failed
  // ---------------------------------------------------------------------------

  logic active_q;
  logic [NumDies-1:0] rd_nonempty_q;
  logic [NumDies-1:0] pg_nonempty_q;
  logic [NumDies-1:0] busy_q;
  logic [NumDies-1:0] failed_q;
  logic [NumDies-1:0] drained_q;
  logic declared_q;
  logic b_valid_q;
  sched_op_e b_op_q;
  logic [DieIdxW-1:0] b_die_q;

  logic a_valid;
  op_t a_op;
  logic take_cpl;
  logic take_dispatch;
  logic park_pop;
  logic hold_pop;
  logic hold_host_pop;
  logic hold_addr_pop;
  logic rep_prog_pop;
  logic rep_erase_pop;
  logic hrd_pop;
  logic ard_pop;
  logic rrd_pop;
  logic prog_pop;
  logic par_pop;
  logic erase_pop;
  logic clear_pop;
  logic [NumChannels-1:0] chan_cpl_ready;
  logic [NumChannels-1:0] chan_cpl_valid;
  chan_cpl_t [NumChannels-1:0] chan_cpl;

  mdn_sched_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .hrd_valid_i       (hrd_valid_i),
      .hrd_i             (hrd_i),
      .hrd_pop_o         (hrd_pop),
      .ard_valid_i       (ard_valid_i),
      .ard_i             (ard_i),
      .ard_pop_o         (ard_pop),
      .rrd_valid_i       (rrd_valid_i),
      .rrd_i             (rrd_i),
      .rrd_pop_o         (rrd_pop),
      .prog_valid_i      (prog_valid_i),
      .prog_i            (prog_i),
      .prog_pop_o        (prog_pop),
      .par_valid_i       (par_valid_i),
      .par_i             (par_i),
      .par_pop_o         (par_pop),
      .erase_valid_i     (erase_valid_i),
      .erase_i           (erase_i),
      .erase_pop_o       (erase_pop),
      .clear_valid_i     (clear_valid_i),
      .clear_i           (clear_i),
      .clear_pop_o       (clear_pop),
      .chan_cpl_valid_i  (chan_cpl_valid),
      .chan_cpl_ready_o  (chan_cpl_ready),
      .chan_cpl_i        (chan_cpl),
      .busy_i            (busy_q),
      .failed_i          (failed_q),
      .rd_nonempty_i     (rd_nonempty_q),
      .pg_nonempty_i     (pg_nonempty_q),
      .rec_valid_i       (rec_valid_i),
      .b_valid_i         (b_valid_q),
      .b_op_i            (b_op_q),
      .b_die_i           (b_die_q),
      .host_free_valid_i (host_free_valid_i),
      .host_free_idx_i   (host_free_idx_i),
      .addr_free_valid_i (addr_free_valid_i),
      .addr_free_idx_i   (addr_free_idx_i),
      .addr_other_count_i(addr_other_count_i),
      .pg_free_valid_i   (pg_free_valid_i),
      .pg_free_idx_i     (pg_free_idx_i),
      .pg_np_count_i     (pg_np_count_i),
      .pg_er_count_i     (pg_er_count_i),
      .park_pick_valid_i (park_pick_valid_i),
      .park_pick_rd_i    (park_pick_rd_i),
      .park_pick_die_i   (park_pick_die_i),
      .park_free_count_i (park_free_count_i),
      .hold_valid_i      (hold_valid_i),
      .hold_rd_i         (hold_rd_i),
      .hold_mask_i       (hold_mask_i),
      .hold_failed_i     (hold_failed_i),
      .hold_host_valid_i (hold_host_valid_i),
      .hold_host_rd_i    (hold_host_rd_i),
      .hold_host_refresh_i(hold_host_refresh_i),
      .hold_addr_valid_i (hold_addr_valid_i),
      .hold_addr_rd_i    (hold_addr_rd_i),
      .hold_addr_refresh_i(hold_addr_refresh_i),
      .hold_addr_mask_i  (hold_addr_mask_i),
      .hold_addr_recon_i (hold_addr_recon_i),
      .rep_prog_valid_i  (rep_prog_valid_i),
      .rep_prog_idx_i    (rep_prog_idx_i),
      .rep_erase_valid_i (rep_erase_valid_i),
      .rep_erase_idx_i   (rep_erase_idx_i),
      .space_i           (space_i),
      .chan_space_i      (chan_space_i),
      .sample_valid_i    (sample_valid_i),
      .sample_die_i      (sample_die_i),
      .a_valid_o         (a_valid),
      .a_op_o            (a_op),
      .take_cpl_o        (take_cpl),
      .take_dispatch_o   (take_dispatch),
      .park_pop_o        (park_pop),
      .hold_pop_o        (hold_pop),
      .hold_host_pop_o   (hold_host_pop),
      .hold_addr_pop_o   (hold_addr_pop),
      .rep_prog_pop_o    (rep_prog_pop),
      .rep_erase_pop_o   (rep_erase_pop)
  );

  // Queue work on any die. A die keeps work until a dispatch, which may leave more behind it.
  // A die is busy from its dispatch until its completion is taken, or for the one cycle of a
  // drain. One die fails, once, at a time the solver picks.
  logic [DieIdxW-1:0] cpl_die;

  assign cpl_die = DieIdxW'(32'(a_op.way) * NumChannels + 32'(a_op.chan));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      rd_nonempty_q <= '0;
      pg_nonempty_q <= '0;
      busy_q        <= '0;
      failed_q      <= '0;
      drained_q     <= '0;
      declared_q    <= 1'b0;
      b_valid_q     <= 1'b0;
      b_op_q        <= OP_NONE;
      b_die_q       <= '0;
    end else begin
      active_q      <= 1'b1;
      b_valid_q     <= a_valid;
      b_op_q        <= a_op.op;
      b_die_q       <= a_op.die;
      rd_nonempty_q <= rd_nonempty_q | rd_work_i;
      pg_nonempty_q <= pg_nonempty_q | pg_work_i;
      busy_q        <= busy_q & ~drained_q;
      drained_q     <= '0;
      if (declare_i && !declared_q) begin
        declared_q <= 1'b1;
        failed_q[declare_die_i] <= 1'b1;
      end
      if (take_dispatch) begin
        busy_q[a_op.die] <= 1'b1;
        drained_q[a_op.die] <= a_op.drain;
        rd_nonempty_q[a_op.die] <= rd_work_i[a_op.die] || rd_more_i;
        pg_nonempty_q[a_op.die] <= pg_work_i[a_op.die] || pg_more_i;
      end
      if (take_cpl && a_op.op == OP_COMPLETE) begin
        busy_q[cpl_die] <= 1'b0;
      end
    end
  end

  // Rewrites and selection changes. A rewrite sends again a program that failed, so it follows
  // a completion on its die, and every completion is counted as allowing one rewrite, which is
  // more than the core allows. Selection changes come at least SelectGap cycles apart, and an
  // APB write takes two cycles. The plain harness leaves both out.
  logic [NumDies-1:0][CountW-1:0] rewrites_q;
  logic [CountW-1:0] since_select_q;
  logic [DieIdxW-1:0] rewrite_die;

  assign rewrite_die = DieIdxW'(prog_i.addr.die);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrites_q     <= '0;
      since_select_q <= '1;
    end else begin
      if (sample_valid_i) begin
        since_select_q <= '0;
      end else if (since_select_q != '1) begin
        since_select_q <= since_select_q + 1'b1;
      end
      for (int unsigned die = 0; die < NumDies; die++) begin
        if (a_valid && a_op.op == OP_REWRITE && a_op.die == DieIdxW'(die)) begin
          rewrites_q[die] <= rewrites_q[die] - 1'b1;
        end else if (take_cpl && a_op.op == OP_COMPLETE && cpl_die == DieIdxW'(die)
                     && rewrites_q[die] != '1) begin
          rewrites_q[die] <= rewrites_q[die] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      if (Extended) begin
        if (prog_valid_i && prog_i.rewrite) begin
          assume (32'(rewrite_die) < NumDies && rewrites_q[rewrite_die] != '0);
        end
        assume (!sample_valid_i || since_select_q >= CountW'(SelectGap - 1));
        assume (32'(sample_die_i) < NumDies);
      end else begin
        assume (!(prog_valid_i && prog_i.rewrite));
        assume (!sample_valid_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel completions: one per dispatched command, held until taken
  // ---------------------------------------------------------------------------

  logic [NumChannels-1:0] cpl_valid_q;
  logic [NumChannels-1:0][WayIdxW-1:0] cpl_way_q;
  chan_cpl_t [NumChannels-1:0] cpl_q;
  logic [NumDies-1:0] sent_q;

  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      chan_cpl_valid[ch] = cpl_valid_q[ch];
      chan_cpl[ch] = cpl_q[ch];
      chan_cpl[ch].way = WayW'(cpl_way_q[ch]);
      if (cpl_load_i[ch] && !cpl_valid_q[ch]) begin
        assume (busy_q[cpl_way_i[ch]*NumChannels+ch] && !sent_q[cpl_way_i[ch]*NumChannels+ch]
                && !drained_q[cpl_way_i[ch]*NumChannels+ch]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= '0;
      cpl_way_q   <= '0;
      cpl_q       <= '0;
      sent_q      <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NumChannels; ch++) begin
        if (cpl_load_i[ch] && !cpl_valid_q[ch]) begin
          cpl_valid_q[ch]                      <= 1'b1;
          cpl_way_q[ch]                        <= cpl_way_i[ch];
          cpl_q[ch]                            <= cpl_i[ch];
          sent_q[cpl_way_i[ch]*NumChannels+ch] <= 1'b1;
        end else if (chan_cpl_ready[ch]) begin
          cpl_valid_q[ch] <= 1'b0;
        end
      end
      if (take_dispatch) begin
        sent_q[a_op.die] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------

  // The tracked die is ready as the scheduler guide defines it: it has work, is not busy, and
  // its channel queue has room (the drain outputs have room if it has failed)
  logic watch_ready;
  logic [CountW-1:0] wait_q;

  assign watch_ready = active_q && (rd_nonempty_q[watch_die_q] || pg_nonempty_q[watch_die_q])
      && !busy_q[watch_die_q]
      && (failed_q[watch_die_q] ? (space_i.addr && space_i.prog && space_i.erase)
                                : chan_space_i[watch_die_q%NumChannels]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!watch_ready || (take_dispatch && a_op.die == watch_die_q)) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (!first_q) begin
      // A die that stays ready is dispatched, or drained, within the bound
      assert (wait_q <= CountW'(Bound));

      // Only a busy die completes, and no die is dispatched twice
      if (take_dispatch) begin
        assert (!busy_q[a_op.die]);
        assert (a_op.drain == failed_q[a_op.die]);
      end
    end
  end

endmodule
