// Dispatch and drain proof harness

module mdn_fv_sched_dispatch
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

  // ---------------------------------------------------------------------------
  // Picks followed through the state and output stages
  // ---------------------------------------------------------------------------

  logic               pick;
  logic [DieIdxW-1:0] pick_die;

  assign pick = u_env.u_core.take_dispatch;
  assign pick_die = u_env.u_core.a_op.die;

  logic               state_q;
  logic [DieIdxW-1:0] state_die_q;
  logic               state_drain_q;
  logic               out_q;
  logic [DieIdxW-1:0] out_die_q;
  logic               out_drain_q;
  logic               out_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= 1'b0;
      state_die_q <= '0;
      state_drain_q <= 1'b0;
      out_q <= 1'b0;
      out_die_q <= '0;
      out_drain_q <= 1'b0;
      out_read_q <= 1'b0;
    end else begin
      state_q <= pick;
      state_die_q <= pick_die;
      state_drain_q <= u_env.u_core.failed_q[pick_die];
      out_q <= state_q;
      out_die_q <= state_die_q;
      out_drain_q <= state_drain_q;
      out_read_q <= u_env.take_read;
    end
  end

  // Command kinds of the two stages
  out_kind_e state_kind;
  out_kind_e out_kind;
  logic      state_chan_kind;
  logic      state_drain_kind;
  logic      state_read_kind;

  assign state_kind = u_env.u_core.c_info_d.kind;
  assign out_kind = u_env.u_core.c_info_q.kind;
  assign state_chan_kind = (state_kind == OUT_CHAN_RD) || (state_kind == OUT_CHAN_PG)
      || (state_kind == OUT_CHAN_ER);
  assign state_drain_kind = (state_kind == OUT_RD_DRAIN) || (state_kind == OUT_PG_DRAIN)
      || (state_kind == OUT_ER_DRAIN);
  assign state_read_kind = (state_kind == OUT_CHAN_RD) || (state_kind == OUT_RD_DRAIN);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      // A pick reaches the state stage in the next cycle, drained exactly if its die had failed
      if (state_q) begin
        assert (u_env.dispatch && u_env.dispatch_die == state_die_q);
        assert (u_env.dispatch_drain == state_drain_q);
      end

      // The state stage takes the head of one queue and sends it to the die's channel, or
      // drains it
      if (u_env.dispatch) begin
        assert (u_env.u_core.c_valid_d);
        assert (u_env.dispatch_drain ? state_drain_kind : state_chan_kind);
        assert (state_read_kind == u_env.take_read);
        assert (32'(u_env.u_core.c_info_d.die) == 32'(u_env.dispatch_die));
        assert (32'(u_env.u_core.c_info_d.chan) == 32'(u_env.dispatch_die) % NumChannels);
        assert (32'(u_env.u_core.c_info_d.way) == 32'(u_env.dispatch_die) / NumChannels);
        assert (u_env.u_core.busy_q[u_env.dispatch_die]);
        assert (u_env.dispatch_drain == u_env.u_core.clr_busy_b);
      end

      // The output stage holds it in the cycle after, and pushes it into its queue
      if (out_q) begin
        assert (u_env.c_valid);
        assert (32'(u_env.u_core.c_info_q.die) == 32'(out_die_q));
        if (out_drain_q) begin
          assert (out_read_q ? (out_kind == OUT_RD_DRAIN && u_env.c_use.addr && u_env.c_use.recon)
                             : (out_kind == OUT_PG_DRAIN && u_env.c_use.prog)
                               || (out_kind == OUT_ER_DRAIN && u_env.c_use.erase));
          // A drained die is free again two cycles after its pick
          assert (!u_env.u_core.busy_q[out_die_q]);
        end else begin
          assert (out_read_q ? out_kind == OUT_CHAN_RD
                             : out_kind == OUT_CHAN_PG || out_kind == OUT_CHAN_ER);
          assert (u_env.c_use.chan);
          // A die sent to its channel stays busy until its completion is taken
          assert (u_env.u_core.busy_q[out_die_q]);
        end
      end
    end
  end

  // A program takes a record only while its die has one free, and a parked read and a failed
  // page find room
  logic               b_takes_record;
  logic [DieIdxW-1:0] b_die;

  assign b_die = u_env.u_core.b_q.die;
  assign b_takes_record = u_env.u_core.b_valid_q && (u_env.u_core.b_q.op == OP_PROGRAM
      || u_env.u_core.b_q.op == OP_PARITY || u_env.u_core.b_q.op == OP_REWRITE);

  always_comb begin
    if (!first_q) begin
      if (b_takes_record) begin
        assert (!(&u_env.u_core.rec_valid_q[b_die]));
      end
      if (u_env.u_core.park_push) begin
        assert (u_env.u_core.park_free_count != '0);
      end
      if (u_env.u_core.rw_push) begin
        assert (u_env.u_core.rw_room);
      end

      // The issue stage allocates pool entries only from free ones and below the pool limits,
      // which the pool proof assumes
      assert (32'(u_env.hrd_pop) + 32'(u_env.ard_pop) + 32'(u_env.rrd_pop) <= 1);
      if (u_env.hrd_pop) begin
        assert (u_env.u_core.host_free_valid);
      end
      if (u_env.ard_pop || u_env.rrd_pop) begin
        assert (u_env.u_core.addr_free_valid);
      end
      if (u_env.ard_pop) begin
        assert (32'(u_env.u_core.addr_other_count) < ReadAddrOtherMax);
      end
      if (u_env.u_core.pg_alloc) begin
        assert (u_env.u_core.pg_free_valid && !(u_env.par_pop && u_env.erase_pop));
      end
      if (u_env.u_core.pg_alloc && !u_env.par_pop) begin
        assert (32'(u_env.u_core.pg_np_count) < ProgNonParityMax);
      end
      if (u_env.erase_pop) begin
        assert (32'(u_env.u_core.pg_er_count) < ProgPoolEraseLimit);
      end
      if (u_env.u_core.hold_pop) begin
        assert (u_env.u_core.hold_valid);
      end
      if (u_env.u_core.park_pop) begin
        assert (u_env.u_core.park_pick_valid);
      end
    end
  end

  // Reach a channel command and a drain of each queue
  always_comb begin
    if (!first_q) begin
      cover (out_q && !out_drain_q && out_read_q);
      cover (out_q && !out_drain_q && !out_read_q);
      cover (out_q && out_drain_q && out_read_q);
      cover (out_q && out_drain_q && !out_read_q && u_env.u_core.rd_nonempty_q[out_die_q]);
    end
  end

endmodule
