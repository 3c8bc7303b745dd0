// Scheduler operation issue

`include "mdn_assert.svh"

module mdn_sched_issue
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Requests at the head of their input queues
    input  logic       hrd_valid_i,
    input  rd_req_t    hrd_i,
    output logic       hrd_pop_o,
    input  logic       ard_valid_i,
    input  rd_req_t    ard_i,
    output logic       ard_pop_o,
    input  logic       rrd_valid_i,
    input  rd_req_t    rrd_i,
    output logic       rrd_pop_o,
    input  logic       prog_valid_i,
    input  prog_desc_t prog_i,
    output logic       prog_pop_o,
    input  logic       par_valid_i,
    input  prog_desc_t par_i,
    output logic       par_pop_o,
    input  logic       erase_valid_i,
    input  erase_req_t erase_i,
    output logic       erase_pop_o,
    input  logic       clear_valid_i,
    input  page_addr_t clear_i,
    output logic       clear_pop_o,

    // Channel completions
    input  logic      [NumChannels-1:0] chan_cpl_valid_i,
    output logic      [NumChannels-1:0] chan_cpl_ready_o,
    input  chan_cpl_t [NumChannels-1:0] chan_cpl_i,

    // Die flags and the operation in the state stage
    input logic      [NumDies-1:0]                    busy_i,
    input logic      [NumDies-1:0]                    failed_i,
    input logic      [NumDies-1:0]                    rd_nonempty_i,
    input logic      [NumDies-1:0]                    pg_nonempty_i,
    input logic      [NumDies-1:0][RecordsPerDie-1:0] rec_valid_i,
    input logic                                       b_valid_i,
    input sched_op_e                                  b_op_i,
    input logic      [DieIdxW-1:0]                    b_die_i,

    // Pool room
    input logic                    host_free_valid_i,
    input logic [ReadPoolIdxW-1:0] host_free_idx_i,
    input logic                    addr_free_valid_i,
    input logic [ReadPoolIdxW-1:0] addr_free_idx_i,
    input logic [  AddrCountW-1:0] addr_other_count_i,
    input logic                    pg_free_valid_i,
    input logic [ProgPoolIdxW-1:0] pg_free_idx_i,
    input logic [  ProgPoolIdxW:0] pg_np_count_i,
    input logic [  ProgPoolIdxW:0] pg_er_count_i,
    input logic                    park_pick_valid_i,
    input logic [ReadPoolIdxW-1:0] park_pick_rd_i,
    input logic [     DieIdxW-1:0] park_pick_die_i,
    input logic [      ParkIdxW:0] park_free_count_i,

    // Head of the reads held for reconstruction
    input logic                      hold_valid_i,
    input logic [  ReadPoolIdxW-1:0] hold_rd_i,
    input logic [SectorsPerPage-1:0] hold_mask_i,
    input logic                      hold_failed_i,

    // Heads of the reads that owe their completion, host and address entries
    input logic                      hold_host_valid_i,
    input logic [  ReadPoolIdxW-1:0] hold_host_rd_i,
    input logic                      hold_host_refresh_i,
    input logic                      hold_addr_valid_i,
    input logic [  ReadPoolIdxW-1:0] hold_addr_rd_i,
    input logic                      hold_addr_refresh_i,
    input logic [SectorsPerPage-1:0] hold_addr_mask_i,
    input logic                      hold_addr_recon_i,

    // Heads of the owed program and erase reports
    input logic                    rep_prog_valid_i,
    input logic [ProgPoolIdxW-1:0] rep_prog_idx_i,
    input logic                    rep_erase_valid_i,
    input logic [ProgPoolIdxW-1:0] rep_erase_idx_i,

    // Output queue room
    input out_use_t                   space_i,
    input logic     [NumChannels-1:0] chan_space_i,

    // Die whose failure count is read for the registers
    input logic               sample_valid_i,
    input logic [DieIdxW-1:0] sample_die_i,

    // Issued operation
    output logic a_valid_o,
    output op_t  a_op_o,
    output logic take_cpl_o,
    output logic take_dispatch_o,
    output logic park_pop_o,
    output logic hold_pop_o,
    output logic hold_host_pop_o,
    output logic hold_addr_pop_o,
    output logic rep_prog_pop_o,
    output logic rep_erase_pop_o
);

  // A program completion pushes its report only while none is owed, and an owed report is sent
  // only while one is, so the two never need the report queue in the same cycle
  localparam out_use_t CplUse = '{
      host: 1'b1,
      addr: 1'b1,
      recon: 1'b1,
      prog: 1'b0,
      erase: 1'b1,
      refresh: 1'b1,
      chan: 1'b0
  };
  // A completion or a drain reserves the queues it may push but waits for none of them,
  // because an output that finds no room is kept in the read or program pool entry
  localparam out_use_t DrainUse = '{
      host: 1'b0,
      addr: 1'b1,
      recon: 1'b1,
      prog: 1'b1,
      erase: 1'b1,
      refresh: 1'b0,
      chan: 1'b0
  };
  localparam out_use_t HostUse = '{
      host: 1'b1,
      addr: 1'b0,
      recon: 1'b0,
      prog: 1'b0,
      erase: 1'b0,
      refresh: 1'b0,
      chan: 1'b0
  };
  localparam out_use_t ReconUse = '{
      host: 1'b0,
      addr: 1'b0,
      recon: 1'b1,
      prog: 1'b0,
      erase: 1'b0,
      refresh: 1'b0,
      chan: 1'b0
  };
  localparam out_use_t ProgUse = '{
      host: 1'b0,
      addr: 1'b0,
      recon: 1'b0,
      prog: 1'b1,
      erase: 1'b0,
      refresh: 1'b0,
      chan: 1'b0
  };
  localparam out_use_t EraseUse = '{
      host: 1'b0,
      addr: 1'b0,
      recon: 1'b0,
      prog: 1'b0,
      erase: 1'b1,
      refresh: 1'b0,
      chan: 1'b0
  };
  localparam out_use_t ChanUse = '{
      host: 1'b0,
      addr: 1'b0,
      recon: 1'b0,
      prog: 1'b0,
      erase: 1'b0,
      refresh: 1'b0,
      chan: 1'b1
  };

  logic                                        pick_valid;
  logic      [ DieIdxW-1:0]                    pick_die;
  logic      [ChanIdxW-1:0]                    pick_chan;
  logic      [ WayIdxW-1:0]                    pick_way;
  logic                                        cpl_pick_valid;
  logic      [ChanIdxW-1:0]                    cpl_pick_chan;
  logic      [ NumDies-1:0]                    die_ready;
  logic      [                 2:0]            held_ok;
  logic      [                 1:0]            held_class;
  logic      [                 1:0]            held_turn_q;
  out_use_t                                    host_cpl_use;
  out_use_t                                    addr_cpl_use;
  logic                                        addr_room;
  logic                                        park_room;
  logic                                        cpl_way_ok;
  logic      [ DieIdxW-1:0]                    cpl_die;
  logic                                        b_parks;
  logic                                        b_takes;
  logic                                        par_room;
  logic                                        prog_room;
  logic      [ DieIdxW-1:0]                    par_die;
  logic      [ DieIdxW-1:0]                    prog_die;
  logic                                        bubble;
  logic                                        after_dispatch;
  chan_cpl_t                                   cpl_pick;
  logic      [ DieSpan-1:0]                    busy_span;
  logic      [ DieSpan-1:0]                    failed_span;
  logic      [ DieSpan-1:0][RecordsPerDie-1:0] rec_valid_span;

  // Keep address entries for reconstruction reads, which every held read waits for
  assign addr_room   = addr_free_valid_i && (addr_other_count_i < AddrCountW'(ReadAddrOtherMax));

  assign park_room   = park_free_count_i > (b_parks ? 1 : 0);

  // Dies with work that are neither busy nor blocked by their channel queue. A drain waits
  // for no output queue.
  always_comb begin
    for (int unsigned die = 0; die < NumDies; die++) begin
      die_ready[die] = active_i && (rd_nonempty_i[die] || pg_nonempty_i[die]) && !busy_i[die]
          && (failed_i[die] || chan_space_i[die%NumChannels]);
    end
  end

  // Queues a held completion pushes
  always_comb begin
    host_cpl_use = '0;
    host_cpl_use.host = 1'b1;
    host_cpl_use.refresh = hold_host_refresh_i;
    addr_cpl_use = '0;
    addr_cpl_use.addr = 1'b1;
    addr_cpl_use.refresh = hold_addr_refresh_i;
  end

  // Held reads that can leave now: reconstruction, host completion, address completion. They
  // take turns, because each head is picked again only a cycle after it leaves.
  assign held_ok[0] = hold_valid_i && space_i.recon;
  assign held_ok[1] = hold_host_valid_i && space_i.host && (!hold_host_refresh_i || space_i.refresh);
  assign held_ok[2] = hold_addr_valid_i && space_i.addr && (!hold_addr_refresh_i || space_i.refresh);

  always_comb begin
    unique case (held_turn_q)
      2'd1: held_class = held_ok[1] ? 2'd1 : held_ok[2] ? 2'd2 : 2'd0;
      2'd2: held_class = held_ok[2] ? 2'd2 : held_ok[0] ? 2'd0 : 2'd1;
      default: held_class = held_ok[0] ? 2'd0 : held_ok[1] ? 2'd1 : 2'd2;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_turn_q <= '0;
    end else if (hold_pop_o || hold_host_pop_o || hold_addr_pop_o) begin
      held_turn_q <= (held_class == 2'd2) ? 2'd0 : held_class + 1'b1;
    end
  end

  mdn_sched_pick u_pick (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ready_i         (die_ready),
      .issue_i         (take_dispatch_o),
      .pick_valid_o    (pick_valid),
      .pick_die_o      (pick_die),
      .pick_chan_o     (pick_chan),
      .pick_way_o      (pick_way),
      .cpl_valid_i     (chan_cpl_valid_i & {NumChannels{active_i}}),
      .cpl_i           (chan_cpl_i),
      .cpl_take_i      (take_cpl_o),
      .cpl_pick_valid_o(cpl_pick_valid),
      .cpl_pick_chan_o (cpl_pick_chan),
      .cpl_pick_o      (cpl_pick)
  );

  assign b_parks = b_valid_i && (b_op_i == OP_ADDR_RD);

  // The rewrite writes its pool word back in the next cycle, which needs the port
  assign bubble = b_valid_i && (b_op_i == OP_REWRITE);

  // A dispatch writes its die state a cycle late, so only another dispatch, which
  // writes late as well, may follow it
  assign after_dispatch = b_valid_i && (b_op_i == OP_DISPATCH);

  // Free record slots of a die, less the one the state stage may be taking
  function automatic logic rec_room(logic [RecordsPerDie-1:0] rec_valid, logic b_takes_here);
    return !(&rec_valid) && !(b_takes_here && (|rec_valid));
  endfunction

  assign b_takes = b_valid_i && (b_op_i == OP_PARITY || b_op_i == OP_PROGRAM
                                 || b_op_i == OP_REWRITE);

  // Pad the per-die and per-channel vectors to a power of two, so that no index passes their end
  assign busy_span = DieSpan'(busy_i);
  assign failed_span = DieSpan'(failed_i);
  assign rec_valid_span = (DieSpan * RecordsPerDie)'(rec_valid_i);

  assign par_room = rec_room(rec_valid_span[par_die], b_takes && (b_die_i == par_die));
  assign prog_room = rec_room(rec_valid_span[prog_die], b_takes && (b_die_i == prog_die));
  assign par_die = DieIdxW'(par_i.addr.die);
  assign prog_die = DieIdxW'(prog_i.addr.die);

  assign cpl_die = DieIdxW'(32'(cpl_pick.way) * NumChannels + 32'(cpl_pick_chan));
  assign cpl_way_ok = (32'(cpl_pick.way) < WaysPerChannel);

  // Choose one operation, completions first
  always_comb begin
    a_op_o = '0;
    a_valid_o = 1'b0;
    take_cpl_o = 1'b0;
    take_dispatch_o = 1'b0;
    park_pop_o = 1'b0;
    hold_pop_o = 1'b0;
    hold_host_pop_o = 1'b0;
    hold_addr_pop_o = 1'b0;
    rep_prog_pop_o = 1'b0;
    rep_erase_pop_o = 1'b0;
    hrd_pop_o = 1'b0;
    ard_pop_o = 1'b0;
    rrd_pop_o = 1'b0;
    prog_pop_o = 1'b0;
    par_pop_o = 1'b0;
    erase_pop_o = 1'b0;
    clear_pop_o = 1'b0;
    a_op_o.op = OP_NONE;
    a_op_o.rd = hrd_i;
    a_op_o.prog = prog_i;

    if (sample_valid_i) begin
      // A new selection reads its die at once, because the register read may
      // follow in the next cycle
      a_valid_o  = 1'b1;
      a_op_o.op  = OP_SAMPLE;
      a_op_o.die = sample_die_i;
    end else if (!active_i || bubble) begin
      a_valid_o = 1'b0;
    end else if (!after_dispatch && cpl_pick_valid && (!cpl_way_ok || !busy_span[cpl_die])) begin
      a_valid_o   = 1'b1;
      take_cpl_o  = 1'b1;
      a_op_o.op   = OP_SPURIOUS;
      a_op_o.chan = cpl_pick_chan;
      a_op_o.way  = cpl_pick.way;
      a_op_o.die  = cpl_die;
    end else if (!after_dispatch && cpl_pick_valid) begin
      a_valid_o = 1'b1;
      take_cpl_o = 1'b1;
      a_op_o.op = OP_COMPLETE;
      a_op_o.chan = cpl_pick_chan;
      a_op_o.way = cpl_pick.way;
      a_op_o.die = cpl_die;
      a_op_o.status = cpl_pick.status;
      a_op_o.uncorr_mask = cpl_pick.uncorr_mask;
      a_op_o.use_out = CplUse;
    end else if (pick_valid) begin
      a_valid_o = 1'b1;
      take_dispatch_o = 1'b1;
      a_op_o.op = OP_DISPATCH;
      a_op_o.die = pick_die;
      a_op_o.chan = pick_chan;
      a_op_o.way = WayW'(pick_way);
      a_op_o.drain = failed_span[pick_die];
      a_op_o.use_out = failed_span[pick_die] ? DrainUse : ChanUse;
    end else if (after_dispatch) begin
      a_valid_o = 1'b0;
    end else if (clear_valid_i) begin
      a_valid_o = 1'b1;
      clear_pop_o = 1'b1;
      a_op_o.op = OP_FAIL_CLEAR;
      a_op_o.prog.addr = clear_i;
    end else if (rep_prog_valid_i && space_i.prog) begin
      a_valid_o = 1'b1;
      rep_prog_pop_o = 1'b1;
      a_op_o.op = OP_REPORT;
      a_op_o.pg_idx = rep_prog_idx_i;
      a_op_o.use_out = ProgUse;
    end else if (rep_erase_valid_i && space_i.erase) begin
      a_valid_o = 1'b1;
      rep_erase_pop_o = 1'b1;
      a_op_o.op = OP_REPORT;
      a_op_o.pg_idx = rep_erase_idx_i;
      a_op_o.use_out = EraseUse;
    end else if (park_pick_valid_i) begin
      a_valid_o = 1'b1;
      park_pop_o = 1'b1;
      a_op_o.op = OP_REQUEUE;
      a_op_o.die = park_pick_die_i;
      a_op_o.rd_idx = park_pick_rd_i;
    end else if (held_ok != '0) begin
      a_valid_o = 1'b1;
      unique case (held_class)
        2'd1: begin
          // The completion of a good host read, with its refresh flag
          hold_host_pop_o = 1'b1;
          a_op_o.op = OP_HELD_CPL;
          a_op_o.rd_idx = hold_host_rd_i;
          a_op_o.status = hold_host_refresh_i ? CST_CORR_HIGH : CST_OK;
          a_op_o.use_out = host_cpl_use;
        end
        2'd2: begin
          // The completion of an address read, and whether its requests remain
          hold_addr_pop_o = 1'b1;
          a_op_o.op = OP_HELD_CPL;
          a_op_o.rd_idx = hold_addr_rd_i;
          a_op_o.uncorr_mask = hold_addr_mask_i;
          a_op_o.status = hold_addr_refresh_i ? CST_CORR_HIGH : CST_OK;
          a_op_o.drain = hold_addr_recon_i;
          a_op_o.use_out = addr_cpl_use;
        end
        default: begin
          hold_pop_o = 1'b1;
          a_op_o.op = OP_RECON;
          a_op_o.rd_idx = hold_rd_i;
          a_op_o.uncorr_mask = hold_mask_i;
          a_op_o.drain = hold_failed_i;
          a_op_o.use_out = ReconUse;
        end
      endcase
    end else if (par_valid_i && pg_free_valid_i && par_room) begin
      a_valid_o = 1'b1;
      par_pop_o = 1'b1;
      a_op_o.op = OP_PARITY;
      a_op_o.die = DieIdxW'(par_i.addr.die);
      a_op_o.pg_idx = pg_free_idx_i;
      a_op_o.prog = par_i;
    end else if (rrd_valid_i && addr_free_valid_i && park_room) begin
      a_valid_o = 1'b1;
      rrd_pop_o = 1'b1;
      a_op_o.op = OP_ADDR_RD;
      a_op_o.die = DieIdxW'(rrd_i.addr.die);
      a_op_o.rd_idx = addr_free_idx_i;
      a_op_o.rd = rrd_i;
    end else if (hrd_valid_i && host_free_valid_i && space_i.host) begin
      a_valid_o = 1'b1;
      hrd_pop_o = 1'b1;
      a_op_o.op = OP_HOST_RD;
      a_op_o.die = DieIdxW'(hrd_i.addr.die);
      a_op_o.rd_idx = host_free_idx_i;
      a_op_o.use_out = HostUse;
    end else if (ard_valid_i && addr_room && park_room) begin
      a_valid_o = 1'b1;
      ard_pop_o = 1'b1;
      a_op_o.op = OP_ADDR_RD;
      a_op_o.die = DieIdxW'(ard_i.addr.die);
      a_op_o.rd_idx = addr_free_idx_i;
      a_op_o.rd = ard_i;
    end else if (prog_valid_i && prog_i.rewrite && prog_room) begin
      a_valid_o = 1'b1;
      prog_pop_o = 1'b1;
      a_op_o.op = OP_REWRITE;
      a_op_o.die = DieIdxW'(prog_i.addr.die);
      a_op_o.pg_idx = prog_i.pool_idx;
    end else if (prog_valid_i && !prog_i.rewrite && pg_free_valid_i
                 && (pg_np_count_i < (ProgPoolIdxW + 1)'(ProgNonParityMax))
                 && prog_room) begin
      a_valid_o = 1'b1;
      prog_pop_o = 1'b1;
      a_op_o.op = OP_PROGRAM;
      a_op_o.die = DieIdxW'(prog_i.addr.die);
      a_op_o.pg_idx = pg_free_idx_i;
    end else if (erase_valid_i && pg_free_valid_i
                 && (pg_np_count_i < (ProgPoolIdxW + 1)'(ProgNonParityMax))
                 && (pg_er_count_i < (ProgPoolIdxW + 1)'(ProgPoolEraseLimit))) begin
      a_valid_o = 1'b1;
      erase_pop_o = 1'b1;
      a_op_o.op = OP_ERASE;
      a_op_o.die = DieIdxW'(erase_i.die);
      a_op_o.pg_idx = pg_free_idx_i;
      a_op_o.prog.addr.die = erase_i.die;
      a_op_o.prog.addr.block = erase_i.block;
    end
  end

  assign chan_cpl_ready_o = take_cpl_o ? (NumChannels'(1) << cpl_pick_chan) : '0;

  // Channel queue room comes per channel
  logic unused_space;
  assign unused_space = space_i.chan;

  `MDN_ASSERT(mdn_sched_issue_no_spurious_cpl, !(a_valid_o && a_op_o.op == OP_SPURIOUS))
  `MDN_ASSERT(mdn_sched_issue_one_outstanding, take_dispatch_o |-> !busy_i[pick_die])
  `MDN_ASSERT(mdn_sched_issue_die_in_range,
              a_valid_o && a_op_o.op != OP_SPURIOUS |-> 32'(a_op_o.die) < NumDies)
  `MDN_ASSERT(mdn_sched_issue_one_pop, $onehot0({hrd_pop_o, ard_pop_o, rrd_pop_o, prog_pop_o,
                                                 par_pop_o, erase_pop_o, clear_pop_o, park_pop_o,
                                                 hold_pop_o, hold_host_pop_o, hold_addr_pop_o,
                                                 rep_prog_pop_o, rep_erase_pop_o, take_cpl_o,
                                                 take_dispatch_o}))
  `MDN_ASSERT(mdn_sched_issue_held_turn, held_turn_q != 2'd3)
  `MDN_ASSERT(mdn_sched_issue_held_room,
              (!hold_pop_o || space_i.recon) && (!hold_host_pop_o || space_i.host)
              && (!hold_addr_pop_o || space_i.addr))
  `MDN_ASSERT(mdn_sched_issue_report_room,
              (!rep_prog_pop_o || space_i.prog) && (!rep_erase_pop_o || space_i.erase))
  `MDN_COVER(mdn_sched_issue_cover_cpl_full, take_cpl_o && !space_i.prog && !space_i.host)
  `MDN_COVER(mdn_sched_issue_cover_drain_full,
             take_dispatch_o && failed_span[pick_die] && !space_i.addr && !space_i.prog)
  `MDN_ASSERT_KNOWN(mdn_sched_issue_valid_known, a_valid_o)

`ifdef MDN_ASSERTIONS_ON
  // Count the cycles each die stays ready without its dispatch or drain
  localparam int unsigned PickWaitBound = 24;
  localparam int unsigned PickWaitW = $clog2(PickWaitBound + 2);

  logic [NumDies-1:0][PickWaitW-1:0] ready_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
    end else begin
      for (int unsigned die = 0; die < NumDies; die++) begin
        if (!die_ready[die] || (take_dispatch_o && pick_die == DieIdxW'(die))) begin
          ready_wait_q[die] <= '0;
        end else if (32'(ready_wait_q[die]) <= PickWaitBound) begin
          ready_wait_q[die] <= ready_wait_q[die] + 1'b1;
        end
      end
    end
  end

  // The issue-stage bound that the formal harnesses prove, with selection changes at most
  // every other cycle
  for (genvar die = 0; die < NumDies; die++) begin : gen_pick_wait
    `MDN_ASSERT(mdn_sched_issue_pick_wait, 32'(ready_wait_q[die]) <= PickWaitBound)
  end
`endif

endmodule
