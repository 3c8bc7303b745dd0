// Front end write fence

`include "mdn_assert.svh"

module mdn_front_fence
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Writes and flushes whose last unit was counted
    input logic              push_i,
    input logic              push_flush_i,
    input logic [  TagW-1:0] push_tag_i,
    input logic [StampW-1:0] push_stamp_i,
    input logic [StampW-1:0] stamp_oldest_i,

    // Completions that have passed the fence
    output logic            valid_o,
    output logic [TagW-1:0] tag_o,
    input  logic            pop_i,

    output logic empty_o
);

  localparam int unsigned GenW = (FenceGens > 1) ? $clog2(FenceGens) : 1;
  localparam int unsigned WaitCountW = $clog2(NumTags + 1);
  localparam logic [GenW-1:0] LastGen = GenW'(FenceGens - 1);

  logic [FenceGens-1:0][NumTags-1:0] member_q;
  logic [NumTags-1:0] flush_q;
  logic [StampW-1:0] stamp_q[FenceGens];
  logic [GenW-1:0] head_q;
  logic [GenW-1:0] tail_q;
  logic pick_valid_q;
  logic [TagW-1:0] pick_tag_q;
  logic passed_q;
  logic [WaitCountW-1:0] wait_count_q;

  logic [GenW-1:0] head_next;
  logic [GenW-1:0] tail_next;
  logic [NumTags-1:0] pick_mask;
  logic [NumTags-1:0] others;
  logic [NumTags-1:0] others_write;
  logic [NumTags-1:0] pick_from;
  logic others_any;
  logic [TagW-1:0] others_first;
  logic pop;
  logic head_drained;
  logic advance_head;
  logic ring_full;
  logic tail_empty;
  logic same_stamp;
  logic open_gen;
  logic stamp_write;
  logic [GenW-1:0] push_gen;
  logic head_restamp;
  logic [StampW-1:0] fence_age;
  logic [StampW-1:0] push_age;
  logic push_known;

  assign head_next = (head_q == LastGen) ? '0 : head_q + 1'b1;
  assign tail_next = (tail_q == LastGen) ? '0 : tail_q + 1'b1;

  // Find the members of the head generation other than the pick
  always_comb begin
    pick_mask = '0;
    if (pick_valid_q) begin
      pick_mask[pick_tag_q] = 1'b1;
    end
  end

  assign others = member_q[head_q] & ~pick_mask;
  assign others_any = |others;

  // Take the writes of a generation before its flushes, so that a flush never completes
  // ahead of a write counted before it
  assign others_write = others & ~flush_q;
  assign pick_from = (others_write != '0) ? others_write : others;

  always_comb begin
    others_first = '0;
    for (int tag = NumTags - 1; tag >= 0; tag--) begin
      if (pick_from[tag]) begin
        others_first = TagW'(tag);
      end
    end
  end

  // Leave the head generation once its last member has gone
  assign pop = pop_i && valid_o;
  assign head_drained = pick_valid_q ? (pop && !others_any) : !others_any;
  assign advance_head = (head_q != tail_q) && head_drained;

  // Place a push in the open generation. A different stamp opens the next generation
  // while one is free, and otherwise raises the stamp of the open one, which then waits
  // for reads accepted after some of its members were counted.
  assign ring_full = (tail_next == head_q);
  assign tail_empty = (member_q[tail_q] == '0);
  assign same_stamp = (stamp_q[tail_q] == push_stamp_i);
  assign open_gen = !tail_empty && !same_stamp && !ring_full;
  assign push_gen = open_gen ? tail_next : tail_q;
  assign stamp_write = push_i && !same_stamp;
  assign head_restamp = stamp_write && !open_gen && (tail_q == head_q);

  // Tell whether the pushed tag already waits, for the assertions
  assign push_age = push_stamp_i - stamp_q[tail_q];

  always_comb begin
    push_known = 1'b0;
    for (int gen = 0; gen < FenceGens; gen++) begin
      push_known = push_known | member_q[gen][push_tag_i];
    end
  end

  // Registered compare against the oldest open read stamp, dropped for a cycle when the
  // head generation or its stamp changes
  assign fence_age = stamp_oldest_i - stamp_q[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
      flush_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      pick_valid_q <= 1'b0;
      pick_tag_q <= '0;
      passed_q <= 1'b0;
      wait_count_q <= '0;
      for (int gen = 0; gen < FenceGens; gen++) begin
        stamp_q[gen] <= '0;
      end
    end else begin
      // Members
      if (pop) begin
        member_q[head_q][pick_tag_q] <= 1'b0;
      end
      if (push_i) begin
        member_q[push_gen][push_tag_i] <= 1'b1;
        flush_q[push_tag_i] <= push_flush_i;
      end
      if (stamp_write) begin
        stamp_q[push_gen] <= push_stamp_i;
      end

      // Generation ring
      if (push_i && open_gen) begin
        tail_q <= tail_next;
      end
      if (advance_head) begin
        head_q <= head_next;
      end

      // Next completion of the head generation
      if (!pick_valid_q || pop) begin
        pick_valid_q <= others_any;
        pick_tag_q   <= others_first;
      end
      passed_q <= !fence_age[StampW-1] && !advance_head && !head_restamp;

      // Waiting writes and flushes
      if (push_i && !pop) begin
        wait_count_q <= wait_count_q + 1'b1;
      end else if (pop && !push_i) begin
        wait_count_q <= wait_count_q - 1'b1;
      end
    end
  end

  assign valid_o = pick_valid_q && passed_q;
  assign tag_o   = pick_tag_q;
  assign empty_o = (wait_count_q == '0);

  `MDN_ASSERT_KNOWN(mdn_front_fence_push_known, push_i)
  `MDN_ASSERT(mdn_front_fence_pop_valid, pop_i |-> valid_o)
  `MDN_ASSERT(mdn_front_fence_push_new, push_i |-> !push_known)
  `MDN_ASSERT(mdn_front_fence_pick_member, pick_valid_q |-> member_q[head_q][pick_tag_q])
  `MDN_ASSERT(mdn_front_fence_tail_live, (head_q != tail_q) |-> !tail_empty)
  `MDN_ASSERT(mdn_front_fence_stamp_order, push_i && !tail_empty |-> !push_age[StampW-1])
  `MDN_ASSERT(mdn_front_fence_count, 32'(wait_count_q) == $countones(member_q))
  `MDN_COVER(mdn_front_fence_open, push_i && open_gen)
  `MDN_COVER(mdn_front_fence_raise, push_i && stamp_write && !open_gen && !tail_empty)
  `MDN_COVER(mdn_front_fence_flush_last, pick_valid_q && flush_q[pick_tag_q] && others_any)
  `MDN_COVER(mdn_front_fence_wait, pick_valid_q && !passed_q)

endmodule
