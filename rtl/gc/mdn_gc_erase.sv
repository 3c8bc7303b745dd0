// Erase fence and erases

`include "mdn_assert.svh"

module mdn_gc_erase
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed victims
    input  logic       victim_valid_i,
    output logic       victim_ready_o,
    input  gc_victim_t victim_i,

    // Scan beats
    input logic                                  view_valid_i,
    input logic                                  view_first_i,
    input logic                                  view_last_i,
    input logic [   BlockW-1:0]                  view_base_i,
    input logic [SbPerWord-1:0][ValidCountW-1:0] view_count_i,

    // Read stamps of the front end
    input logic [StampW-1:0] stamp_next_i,
    input logic [StampW-1:0] stamp_oldest_i,

    // Map-cache clean passes
    output logic clean_pass_req_o,
    input  logic clean_pass_start_i,
    input  logic clean_pass_end_i,

    // Erases and their results
    output logic       erase_valid_o,
    input  logic       erase_ready_i,
    output erase_req_t erase_o,
    input  logic       erase_cpl_valid_i,
    output logic       erase_cpl_ready_o,
    input  erase_cpl_t erase_cpl_i,
    output logic       erased_valid_o,
    input  logic       erased_ready_i,
    output erase_cpl_t erased_o,

    output logic [EraseIdxW:0] free_slots_o,
    output logic    err_valid_o,
    output gc_err_t err_o,
    input  logic    err_room_i,
    output logic    evt_erase_o,
    output logic    idle_o
);

  localparam int unsigned IssueW = DieIdxW + 1;
  localparam int unsigned ErasedDepth = 4;
  localparam logic [DieIdxW-1:0] LastDie = DieIdxW'(NumDies - 1);
  localparam int unsigned PassTriesW = 2;

  typedef enum logic [2:0] {
    ES_FREE,
    ES_WAIT_PASS,
    ES_PASS,
    ES_FENCE,
    ES_CLEAN,
    ES_ERASE,
    ES_DRAIN
  } erase_state_e;

  erase_state_e state_q[NumEraseSlots];
  logic [BlockW-1:0] sb_q[NumEraseSlots];
  logic [NumDies-1:0] mask_q[NumEraseSlots];
  logic [DieSpan-1:0] er_mask_span;
  logic seen_q[NumEraseSlots];
  logic zero_q[NumEraseSlots];
  logic [PassTriesW-1:0] tries_q[NumEraseSlots];
  logic [StampW-1:0] stamp_q[NumEraseSlots];
  logic pass_ask_q[NumEraseSlots];
  logic pass_wait_q[NumEraseSlots];
  logic pass_run_q;
  logic [IssueW-1:0] issued_q[NumEraseSlots];
  logic [IssueW-1:0] completed_q[NumEraseSlots];

  // Scan view stage
  logic e1_valid_q;
  logic e1_first_q;
  logic e1_last_q;
  logic [SbPerWord-1:0][ValidCountW-1:0] e1_count_q;
  logic [BlockW:0] e1_diff_q[NumEraseSlots];

  // Issue
  logic er_active_q;
  logic [EraseIdxW-1:0] er_slot_q;
  logic [DieIdxW-1:0] er_die_q;
  logic erase_valid_q;
  erase_req_t erase_q;
  logic er_step;
  logic er_pick;
  logic [EraseIdxW-1:0] er_pick_slot;

  logic [EraseIdxW-1:0] free_slot;
  logic free_any;
  logic victim_take;
  logic cpl_take;
  logic [EraseIdxW-1:0] cpl_slot;
  logic cpl_hit;
  logic ok_push;
  logic [EraseIdxW-1:0] ok_slot;
  logic push_valid;
  erase_cpl_t push_data;
  logic push_ready;
  logic [$clog2(ErasedDepth+1)-1:0] erased_count;
  logic drop_valid;
  logic [EraseIdxW-1:0] drop_slot;
  logic [EraseIdxW-1:0] drop_next;
  logic drop_next_valid;
  logic [NumEraseSlots-1:0] slot_hit;
  logic [NumEraseSlots-1:0] slot_zero;

  // Take a victim into a free slot
  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      if (state_q[slot] == ES_FREE) begin
        free_any  = 1'b1;
        free_slot = EraseIdxW'(slot);
      end
    end
  end

  assign victim_ready_o = free_any;
  assign victim_take = victim_valid_i && victim_ready_o;

  // Offset of each victim in the beat
  assign er_mask_span = DieSpan'(mask_q[er_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_first_q <= 1'b0;
      e1_last_q  <= 1'b0;
    end else begin
      e1_valid_q <= view_valid_i;
      e1_first_q <= view_valid_i && view_first_i;
      e1_last_q  <= view_valid_i && view_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (view_valid_i) begin
      e1_count_q <= view_count_i;
      // Take the offset of a victim taken this cycle from the victim itself, because its slot
      // still names the superblock before it and the pass can start in this very beat. Keep the
      // borrow, or superblocks 0 and 1 of a table of 4,096 fall on the pad slots of the last word.
      for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
        if (victim_take && (free_slot == EraseIdxW'(slot))) begin
          e1_diff_q[slot] <= {1'b0, victim_i.sb} - {1'b0, view_base_i};
        end else begin
          e1_diff_q[slot] <= {1'b0, sb_q[slot]} - {1'b0, view_base_i};
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
      slot_hit[slot]  = e1_valid_q && (e1_diff_q[slot] < (BlockW + 1)'(SbPerWord));
      slot_zero[slot] = 1'b0;
      for (int unsigned entry = 0; entry < SbPerWord; entry++) begin
        if (e1_diff_q[slot][2:0] == 3'(entry)) begin
          slot_zero[slot] = (e1_count_q[entry] == '0);
        end
      end
    end
  end

  // Report one victim left relocating at a time
  always_comb begin
    drop_next_valid = 1'b0;
    drop_next = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      if ((state_q[slot] == ES_PASS) && e1_last_q && (tries_q[slot] == '1) &&
          !((seen_q[slot] && zero_q[slot]) || (slot_hit[slot] && slot_zero[slot]))) begin
        drop_next_valid = 1'b1;
        drop_next = EraseIdxW'(slot);
      end
    end
  end

  // Completions by block
  always_comb begin
    cpl_hit  = 1'b0;
    cpl_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      if (((state_q[slot] == ES_ERASE) || (state_q[slot] == ES_DRAIN)) &&
          (sb_q[slot] == erase_cpl_i.block)) begin
        cpl_hit  = 1'b1;
        cpl_slot = EraseIdxW'(slot);
      end
    end
  end

  assign erase_cpl_ready_o = push_ready;
  assign cpl_take = erase_cpl_valid_i && erase_cpl_ready_o;

  // Drained slot sends its result when no failure is pushed
  always_comb begin
    ok_push = 1'b0;
    ok_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      if ((state_q[slot] == ES_DRAIN) && (completed_q[slot] == issued_q[slot])) begin
        ok_push = 1'b1;
        ok_slot = EraseIdxW'(slot);
      end
    end
    if (cpl_take || !push_ready) begin
      ok_push = 1'b0;
    end
  end

  always_comb begin
    push_valid = 1'b0;
    push_data  = '0;
    if (cpl_take && !erase_cpl_i.ok) begin
      push_valid = 1'b1;
      push_data  = erase_cpl_i;
    end else if (ok_push) begin
      push_valid = 1'b1;
      push_data  = '{die: '0, block: sb_q[ok_slot], ok: 1'b1};
    end
  end

  mdn_fifo #(
      .Width($bits(erase_cpl_t)),
      .Depth(ErasedDepth)
  ) u_erased (
      .clk_i,
      .rst_ni,
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (erased_valid_o),
      .pop_ready_i (erased_ready_i),
      .pop_data_o  (erased_o),
      .count_o     (erased_count)
  );

  // Pick the next victim to erase
  always_comb begin
    er_pick = 1'b0;
    er_pick_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      if (state_q[slot] == ES_ERASE) begin
        er_pick = !er_active_q;
        er_pick_slot = EraseIdxW'(slot);
      end
    end
  end

  assign er_step = er_active_q && (!erase_valid_q || erase_ready_i);
  // Keep a victim relocating for another pass while the error log has no room for its entry
  assign drop_valid = drop_next_valid && err_room_i;
  assign drop_slot = drop_next;

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      er_active_q <= 1'b0;
      er_slot_q <= '0;
      er_die_q <= '0;
      erase_valid_q <= 1'b0;
      erase_q <= '0;
      for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
        state_q[slot] <= ES_FREE;
        sb_q[slot] <= '0;
        mask_q[slot] <= '0;
        seen_q[slot] <= 1'b0;
        zero_q[slot] <= 1'b0;
        tries_q[slot] <= '0;
        stamp_q[slot] <= '0;
        pass_ask_q[slot] <= 1'b0;
        pass_wait_q[slot] <= 1'b0;
        issued_q[slot] <= '0;
        completed_q[slot] <= '0;
      end
    end else begin
      if (victim_take) begin
        state_q[free_slot] <= ES_WAIT_PASS;
        sb_q[free_slot] <= victim_i.sb;
        mask_q[free_slot] <= victim_i.erase_mask;
        issued_q[free_slot] <= '0;
        completed_q[free_slot] <= '0;
        tries_q[free_slot] <= '0;
      end

      // Follow the scan pass that starts after the commit
      for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
        logic seen;
        logic zero;
        seen = seen_q[slot];
        zero = zero_q[slot];
        if (e1_first_q) begin
          seen = 1'b0;
          zero = 1'b0;
        end
        if (slot_hit[slot]) begin
          seen = 1'b1;
          zero = slot_zero[slot];
        end
        if ((state_q[slot] == ES_WAIT_PASS) && e1_first_q) begin
          state_q[slot] <= ES_PASS;
        end
        if ((state_q[slot] == ES_WAIT_PASS) || (state_q[slot] == ES_PASS)) begin
          seen_q[slot] <= seen;
          zero_q[slot] <= zero;
        end
        if (((state_q[slot] == ES_PASS) || ((state_q[slot] == ES_WAIT_PASS) && e1_first_q)) &&
            e1_last_q) begin
          if (seen && zero) begin
            state_q[slot] <= ES_FENCE;
            stamp_q[slot] <= stamp_next_i;
            pass_ask_q[slot] <= 1'b1;
          end else if (drop_valid && (drop_slot == EraseIdxW'(slot))) begin
            state_q[slot] <= ES_FREE;
          end else begin
            // Valid-count changes can still be on their way to the table, so try another pass
            state_q[slot] <= ES_PASS;
            if (tries_q[slot] != '1) begin
              tries_q[slot] <= tries_q[slot] + 1'b1;
            end
          end
        end
        // Wait also for a map-cache clean pass that starts after the count was seen at zero
        if (pass_ask_q[slot] && clean_pass_start_i) begin
          pass_ask_q[slot]  <= 1'b0;
          pass_wait_q[slot] <= 1'b1;
        end
        if (pass_wait_q[slot] && clean_pass_end_i) begin
          pass_wait_q[slot] <= 1'b0;
        end
        if (state_q[slot] == ES_FENCE) begin
          logic [StampW-1:0] gap;
          gap = stamp_oldest_i - stamp_q[slot];
          if (!gap[StampW-1]) begin
            state_q[slot] <= ES_CLEAN;
          end
        end
        if ((state_q[slot] == ES_CLEAN) && !pass_ask_q[slot] && !pass_wait_q[slot]) begin
          state_q[slot] <= ES_ERASE;
        end
      end

      // Walk the dies of the victim, one a cycle
      if (er_pick) begin
        er_active_q <= 1'b1;
        er_slot_q <= er_pick_slot;
        er_die_q <= '0;
      end
      if (erase_valid_q && erase_ready_i) begin
        erase_valid_q <= 1'b0;
      end
      if (er_step) begin
        if (er_mask_span[er_die_q]) begin
          erase_valid_q <= 1'b1;
          erase_q <= '{die: DieW'(er_die_q), block: sb_q[er_slot_q]};
          issued_q[er_slot_q] <= issued_q[er_slot_q] + 1'b1;
        end
        er_die_q <= er_die_q + 1'b1;
        if (er_die_q == LastDie) begin
          er_active_q <= 1'b0;
          state_q[er_slot_q] <= ES_DRAIN;
        end
      end

      if (cpl_take && cpl_hit) begin
        completed_q[cpl_slot] <= completed_q[cpl_slot] + 1'b1;
      end
      if (ok_push) begin
        state_q[ok_slot] <= ES_FREE;
      end
    end
  end

  // Follow the passes of the map cache for the checks below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q <= 1'b0;
    end else if (clean_pass_start_i) begin
      pass_run_q <= 1'b1;
    end else if (clean_pass_end_i) begin
      pass_run_q <= 1'b0;
    end
  end

  always_comb begin
    clean_pass_req_o = 1'b0;
    for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
      clean_pass_req_o = clean_pass_req_o || pass_ask_q[slot];
    end
  end

  assign erase_valid_o = erase_valid_q;
  assign erase_o = erase_q;
  assign evt_erase_o = erase_valid_q && erase_ready_i;
  always_comb begin
    free_slots_o = '0;
    for (int unsigned slot = 0; slot < NumEraseSlots; slot++) begin
      free_slots_o = free_slots_o + (EraseIdxW + 1)'(state_q[slot] == ES_FREE);
    end
  end

  assign err_valid_o = drop_valid;
  assign err_o = '{code: ERR_NOT_EMPTY, info: 32'(sb_q[drop_slot])};
  assign idle_o = !er_active_q && !erase_valid_q && (erased_count == '0) &&
      (state_q[0] == ES_FREE) && (state_q[1] == ES_FREE) && (state_q[2] == ES_FREE) &&
      (state_q[3] == ES_FREE);

  `MDN_ASSERT_HANDSHAKE(mdn_gc_erase_req, erase_valid_o, erase_ready_i, erase_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_erase_victim, victim_valid_i, victim_ready_o, victim_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_erase_cpl, erase_cpl_valid_i, erase_cpl_ready_o, erase_cpl_i)
  `MDN_ASSERT(mdn_gc_erase_cpl_known_block, erase_cpl_valid_i |-> cpl_hit)
  `MDN_ASSERT(mdn_gc_erase_push_room, push_valid |-> push_ready)
  `MDN_ASSERT(mdn_gc_erase_issue_bound, er_active_q |-> issued_q[er_slot_q] <= IssueW'(NumDies))
  `MDN_ASSERT(mdn_gc_erase_pass_start, clean_pass_start_i |-> !pass_run_q && !clean_pass_end_i)
  `MDN_ASSERT(mdn_gc_erase_pass_end, clean_pass_end_i |-> pass_run_q)
  `MDN_ASSERT(mdn_gc_erase_pass_asked, $fell(clean_pass_req_o) |-> $past(clean_pass_start_i))
  for (genvar slot = 0; slot < NumEraseSlots; slot++) begin : gen_pass_check
    `MDN_ASSERT(mdn_gc_erase_pass_fence,
                pass_ask_q[slot] || pass_wait_q[slot] |->
                state_q[slot] == ES_FENCE || state_q[slot] == ES_CLEAN)
    `MDN_ASSERT(mdn_gc_erase_pass_one, !(pass_ask_q[slot] && pass_wait_q[slot]))
    `MDN_ASSERT(mdn_gc_erase_pass_running, pass_wait_q[slot] |-> pass_run_q)
  end
  `MDN_COVER(mdn_gc_erase_cover_pass_shared, clean_pass_start_i && pass_ask_q[0] && pass_ask_q[1])

endmodule
