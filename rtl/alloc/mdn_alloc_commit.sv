// Stripe commit tracking and slot release

`include "mdn_assert.svh"

module mdn_alloc_commit
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot takes
    input logic             take_i,
    input stream_e          take_stream_i,
    input logic [SlotW-1:0] take_slot_i,

    // Pages sent to the scheduler and their completions
    input logic       issue_i,
    input prog_desc_t issue_desc_i,
    input logic       cpl_i,
    input prog_cpl_t  cpl_desc_i,

    // GC map updates owed by an issued page, and the answers to them
    input  logic [           2:0] issue_map_owed_i,
    output logic [CommitTagW-1:0] issue_tag_o,
    input  logic                  map_rsp_i,
    input  logic [CommitTagW-1:0] map_rsp_tag_i,

    // Slot release owed after a parity program report
    input  logic       free_valid_i,
    output logic       free_ready_o,
    input  slot_free_t free_i,

    // Slot release to the parity unit
    output logic       free_valid_o,
    input  logic       free_ready_i,
    output slot_free_t free_o,
    output logic       hold_pending_o,
    input  logic       held_valid_i,
    input  logic       parity_die_gone_i,
    output logic       cpl_given_up_o,

    // Unprotected stripes and their record flag writes
    input logic             unprot_i,
    input logic [SlotW-1:0] unprot_slot_i,
    input logic             unprot_done_i,
    input logic [BlockW-1:0] unprot_done_sb_i,

    // Erase results taken by the metadata unit
    input logic              erased_i,
    input logic [BlockW-1:0] erased_sb_i,

    // Superblocks closed held, which are never erased
    input logic              held_close_i,
    input logic [BlockW-1:0] held_close_sb_i,

    // GC units accepted and the GC stream drained
    input logic gc_accept_i,
    input logic gc_drained_i,

    // Stripe of each slot and GC commit count
    output slot_stripe_t [  NumSlots-1:0] slot_stripe_o,
    output logic         [GcUnitSeqW-1:0] gc_committed_o,
    output logic                          gc_order_full_o
);

  localparam int unsigned PagesOutW = 8;
  localparam int unsigned OrderIdxW = $clog2(NumSlots + 1);

  typedef struct packed {
    logic              taken;
    logic              known;
    logic              held;
    logic              sb_held;
    logic              free_owed;
    logic              hold_owed;
    logic              unprot;
    logic              flag_owed;
    logic              flag_behind;
    stream_e           stream;
    logic [BlockW-1:0] sb;
    logic [PageW-1:0]  row;
    logic [DieW-1:0]   group_base;
    logic [PagesOutW-1:0] pages_out;
  } slot_state_t;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [CommitTagW-1:0] tag;
    logic [GcUnitSeqW-1:0] end_seq;
    logic                  released;
    logic [MapOwedW-1:0]   owed;
  } gc_stripe_t;

  slot_state_t [NumSlots-1:0] state_q;
  gc_stripe_t [NumSlots-1:0] order_q;
  gc_stripe_t [NumSlots-1:0] order_next;
  logic [OrderIdxW-1:0] order_count_q;
  logic [GcUnitSeqW-1:0] accepted_q;
  logic [GcUnitSeqW-1:0] issued_q;
  logic [GcUnitSeqW-1:0] committed_q;
  logic [CommitTagW-1:0] tag_q;
  logic rsp_valid_q;
  logic [CommitTagW-1:0] rsp_tag_q;
  logic frozen_q;
  logic hold_sent_q;
  logic lock_q;
  logic [SlotW-1:0] lock_slot_q;

  logic issue_counts;
  logic issue_gc_units;
  logic [2:0] issue_units;
  logic cpl_counts;
  logic cpl_gc_fail;
  logic cpl_unprot;
  logic cpl_given_up;
  logic [DieW-1:0] issue_group_base;
  logic [SlotW-1:0] release_slot;
  logic release_any;
  logic release_fire;
  logic release_gc;
  logic pop;
  logic unprot_slot_open;
  logic flag_set;
  logic [NumSlots-1:0] flag_wait;
  logic [NumSlots-1:0] flag_front;
  logic [NumSlots-1:0] flag_behind;
  logic [BlockW-1:0] flag_answer_sb;
  logic [NumSlots-1:0] held_close_hit;
  logic issue_gc_maps;
  logic [NumSlots-1:0] owed_add;
  logic [NumSlots-1:0] owed_answer;

  // Find the group base of the issued page's die
  always_comb begin
    issue_group_base = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (32'(issue_desc_i.addr.die) >= g * GroupWidth) begin
        issue_group_base = DieW'(g * GroupWidth);
      end
    end
  end

  assign issue_counts = issue_i && (issue_desc_i.kind != PK_PARITY);
  assign issue_gc_units = issue_i && (issue_desc_i.kind == PK_DATA) &&
                          (issue_desc_i.stream == STREAM_GC) && !issue_desc_i.rewrite;
  assign issue_units = 3'($countones(issue_desc_i.unit_mask));
  assign cpl_counts = cpl_i && (cpl_desc_i.desc.kind != PK_PARITY);
  assign cpl_gc_fail = cpl_i && (cpl_desc_i.desc.kind == PK_DATA) &&
                       (cpl_desc_i.desc.stream == STREAM_GC) && (cpl_desc_i.status != PS_OK);

  // Find whether the parity unit gave up the stripe of the reporting page's slot
  always_comb begin
    cpl_given_up = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (cpl_desc_i.desc.slot == SlotW'(s)) begin
        cpl_given_up = state_q[s].unprot;
      end
    end
  end
  assign cpl_given_up_o = cpl_given_up;

  // Flag a failed parity page as unprotected when a slot is already held, as the completion
  // stage does in the same cycle. A parity page lost with its die is freed with no record flag,
  // so waiting for one would keep the slot for good. The completion stage decides that case. A
  // stripe given up is listed already, so its failed parity page needs no second entry.
  assign cpl_unprot = cpl_i && (cpl_desc_i.desc.kind == PK_PARITY) &&
                      (cpl_desc_i.status != PS_OK) && !parity_die_gone_i && !cpl_given_up &&
                      (held_valid_i || hold_pending_o);

  // Release the lowest slot whose parity has reported and whose pages have all reported, and
  // keep offering it until it is taken. An unprotected stripe also waits for its record flag,
  // because reconstruction reads the record on its own DRAM port once the slot is gone.
  always_comb begin
    release_any  = 1'b0;
    release_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (state_q[s].free_owed && state_q[s].pages_out == '0 && !state_q[s].flag_owed) begin
        release_any  = 1'b1;
        release_slot = SlotW'(s);
      end
    end
    if (lock_q) begin
      release_any  = 1'b1;
      release_slot = lock_slot_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_slot_q <= '0;
    end else begin
      lock_q <= free_valid_o && !free_ready_i;
      lock_slot_q <= release_slot;
    end
  end

  assign free_valid_o = release_any;
  assign free_o.slot = release_slot;
  always_comb begin
    free_o.hold = 1'b0;
    release_gc  = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (release_slot == SlotW'(s)) begin
        free_o.hold = state_q[s].hold_owed;
        release_gc  = (state_q[s].stream == STREAM_GC);
      end
    end
  end
  assign release_fire = free_valid_o && free_ready_i;
  assign free_ready_o = 1'b1;

  // A hold owed, or one sent last cycle, counts as held until the parity unit shows it
  always_comb begin
    hold_pending_o = hold_sent_q;
    for (int s = 0; s < NumSlots; s++) begin
      if (state_q[s].free_owed && state_q[s].hold_owed) begin
        hold_pending_o = 1'b1;
      end
    end
  end

  // Check that an unprotected report names an open slot
  always_comb begin
    unprot_slot_open = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (unprot_slot_i == SlotW'(s)) begin
        unprot_slot_open = state_q[s].taken && !state_q[s].held;
      end
    end
  end

  // Match each record read back to its slot by order. The record engine serves the retires in
  // the order the reports were taken, and the completion stage takes a report only after handing
  // over the last retire, so at most one slot waits behind the read back in flight.
  assign flag_set = unprot_i || cpl_unprot;
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      flag_wait[s]   = state_q[s].flag_owed;
      flag_front[s]  = state_q[s].flag_owed && !state_q[s].flag_behind;
      flag_behind[s] = state_q[s].flag_behind;
    end
  end

  // Find the superblock of the record update in flight, for the checks below
  always_comb begin
    flag_answer_sb = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (flag_behind[s]) begin
        flag_answer_sb = state_q[s].sb;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (flag_front[s]) begin
        flag_answer_sb = state_q[s].sb;
      end
    end
  end

  // Find the held stripe, or the one whose hold is owed, of a superblock closing held
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      held_close_hit[s] = state_q[s].taken && state_q[s].known &&
                          state_q[s].sb == held_close_sb_i &&
                          (state_q[s].held || (state_q[s].free_owed && state_q[s].hold_owed));
    end
  end

  // Track each slot's stripe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      hold_sent_q <= 1'b0;
    end else begin
      hold_sent_q <= release_fire && free_o.hold;
      for (int s = 0; s < NumSlots; s++) begin
        if (take_i && take_slot_i == SlotW'(s)) begin
          state_q[s].taken <= 1'b1;
          state_q[s].known <= 1'b0;
          state_q[s].held <= 1'b0;
          state_q[s].sb_held <= 1'b0;
          state_q[s].unprot <= 1'b0;
          state_q[s].flag_owed <= 1'b0;
          state_q[s].flag_behind <= 1'b0;
          state_q[s].stream <= take_stream_i;
          state_q[s].pages_out <= '0;
        end else begin
          if (issue_counts && issue_desc_i.slot == SlotW'(s)) begin
            if (!state_q[s].known) begin
              state_q[s].known <= 1'b1;
              state_q[s].sb <= issue_desc_i.addr.block;
              state_q[s].row <= issue_desc_i.addr.page;
              state_q[s].group_base <= issue_group_base;
            end
          end
          state_q[s].pages_out <= state_q[s].pages_out +
              PagesOutW'(issue_counts && issue_desc_i.slot == SlotW'(s)) -
              PagesOutW'(cpl_counts && cpl_desc_i.desc.slot == SlotW'(s));
        end
        if (free_valid_i && free_i.slot == SlotW'(s)) begin
          state_q[s].free_owed <= 1'b1;
          state_q[s].hold_owed <= free_i.hold;
        end

        // End the flag wait of the slot that a read back answers, and move the one behind up
        if (unprot_done_i && flag_front[s]) begin
          state_q[s].flag_owed <= 1'b0;
        end
        if (unprot_done_i) begin
          state_q[s].flag_behind <= 1'b0;
        end

        // Mark an unprotected stripe until its release
        if ((unprot_i && unprot_slot_i == SlotW'(s)) ||
            (cpl_unprot && cpl_desc_i.desc.slot == SlotW'(s))) begin
          state_q[s].unprot <= 1'b1;
          state_q[s].flag_owed <= 1'b1;
          state_q[s].flag_behind <= (flag_front != '0) && !unprot_done_i;
        end

        // Free a held slot once its superblock has been relocated and erased, or has closed held.
        // The close of a held superblock can come while its hold is still owed, so the close is
        // kept and the slot freed once the parity unit has taken the hold.
        if (state_q[s].held && state_q[s].taken &&
            ((erased_i && state_q[s].sb == erased_sb_i) ||
             (state_q[s].sb_held && !state_q[s].free_owed))) begin
          state_q[s].free_owed <= 1'b1;
          state_q[s].hold_owed <= 1'b0;
        end

        if (release_fire && release_slot == SlotW'(s)) begin
          state_q[s].free_owed <= 1'b0;
          state_q[s].hold_owed <= 1'b0;
          state_q[s].held <= free_o.hold;
          state_q[s].sb_held <= free_o.hold && state_q[s].sb_held;
          state_q[s].taken <= free_o.hold;
          state_q[s].unprot <= 1'b0;
          state_q[s].flag_owed <= 1'b0;
          state_q[s].flag_behind <= 1'b0;
        end

        // Mark a held stripe whose superblock closes held
        if (held_close_i && held_close_hit[s]) begin
          state_q[s].sb_held <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_stripe_o[s].valid = state_q[s].taken && state_q[s].known;
      slot_stripe_o[s].held = state_q[s].held;
      slot_stripe_o[s].unprotected = state_q[s].unprot;
      slot_stripe_o[s].stream = state_q[s].stream;
      slot_stripe_o[s].sb = state_q[s].sb;
      slot_stripe_o[s].row = state_q[s].row;
      slot_stripe_o[s].group_base = state_q[s].group_base;
    end
  end

  // Keep the GC stream's stripes in open order and commit them from the oldest, once its
  // stripe is released and every map update of its pages has been answered
  assign pop = (order_count_q != '0) && order_q[0].released && (order_q[0].owed == '0);

  // Register the answers to the GC stream's map updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q <= '0;
    end else begin
      rsp_valid_q <= map_rsp_i;
      rsp_tag_q <= map_rsp_tag_i;
    end
  end

  // Find the entry of an issued GC page's stripe, and the entry an answer names
  assign issue_gc_maps = issue_i && (issue_desc_i.kind == PK_DATA) &&
                         (issue_desc_i.stream == STREAM_GC);
  always_comb begin
    issue_tag_o = '0;
    for (int e = 0; e < NumSlots; e++) begin
      owed_add[e] = OrderIdxW'(e) < order_count_q && !order_q[e].released &&
                    order_q[e].slot == issue_desc_i.slot;
      owed_answer[e] = rsp_valid_q && OrderIdxW'(e) < order_count_q &&
                       order_q[e].tag == rsp_tag_q;
      if (owed_add[e]) begin
        issue_tag_o = order_q[e].tag;
      end
    end
  end

  // Mark end points, releases and map updates owed in place, before any shift
  always_comb begin
    order_next = order_q;
    for (int e = 0; e < NumSlots; e++) begin
      if (OrderIdxW'(e) < order_count_q && !order_q[e].released) begin
        if (issue_gc_units && order_q[e].slot == issue_desc_i.slot) begin
          order_next[e].end_seq = issued_q + GcUnitSeqW'(issue_units);
        end
        if (release_fire && release_gc && order_q[e].slot == release_slot) begin
          order_next[e].released = 1'b1;
        end
      end
      order_next[e].owed = order_q[e].owed +
          ((issue_gc_maps && owed_add[e]) ? MapOwedW'(issue_map_owed_i) : '0) -
          MapOwedW'(owed_answer[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      order_count_q <= '0;
      accepted_q <= '0;
      issued_q <= '0;
      committed_q <= '0;
      tag_q <= '0;
      frozen_q <= 1'b0;
    end else begin
      accepted_q <= accepted_q + GcUnitSeqW'(gc_accept_i);
      if (issue_gc_units) begin
        issued_q <= issued_q + GcUnitSeqW'(issue_units);
      end

      // Shift out the oldest committed stripe, append a newly opened one
      if (pop) begin
        for (int e = 0; e < NumSlots - 1; e++) begin
          order_q[e] <= order_next[e+1];
        end
        if (!frozen_q) begin
          committed_q <= order_q[0].end_seq;
        end
      end else begin
        order_q <= order_next;
      end
      if (take_i && take_stream_i == STREAM_GC) begin
        order_q[pop ? order_count_q - 1'b1 : order_count_q].slot <= take_slot_i;
        order_q[pop ? order_count_q - 1'b1 : order_count_q].tag <= tag_q;
        order_q[pop ? order_count_q - 1'b1 : order_count_q].end_seq <= issued_q;
        order_q[pop ? order_count_q - 1'b1 : order_count_q].released <= 1'b0;
        order_q[pop ? order_count_q - 1'b1 : order_count_q].owed <= '0;
        tag_q <= tag_q + 1'b1;
      end
      order_count_q <= order_count_q + OrderIdxW'(take_i && take_stream_i == STREAM_GC) -
                       OrderIdxW'(pop);

      // A failed GC page moves its units to a later stripe, so commits wait for a drain
      if (cpl_gc_fail) begin
        frozen_q <= 1'b1;
      end else if (gc_drained_i && order_count_q == '0 && !gc_accept_i) begin
        frozen_q <= 1'b0;
        committed_q <= accepted_q;
      end
    end
  end

  assign gc_committed_o = committed_q;

  // A GC stripe released ahead of the oldest keeps its entry until the oldest commits, so the
  // GC stream takes no slot while every entry is in use
  assign gc_order_full_o = (order_count_q == OrderIdxW'(NumSlots));

  logic unused_desc;
  assign unused_desc = ^{issue_desc_i, cpl_desc_i};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_commit_free, free_valid_o, free_ready_i, free_o)
  `MDN_ASSERT(mdn_alloc_commit_owed_entry,
              issue_gc_maps && issue_map_owed_i != '0 |-> $onehot(owed_add))
  `MDN_ASSERT(mdn_alloc_commit_answer_entry, rsp_valid_q |-> $onehot(owed_answer))
  for (genvar e = 0; e < NumSlots; e++) begin : g_owed
    `MDN_ASSERT(mdn_alloc_commit_answer_owed, owed_answer[e] |-> order_q[e].owed != '0)
    `MDN_ASSERT(mdn_alloc_commit_owed_range,
                order_q[e].owed <= MapOwedW'((GroupWidth - 1) * SectorsPerPage))
  end
  `MDN_COVER(mdn_alloc_commit_cover_owed_released,
             order_count_q != '0 && order_q[0].released && order_q[0].owed != '0)
  `MDN_ASSERT(mdn_alloc_commit_order_room,
              take_i && take_stream_i == STREAM_GC |-> order_count_q < OrderIdxW'(NumSlots) || pop)
  `MDN_ASSERT(mdn_alloc_commit_lock_owed,
              lock_q |-> state_q[lock_slot_q].free_owed && state_q[lock_slot_q].pages_out == '0)
  `MDN_ASSERT(mdn_alloc_commit_take_free,
              take_i |-> !state_q[take_slot_i].taken || state_q[take_slot_i].held)
  `MDN_ASSERT(mdn_alloc_commit_owed_once, free_valid_i |-> !state_q[free_i.slot].free_owed)
  `MDN_ASSERT(mdn_alloc_commit_hold_complete,
              release_fire && free_o.hold |-> !state_q[release_slot].unprot)
  `MDN_ASSERT(mdn_alloc_commit_cpl_taken,
              cpl_counts |-> state_q[cpl_desc_i.desc.slot].pages_out != '0)
  `MDN_ASSERT(mdn_alloc_commit_commit_behind,
              GcUnitSeqW'(accepted_q - committed_q) <= GcUnitSeqW'(1 << (GcUnitSeqW - 1)))
  `MDN_ASSERT(mdn_alloc_commit_unprot_open, unprot_i |-> unprot_slot_open)
  `MDN_ASSERT(mdn_alloc_commit_flag_one_front, $onehot0(flag_front))
  `MDN_ASSERT(mdn_alloc_commit_flag_one_behind, $onehot0(flag_behind))
  `MDN_ASSERT(mdn_alloc_commit_flag_behind_owed, (flag_behind & ~flag_wait) == '0)
  `MDN_ASSERT(mdn_alloc_commit_flag_two_owed, flag_set |-> flag_behind == '0)
  `MDN_ASSERT(mdn_alloc_commit_flag_answer_owed,
              unprot_done_i |-> (flag_front != '0) || (flag_behind != '0))
  `MDN_ASSERT(mdn_alloc_commit_flag_answer_sb, unprot_done_i |-> flag_answer_sb == unprot_done_sb_i)
  `MDN_COVER(mdn_alloc_commit_cover_flag_wait,
             state_q[0].free_owed && state_q[0].pages_out == '0 && state_q[0].flag_owed)
  `MDN_COVER(mdn_alloc_commit_cover_flag_behind,
             unprot_done_i && flag_behind != '0 && flag_front != '0)
  `MDN_ASSERT(mdn_alloc_commit_held_close_one, held_close_i |-> $onehot0(held_close_hit))
  `MDN_COVER(mdn_alloc_commit_cover_held_close, held_close_i && held_close_hit != '0)
  `MDN_COVER(mdn_alloc_commit_cover_held_erased,
             erased_i && state_q[0].held && state_q[0].sb == erased_sb_i)
  `MDN_COVER(mdn_alloc_commit_cover_late_page,
             free_valid_o == 1'b0 && state_q[0].free_owed && state_q[0].pages_out != '0)
  `MDN_COVER(mdn_alloc_commit_cover_freeze, frozen_q)

endmodule
