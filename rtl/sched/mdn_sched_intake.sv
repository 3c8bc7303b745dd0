// Scheduler program intake

`include "mdn_assert.svh"

module mdn_sched_intake
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Programs from the streams, taken only while push_en_i is high
    input  logic       push_valid_i,
    output logic       push_ready_o,
    input  prog_desc_t push_i,
    input  logic       push_en_i,

    // Dies whose records are both in use
    input logic [NumDies-1:0] rec_full_i,

    // Program offered to the issue stage
    output logic       pop_valid_o,
    output prog_desc_t pop_o,
    input  logic       pop_ready_i,

    // Reads whose page is still waiting here
    input  page_addr_t hrd_addr_i,
    output logic       hrd_wait_o,
    input  page_addr_t ard_addr_i,
    output logic       ard_wait_o,

    // Pending-program lookups of the map cache
    input  page_addr_t lookup_addr_i,
    output logic       lookup_hit_o,

    // Dies with a program here, and the programs here that will take a pool entry
    output logic [NumDies-1:0] die_wait_o,
    output logic               spare_o,
    output logic               empty_o,
    output logic [$clog2(Depth+1)-1:0] alloc_count_o
);

  localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned MaxFlopBits = 1024;

  prog_desc_t                          entry_q       [Depth];
  logic       [  Depth-1:0]            valid_q;
  // Age order, older_q[i][j] set while entry i arrived before entry j
  logic       [  Depth-1:0][Depth-1:0] older_q;
  logic                                active_q;
  logic                                pick_valid_q;
  logic       [   IdxW-1:0]            pick_q;
  logic       [  Depth-1:0]            die_head;
  logic       [  Depth-1:0]            ready;
  logic       [  Depth-1:0]            oldest_ready;
  logic       [  Depth-1:0]            free;
  logic       [   IdxW-1:0]            push_idx;
  logic       [   IdxW-1:0]            pick_next;
  logic       [DieSpan-1:0]            rec_full_span;
  logic                                push;
  logic                                pop;

  assign rec_full_span = DieSpan'(rec_full_i);

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Take the first free entry
  assign free = ~valid_q;
  always_comb begin
    push_idx = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (free[e]) begin
        push_idx = IdxW'(e);
      end
    end
  end

  assign push_ready_o = active_q && push_en_i && (free != '0);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // Find the oldest entry of each die, and of those the oldest whose die has a free record
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      die_head[e] = valid_q[e];
      for (int o = 0; o < Depth; o++) begin
        if (o != e && valid_q[o] && older_q[o][e]
            && (entry_q[o].addr.die == entry_q[e].addr.die)) begin
          die_head[e] = 1'b0;
        end
      end
      ready[e] = die_head[e] && !rec_full_span[DieIdxW'(entry_q[e].addr.die)];
    end
    for (int e = 0; e < Depth; e++) begin
      oldest_ready[e] = ready[e];
      for (int o = 0; o < Depth; o++) begin
        if (o != e && ready[o] && older_q[o][e]) begin
          oldest_ready[e] = 1'b0;
        end
      end
    end
    pick_next = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (oldest_ready[e]) begin
        pick_next = IdxW'(e);
      end
    end
  end

  // Register the choice. A pop or a full die leaves a gap of one cycle, and the issue stage
  // checks the record room of the offered program again, so a stale choice only waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_valid_q <= !pop && (oldest_ready != '0);
      pick_q <= pick_next;
    end
  end

  assign pop_valid_o = pick_valid_q;
  always_comb begin
    pop_o = entry_q[0];
    for (int e = 1; e < Depth; e++) begin
      if (pick_q == IdxW'(e)) begin
        pop_o = entry_q[e];
      end
    end
  end

  // Entry flags and age order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (push && (push_idx == IdxW'(e))) begin
          valid_q[e] <= 1'b1;
          for (int o = 0; o < Depth; o++) begin
            older_q[e][o] <= 1'b0;
            older_q[o][e] <= valid_q[o] && !(pop && (pick_q == IdxW'(o)));
          end
        end else if (pop && (pick_q == IdxW'(e))) begin
          valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Depth; e++) begin
      if (push && (push_idx == IdxW'(e))) begin
        entry_q[e] <= push_i;
      end
    end
  end

  // Hold a read of a page whose program holds no record yet
  always_comb begin
    hrd_wait_o = 1'b0;
    ard_wait_o = 1'b0;
    lookup_hit_o = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      hrd_wait_o = hrd_wait_o || (valid_q[e] && (entry_q[e].addr == hrd_addr_i));
      ard_wait_o = ard_wait_o || (valid_q[e] && (entry_q[e].addr == ard_addr_i));
      lookup_hit_o = lookup_hit_o || (valid_q[e] && (entry_q[e].addr == lookup_addr_i));
    end
  end

  always_comb begin
    die_wait_o = '0;
    for (int e = 0; e < Depth; e++) begin
      if (valid_q[e] && (32'(entry_q[e].addr.die) < NumDies)) begin
        die_wait_o[DieIdxW'(entry_q[e].addr.die)] = 1'b1;
      end
    end
  end

  // Keep one entry for programs whose die has a free record
  always_comb begin
    spare_o = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      for (int o = e + 1; o < Depth; o++) begin
        spare_o = spare_o || (free[e] && free[o]);
      end
    end
  end

  assign empty_o = (valid_q == '0);

  // Count the entries that are not rewrites, which reuse the entry of their failed page
  always_comb begin
    alloc_count_o = '0;
    for (int e = 0; e < Depth; e++) begin
      alloc_count_o = alloc_count_o + $bits(alloc_count_o)'(valid_q[e] && !entry_q[e].rewrite);
    end
  end

  `MDN_ASSERT_INIT(mdn_sched_intake_size, Depth * $bits(prog_desc_t) <= MaxFlopBits)
  `MDN_ASSERT_INIT(mdn_sched_intake_depth, Depth >= 2)
  `MDN_ASSERT_HANDSHAKE(mdn_sched_intake_push, push_valid_i, push_ready_o, push_i)
  `MDN_ASSERT(mdn_sched_intake_pick_valid,
              pick_valid_q |-> 32'(pick_q) < Depth && (valid_q & (Depth'(1) << pick_q)) != '0)
  // Programs of one die leave in the order they came
  `MDN_ASSERT(mdn_sched_intake_die_order, pop |-> (die_head & (Depth'(1) << pick_q)) != '0)
  `MDN_ASSERT(mdn_sched_intake_rec_room, pop |-> !rec_full_span[DieIdxW'(pop_o.addr.die)])
  `MDN_ASSERT_KNOWN(mdn_sched_intake_pop_known, pop_ready_i)
  for (genvar e = 0; e < Depth; e++) begin : gen_age_check
    for (genvar o = e + 1; o < Depth; o++) begin : gen_pair
      `MDN_ASSERT(mdn_sched_intake_age, valid_q[e] && valid_q[o] |-> older_q[e][o] != older_q[o][e])
    end
  end
  `MDN_COVER(mdn_sched_intake_aside, pop && ((valid_q & ~ready) != '0))

endmodule
