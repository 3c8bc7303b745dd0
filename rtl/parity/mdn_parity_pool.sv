// Parity slot offer and lending

`include "mdn_assert.svh"

module mdn_parity_pool
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot offer to the streams
    input  logic             slot_want_i,
    output logic             slot_valid_o,
    output logic [SlotW-1:0] slot_o,
    input  logic             slot_take_i,

    // Slot release
    input  logic       slot_free_valid_i,
    output logic       slot_free_ready_o,
    input  slot_free_t slot_free_i,

    // Quarters lent to degraded reads
    input  logic     qtr_req_valid_i,
    output logic     qtr_req_ready_o,
    output quarter_t qtr_o,
    input  logic     qtr_ret_valid_i,
    input  quarter_t qtr_ret_i,

    // Slot held as the parity of a failed stripe
    output logic             held_valid_o,
    output logic [SlotW-1:0] held_slot_o,

    // Slot events for the work state
    output logic                take_o,
    output logic [   SlotW-1:0] take_slot_o,
    output logic [NumSlots-1:0] taken_o
);

  slot_state_e [NumSlots-1:0] state_q;
  slot_state_e [NumSlots-1:0] state_d;
  logic active_q;
  logic offer_valid_q;
  logic offer_valid_d;
  logic [SlotW-1:0] offer_slot_q;
  logic [SlotW-1:0] offer_slot_d;
  logic lend_active_q;
  logic lend_active_d;
  logic [SlotW-1:0] lend_slot_q;
  logic [SlotW-1:0] lend_slot_d;
  logic [QuartersPerSlot-1:0] lend_out_q;
  logic [QuartersPerSlot-1:0] lend_out_d;
  logic read_turn_q;
  logic read_turn_d;
  logic turn_lent_q;
  logic turn_lent_d;
  logic stream_took_q;
  logic stream_took_d;
  logic [NumSlots-1:0] free_mask;
  logic [NumSlots-1:0] offer_mask;
  logic [NumSlots-1:0] lend_mask;
  logic [NumSlots-1:0] held_mask;
  logic offer_found;
  logic [SlotW-1:0] offer_pick;
  logic lend_found;
  logic [SlotW-1:0] lend_pick;
  logic [QuarterW-1:0] qtr_pick;
  logic take;
  logic lend;
  logic release_free;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Classify the slots
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      free_mask[s]  = (state_q[s] == SlotFree);
      held_mask[s]  = (state_q[s] == SlotHeld);
      offer_mask[s] = free_mask[s] && !(lend_active_q && lend_slot_q == SlotW'(s));
      lend_mask[s]  = free_mask[s] && !(offer_valid_q && offer_slot_q == SlotW'(s));
    end
  end

  // Find the lowest slot to offer and to lend
  always_comb begin
    offer_found = 1'b0;
    offer_pick  = '0;
    lend_found  = 1'b0;
    lend_pick   = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (offer_mask[s]) begin
        offer_found = 1'b1;
        offer_pick  = SlotW'(s);
      end
      if (lend_mask[s]) begin
        lend_found = 1'b1;
        lend_pick  = SlotW'(s);
      end
    end
  end

  // Find the lowest quarter not lent
  always_comb begin
    qtr_pick = '0;
    for (int q = QuartersPerSlot - 1; q >= 0; q--) begin
      if (!lend_active_q || !lend_out_q[q]) begin
        qtr_pick = QuarterW'(q);
      end
    end
  end

  // Lend from the lending slot, or open one on a free slot, while no stream waits or during a
  // read turn
  assign qtr_req_ready_o = active_q && (!slot_want_i || read_turn_q)
                           && (lend_active_q ? (lend_out_q != '1) : lend_found);
  assign qtr_o.slot = lend_active_q ? lend_slot_q : lend_pick;
  assign qtr_o.quarter = qtr_pick;
  assign lend = qtr_req_valid_i && qtr_req_ready_o;

  // Offer a slot while a stream wants one and hold the offer until it is taken
  assign slot_valid_o = offer_valid_q;
  assign slot_o = offer_slot_q;
  assign take = offer_valid_q && slot_take_i;
  assign slot_free_ready_o = active_q;
  assign release_free = slot_free_valid_i && slot_free_ready_o;

  always_comb begin
    offer_valid_d = offer_valid_q;
    offer_slot_d  = offer_slot_q;
    if (take) begin
      offer_valid_d = 1'b0;
    end else if (!offer_valid_q && slot_want_i && offer_found && active_q &&
                 (lend_active_q || (!read_turn_q && !(qtr_req_valid_i && stream_took_q)))) begin
      offer_valid_d = 1'b1;
      offer_slot_d  = offer_pick;
    end
  end

  // Track slot states
  always_comb begin
    state_d = state_q;
    if (take) begin
      state_d[offer_slot_q] = SlotTaken;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (release_free && slot_free_i.slot == SlotW'(s)) begin
        state_d[s] = slot_free_i.hold ? SlotHeld : SlotFree;
      end
    end
  end

  // Track the lending slot and its quarters
  always_comb begin
    lend_active_d = lend_active_q;
    lend_slot_d = lend_slot_q;
    lend_out_d = lend_active_q ? lend_out_q : '0;
    if (lend) begin
      lend_active_d = 1'b1;
      lend_slot_d = qtr_o.slot;
      lend_out_d[qtr_pick] = 1'b1;
    end
    if (qtr_ret_valid_i) begin
      lend_out_d[qtr_ret_i.quarter] = 1'b0;
    end
    if (lend_out_d == '0) begin
      lend_active_d = 1'b0;
    end
  end

  // Note whether the last slot went to a stream rather than to lending
  always_comb begin
    stream_took_d = stream_took_q;
    if (lend) begin
      stream_took_d = 1'b0;
    end
    if (take) begin
      stream_took_d = 1'b1;
    end
  end

  // Give the reads a turn when a quarter request waits and the last slot went to a stream.
  // Without it two streams that always want slots would keep every degraded read waiting. The
  // next free slot lends before any new offer. Once the turn has lent, it ends when a quarter
  // returns or every quarter is out, and it ends at once when no request waits and no slot lends.
  always_comb begin
    read_turn_d = read_turn_q;
    turn_lent_d = turn_lent_q || (read_turn_q && lend);
    if (qtr_req_valid_i && (take || (stream_took_q && !read_turn_q))) begin
      read_turn_d = 1'b1;
      turn_lent_d = 1'b0;
    end else if ((turn_lent_d && (qtr_ret_valid_i || lend_out_d == '1)) ||
                 (!qtr_req_valid_i && !lend_active_q)) begin
      read_turn_d = 1'b0;
      turn_lent_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{SlotFree}};
      offer_valid_q <= 1'b0;
      offer_slot_q <= '0;
      lend_active_q <= 1'b0;
      lend_slot_q <= '0;
      lend_out_q <= '0;
      read_turn_q <= 1'b0;
      turn_lent_q <= 1'b0;
      stream_took_q <= 1'b0;
    end else begin
      state_q <= state_d;
      offer_valid_q <= offer_valid_d;
      offer_slot_q <= offer_slot_d;
      lend_active_q <= lend_active_d;
      lend_slot_q <= lend_slot_d;
      lend_out_q <= lend_out_d;
      read_turn_q <= read_turn_d;
      turn_lent_q <= turn_lent_d;
      stream_took_q <= stream_took_d;
    end
  end

  // Report the held slot
  always_comb begin
    held_valid_o = 1'b0;
    held_slot_o  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (held_mask[s]) begin
        held_valid_o = 1'b1;
        held_slot_o  = SlotW'(s);
      end
    end
  end

  assign take_o = take;
  assign take_slot_o = offer_slot_q;

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      taken_o[s] = (state_q[s] == SlotTaken);
    end
  end

  `MDN_ASSERT_HANDSHAKE(mdn_parity_pool_offer, slot_valid_o, slot_take_i, slot_o)
  `MDN_ASSERT(mdn_parity_pool_take_offered, slot_take_i |-> slot_valid_o)
  `MDN_ASSERT(mdn_parity_pool_offer_free, slot_valid_o |-> state_q[slot_o] == SlotFree)
  `MDN_ASSERT(mdn_parity_pool_free_known_slot,
              slot_free_valid_i |-> {1'b0, slot_free_i.slot} < (SlotW + 1)'(NumSlots))
  `MDN_ASSERT(mdn_parity_pool_free_owned,
              slot_free_valid_i |-> state_q[slot_free_i.slot] != SlotFree)
  `MDN_ASSERT(
      mdn_parity_pool_one_held,
      slot_free_valid_i && slot_free_i.hold |-> held_mask == '0 || held_mask == (NumSlots'(1) << slot_free_i.slot))
  `MDN_ASSERT(mdn_parity_pool_held_onehot, $onehot0(held_mask))
  `MDN_ASSERT(mdn_parity_pool_lend_free, lend_active_q |-> state_q[lend_slot_q] == SlotFree)
  `MDN_ASSERT(mdn_parity_pool_lend_not_offered,
              lend_active_q && offer_valid_q |-> lend_slot_q != offer_slot_q)
  `MDN_ASSERT(
      mdn_parity_pool_return_lent,
      qtr_ret_valid_i |-> lend_active_q && qtr_ret_i.slot == lend_slot_q && lend_out_q[qtr_ret_i.quarter])
  `MDN_ASSERT(mdn_parity_pool_no_lend_while_wanted, lend && slot_want_i |-> read_turn_q)
  `MDN_ASSERT(mdn_parity_pool_turn_no_offer,
              read_turn_q && !lend_active_q && !offer_valid_q |=> !offer_valid_q)
  `MDN_ASSERT_KNOWN(mdn_parity_pool_want_known, slot_want_i)
  `MDN_ASSERT_KNOWN(mdn_parity_pool_take_known, slot_take_i)
  `MDN_ASSERT_KNOWN(mdn_parity_pool_free_valid_known, slot_free_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_pool_qtr_valid_known, qtr_req_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_pool_ret_valid_known, qtr_ret_valid_i)
  `MDN_COVER(mdn_parity_pool_cover_lend_full, lend_active_q && lend_out_q == '1)
  `MDN_COVER(mdn_parity_pool_cover_hold, release_free && slot_free_i.hold)
  `MDN_COVER(mdn_parity_pool_cover_turn_lend, lend && slot_want_i)

endmodule
