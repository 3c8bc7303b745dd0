// Scheduler dispatch, drain and priority checker

module mdn_chk_sched_parts
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic      [    BurstW-1:0]                    read_burst_i,
    input logic                                          take_dispatch_i,
    input logic      [   DieIdxW-1:0]                    take_die_i,
    input logic                                          b_valid_i,
    input op_t                                           b_i,
    input logic                                          c_valid_d_i,
    input out_info_t                                     c_info_d_i,
    input logic                                          c_valid_i,
    input out_info_t                                     c_info_i,
    input out_use_t                                      c_use_i,
    input logic                                          par_we_i,
    input logic                                          clr_busy_i,
    input logic      [   NumDies-1:0]                    busy_i,
    input logic      [   NumDies-1:0]                    failed_i,
    input logic      [   NumDies-1:0]                    rd_nonempty_i,
    input logic      [   NumDies-1:0]                    pg_nonempty_i,
    input par_wait_t [   NumDies-1:0]                    par_i,
    input logic      [   NumDies-1:0][RecordsPerDie-1:0] rec_valid_i,
    input logic                                          park_push_i,
    input logic      [    ParkIdxW:0]                    park_free_count_i,
    input logic                                          rw_push_i,
    input logic                                          rw_room_i,
    input logic                                          hrd_pop_i,
    input logic                                          ard_pop_i,
    input logic                                          rrd_pop_i,
    input logic                                          par_pop_i,
    input logic                                          erase_pop_i,
    input logic                                          pg_alloc_i,
    input logic                                          host_free_valid_i,
    input logic                                          addr_free_valid_i,
    input logic      [AddrCountW-1:0]                    addr_other_count_i,
    input logic                                          pg_free_valid_i,
    input logic      [ProgPoolIdxW:0]                    pg_np_count_i,
    input logic      [ProgPoolIdxW:0]                    pg_er_count_i
);

  // Classify the dispatch of the state stage by the queue it takes
  logic dispatch;
  logic prog_kind;
  logic take_read;
  logic take_parity;
  logic take_other;
  logic chan_kind;
  logic drain_kind;
  logic rd_queued;
  logic pg_queued;
  logic par_waiting;

  assign dispatch = b_valid_i && (b_i.op == OP_DISPATCH);
  assign prog_kind = (c_info_d_i.kind == OUT_CHAN_PG) || (c_info_d_i.kind == OUT_CHAN_ER)
      || (c_info_d_i.kind == OUT_PG_DRAIN) || (c_info_d_i.kind == OUT_ER_DRAIN);
  assign take_read = dispatch && ((c_info_d_i.kind == OUT_CHAN_RD)
      || (c_info_d_i.kind == OUT_RD_DRAIN));
  assign take_parity = dispatch && prog_kind && par_we_i;
  assign take_other = dispatch && prog_kind && !par_we_i;
  assign chan_kind = (c_info_d_i.kind == OUT_CHAN_RD) || (c_info_d_i.kind == OUT_CHAN_PG)
      || (c_info_d_i.kind == OUT_CHAN_ER);
  assign drain_kind = (c_info_d_i.kind == OUT_RD_DRAIN) || (c_info_d_i.kind == OUT_PG_DRAIN)
      || (c_info_d_i.kind == OUT_ER_DRAIN);
  assign rd_queued = rd_nonempty_i[b_i.die];
  assign pg_queued = pg_nonempty_i[b_i.die];
  assign par_waiting = |par_i[b_i.die].waiting;

  // Count reads and parity programs since the last other program or erase of each die
  logic [NumDies-1:0][BurstW-1:0] since_other_q;
  logic [NumDies-1:0]             read_since_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_other_q <= '0;
      read_since_parity_q <= '0;
    end else begin
      for (int unsigned die = 0; die < NumDies; die++) begin
        if (!pg_nonempty_i[die]) begin
          since_other_q[die] <= '0;
        end
      end
      if (take_other) begin
        since_other_q[b_i.die] <= '0;
      end else if (take_read || take_parity) begin
        since_other_q[b_i.die] <= !pg_queued ? '0 : (since_other_q[b_i.die] == '1)
            ? since_other_q[b_i.die] : since_other_q[b_i.die] + 1'b1;
      end
      if (take_parity) begin
        read_since_parity_q[b_i.die] <= 1'b0;
      end else if (take_read && par_waiting) begin
        read_since_parity_q[b_i.die] <= 1'b1;
      end
    end
  end

  // Follow each pick to the output stage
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
      state_q <= take_dispatch_i;
      state_die_q <= take_die_i;
      state_drain_q <= failed_i[take_die_i];
      out_q <= state_q;
      out_die_q <= state_die_q;
      out_drain_q <= state_drain_q;
      out_read_q <= take_read;
    end
  end

  // Dispatch of the head command
  mdn_chk_sched_pick_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q |-> dispatch && b_i.die == state_die_q && b_i.drain == state_drain_q)
  else $error("mdn sched parts: pick of die %0d did not reach the state stage", state_die_q);

  mdn_chk_sched_dispatch_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch |-> c_valid_d_i && (b_i.drain ? drain_kind : chan_kind) && busy_i[b_i.die]
                   && 32'(c_info_d_i.die) == 32'(b_i.die) && (b_i.drain == clr_busy_i))
  else
    $error(
        "mdn sched parts: dispatch of die %0d left the state stage as kind %0d",
        b_i.die,
        c_info_d_i.kind
    );

  mdn_chk_sched_dispatch_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_q |-> c_valid_i && 32'(c_info_i.die) == 32'(out_die_q)
                && (out_drain_q ? (out_read_q ? c_use_i.addr && c_use_i.recon
                                              : c_use_i.prog || c_use_i.erase)
                                : c_use_i.chan))
  else $error("mdn sched parts: dispatch of die %0d missing from the output stage", out_die_q);

  // Drain rate
  mdn_chk_sched_drain_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_q && out_drain_q |-> !busy_i[out_die_q])
  else $error("mdn sched parts: die %0d still busy two cycles after its drain", out_die_q);

  // Die priority rule
  mdn_chk_sched_one_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> $onehot(
      {take_read, take_parity, take_other}
  ) && (!take_read || rd_queued) && (!take_parity || par_waiting) && (!take_other || pg_queued))
  else $error("mdn sched parts: dispatch of die %0d took no queue or an empty one", b_i.die);

  mdn_chk_sched_other_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_other && (rd_queued || par_waiting) |-> since_other_q[b_i.die] >= read_burst_i)
  else
    $error(
        "mdn sched parts: program or erase on die %0d passed reads after %0d dispatches",
        b_i.die,
        since_other_q[b_i.die]
    );

  mdn_chk_sched_other_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_read || take_parity) && pg_queued |-> since_other_q[b_i.die] < read_burst_i)
  else
    $error(
        "mdn sched parts: program or erase on die %0d waited past %0d dispatches",
        b_i.die,
        read_burst_i
    );

  mdn_chk_sched_parity_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_read && par_waiting |-> !read_since_parity_q[b_i.die])
  else $error("mdn sched parts: second read on die %0d ahead of a waiting parity program", b_i.die);

  mdn_chk_sched_parity_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_parity && rd_queued |-> read_since_parity_q[b_i.die])
  else
    $error(
        "mdn sched parts: parity program on die %0d passed a read with none since the last", b_i.die
    );

  // Records, parked reads and the rewrite queue
  mdn_chk_sched_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i && (b_i.op == OP_PROGRAM || b_i.op == OP_PARITY || b_i.op == OP_REWRITE)
      |-> !(&rec_valid_i[b_i.die]))
  else $error("mdn sched parts: program on die %0d with both records in use", b_i.die);

  mdn_chk_sched_park_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) park_push_i |-> park_free_count_i != '0)
  else $error("mdn sched parts: address read parked with no free place");

  mdn_chk_sched_rewrite_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rw_push_i |-> rw_room_i)
  else $error("mdn sched parts: failed page pushed into a full rewrite queue");

  // Pool admission of the issue stage
  mdn_chk_sched_admission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hrd_pop_i, ard_pop_i, rrd_pop_i}
  ) && (!hrd_pop_i || host_free_valid_i) && (!(ard_pop_i || rrd_pop_i) || addr_free_valid_i) &&
      (!ard_pop_i || 32'(addr_other_count_i) < ReadAddrOtherMax) &&
      (!pg_alloc_i || (pg_free_valid_i && !(par_pop_i && erase_pop_i))) &&
      (!(pg_alloc_i && !par_pop_i) || 32'(pg_np_count_i) < ProgNonParityMax) &&
      (!erase_pop_i || 32'(pg_er_count_i) < ProgPoolEraseLimit))
  else $error("mdn sched parts: pool entry taken past its limit");

endmodule

bind mdn_sched_core mdn_chk_sched_parts u_chk_sched_parts (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .read_burst_i      (read_burst_i),
    .take_dispatch_i   (take_dispatch),
    .take_die_i        (a_op.die),
    .b_valid_i         (b_valid_q),
    .b_i               (b_q),
    .c_valid_d_i       (c_valid_d),
    .c_info_d_i        (c_info_d),
    .c_valid_i         (c_valid_q),
    .c_info_i          (c_info_q),
    .c_use_i           (c_use_o),
    .par_we_i          (par_we),
    .clr_busy_i        (clr_busy_b),
    .busy_i            (busy_q),
    .failed_i          (failed_q),
    .rd_nonempty_i     (rd_nonempty_q),
    .pg_nonempty_i     (pg_nonempty_q),
    .par_i             (par_q),
    .rec_valid_i       (rec_valid_q),
    .park_push_i       (park_push),
    .park_free_count_i (park_free_count),
    .rw_push_i         (rw_push),
    .rw_room_i         (rw_room),
    .hrd_pop_i         (hrd_pop_o),
    .ard_pop_i         (ard_pop_o),
    .rrd_pop_i         (rrd_pop_o),
    .par_pop_i         (par_pop_o),
    .erase_pop_i       (erase_pop_o),
    .pg_alloc_i        (pg_alloc),
    .host_free_valid_i (host_free_valid),
    .addr_free_valid_i (addr_free_valid),
    .addr_other_count_i(addr_other_count),
    .pg_free_valid_i   (pg_free_valid),
    .pg_np_count_i     (pg_np_count),
    .pg_er_count_i     (pg_er_count)
);
