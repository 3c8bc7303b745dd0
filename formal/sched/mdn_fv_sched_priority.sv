// Die priority rule proof harness

module mdn_fv_sched_priority
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  mdn_fv_sched_env u_env (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Pick the tracked die once
  logic [DieIdxW-1:0] watch_die_q;

  always_ff @(posedge clk_i) begin
    watch_die_q <= watch_die_q;
  end

  always_comb begin
    assume (32'(watch_die_q) < NumDies);
  end

  // ---------------------------------------------------------------------------
  // Dispatches of the tracked die
  // ---------------------------------------------------------------------------

  logic              here;
  logic              rd_queued;
  logic              pg_queued;
  logic              par_waiting;
  logic [BurstW-1:0] read_burst;

  assign here = u_env.dispatch && (u_env.dispatch_die == watch_die_q);
  assign rd_queued = u_env.u_core.rd_nonempty_q[watch_die_q];
  assign pg_queued = u_env.u_core.pg_nonempty_q[watch_die_q];
  assign par_waiting = |u_env.u_core.par_q[watch_die_q].waiting;
  assign read_burst = u_env.read_burst_q;

  // Count read and parity dispatches since the die's last other program or erase, or since
  // one was first queued, and note a read dispatched while a parity program waits
  logic [BurstW-1:0] since_other_q;
  logic              read_since_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_other_q <= '0;
      read_since_parity_q <= 1'b0;
    end else begin
      if (here && u_env.take_other) begin
        since_other_q <= '0;
      end else if (here && (u_env.take_read || u_env.take_parity)) begin
        since_other_q <= !pg_queued ? '0 : (since_other_q == '1) ? since_other_q
            : since_other_q + 1'b1;
      end else if (!pg_queued) begin
        since_other_q <= '0;
      end
      if (here && u_env.take_parity) begin
        read_since_parity_q <= 1'b0;
      end else if (here && u_env.take_read && par_waiting) begin
        read_since_parity_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic              burst_pending;
  logic [BurstW-1:0] burst_now;

  assign burst_pending = u_env.u_core.burst_wr_q && (u_env.u_core.burst_wr_die_q == watch_die_q);
  assign burst_now = burst_pending ? u_env.u_core.burst_wr_data_q
      : u_env.u_core.burst_q[watch_die_q];

  always_comb begin
    if (!first_q) begin
      if (here) begin
        // Each dispatch takes one queue, and never an empty one
        assert (2'(u_env.take_read) + 2'(u_env.take_parity) + 2'(u_env.take_other) == 2'd1);
        assert (!u_env.take_read || rd_queued);
        assert (!u_env.take_parity || par_waiting);
        assert (!u_env.take_other || pg_queued);

        // Other programs and erases pass waiting reads and parity programs only once due
        if (u_env.take_other && (rd_queued || par_waiting)) begin
          assert (since_other_q >= read_burst);
        end

        // A queued other program or erase waits for at most read_burst reads and parity programs
        if ((u_env.take_read || u_env.take_parity) && pg_queued) begin
          assert (since_other_q < read_burst);
        end

        // A waiting parity program goes after at most one read
        if (u_env.take_read && par_waiting) begin
          assert (!read_since_parity_q);
        end

        // A parity program passes a queued read only after a read since the last parity program
        if (u_env.take_parity && rd_queued) begin
          assert (read_since_parity_q);
        end
      end

      // Supporting invariants: the burst count and the read flag of the parity programs
      assert (burst_now == since_other_q);
      assert (u_env.u_core.par_q[watch_die_q].read_passed == read_since_parity_q);
    end
  end

  // Reach the cases that the rule is about
  always_comb begin
    if (!first_q) begin
      cover (here && u_env.take_other && rd_queued && read_burst == 8'd2);
      cover (here && u_env.take_parity && rd_queued);
      cover (here && u_env.take_read && par_waiting && pg_queued && since_other_q == 8'd1
             && read_burst == 8'd2);
      cover (here && u_env.take_other && par_waiting && u_env.dispatch_drain);
    end
  end

endmodule
