// Reconstruction context

`include "mdn_assert.svh"

module mdn_recon_ctx
  import mdn_pkg::*;
  import mdn_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start with a request and its lent quarter
    input logic                       start_i,
    input recon_req_t                 start_req_i,
    input quarter_t                   start_qtr_i,
    input logic       [GroupIdxW-1:0] start_group_i,
    input logic       [     DieW-1:0] start_base_i,

    // State seen by the shared ports
    output logic                   busy_o,
    output recon_req_t             req_o,
    output quarter_t               qtr_o,
    output logic       [ PosW-1:0] self_pos_o,
    output logic       [SlotW-1:0] slot_o,

    // Record read
    output logic                rec_ar_want_o,
    input  logic                rec_ar_gnt_i,
    input  logic                rec_beat_valid_i,
    input  logic [AxiDataW-1:0] rec_beat_i,
    input  logic                rec_beat_error_i,
    input  logic                rec_beat_last_i,

    // Open stripes and failed dies
    input  slot_stripe_t               slot_stripe_i    [NumSlots],
    input  logic         [NumDies-1:0] die_failed_mask_i,
    output logic         [        1:0] stripe_pad_o,

    // Member reads
    output logic            rd_want_o,
    output logic [PosW-1:0] rd_pos_o,
    output logic [DieW-1:0] rd_die_o,
    input  logic            rd_gnt_i,
    input  logic            rd_cpl_valid_i,
    input  logic [PosW-1:0] rd_cpl_pos_i,
    input  logic            rd_cpl_ok_i,

    // XORs into the quarter
    output logic     rx_want_o,
    output ctx_xor_t rx_o,
    input  logic     rx_gnt_i,
    input  logic     rx_done_valid_i,
    input  logic     rx_done_error_i,

    // Result
    output logic done_o,
    output logic ok_o,
    input  logic cpl_gnt_i
);

  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(NumGroups - 1);
  localparam logic [RecordBeatW-1:0] RotationBeatIdx = RecordBeatW'(RotationBeat);
  localparam logic [RecordBeatW-1:0] UnprotCountBeatIdx = RecordBeatW'(UnprotCountBeat);

  ctx_state_e state_q;
  recon_req_t req_q;
  quarter_t qtr_q;
  logic [GroupIdxW-1:0] group_q;
  logic [DieW-1:0] base_q;
  logic [PosCountW-1:0] size_q;
  logic [PosW-1:0] self_pos_q;

  // Record fields of the group
  logic [RecordBeatW-1:0] beat_q;
  logic rec_error_q;
  logic [MaxGroupWidth-1:0] member_q;
  logic [GroupPosW-1:0] rotation_q;
  logic [UnprotCountW-1:0] unprot_count_q;
  logic [UnprotListMax-1:0] listed_q;
  logic [UnprotListMax-1:0] listed_win;
  logic [UnprotListMax-1:0] listed_live;
  logic listed;
  rec_stripe_t own_stripe;
  logic [GroupSlots-1:0][MaxGroupWidth-1:0] member_win;
  logic [GroupSlots-1:0][MaxGroupWidth-1:0] failed_win;
  logic [MaxGroupWidth-1:0] failed_q;

  // Slot of the stripe
  logic [NumSlots-1:0] match_q;
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0] unprot_q;
  logic [NumSlots-1:0] slot_stream_q;
  logic [NumSlots-1:0] open_hit;
  logic [NumSlots-1:0] held_hit;
  logic [NumSlots-1:0] unprot_hit;
  logic [SlotW-1:0] held_pick;
  logic [1:0] pad_stream;
  logic pad_sent_q;
  logic [1:0] pad_q;
  logic use_slot_q;
  logic [SlotW-1:0] slot_q;
  logic [NumSlots-1:0] slot_sel_q;
  logic slot_lost;

  // Second erasure
  logic bad_q;
  logic [MaxGroupWidth-1:0] self_onehot;
  logic [MaxGroupWidth-1:0] others;
  logic check_bad;

  // Member walk
  logic walk_active_q;
  logic [PosW-1:0] walk_pos_q;
  logic [PosCountW-1:0] walk_left_q;
  logic par_found_q;
  logic walk_member;
  logic walk_self;
  logic walk_parity;
  logic walk_read;
  logic walk_slot;
  logic walk_step;
  logic [PosW-1:0] walk_pos_next;
  logic rd_cand_valid_q;
  logic [PosW-1:0] rd_cand_pos_q;
  logic [DieW-1:0] rd_cand_die_q;

  // Sources and XORs
  logic [PosCountW-1:0] n_src_q;
  logic [PosCountW-1:0] n_sent_q;
  logic [PosCountW-1:0] n_out_q;
  logic [MaxGroupWidth-1:0] ready_q;
  logic slot_ready_q;
  logic [NumSegs-1:0] seg_any_q;
  logic [NumSegs-1:0][SegIdxW-1:0] seg_idx_q;
  logic seg_ok_q;
  logic [NumSegs-1:0] seg_any;
  logic [NumSegs-1:0][SegIdxW-1:0] seg_idx;
  logic pick_valid;
  logic [PosW-1:0] pick_pos;
  logic rx_cand_valid_q;
  logic rx_cand_slot_q;
  logic [PosW-1:0] rx_cand_pos_q;
  logic cand_load;
  logic last_ok;
  logic real_want;
  logic scratch_want;
  logic last_sent_q;
  logic n_src_inc;
  logic n_out_inc;
  logic n_out_dec;

  logic start_rec;
  logic rec_last;
  logic run_start;
  logic unused_req;

  assign unused_req = req_q.die_failed;

  // ---------------------------------------------------------------------------
  // Record beats
  // ---------------------------------------------------------------------------

  // Map each group position to its bit of the record and of the failed mask
  for (genvar g = 0; g < GroupSlots; g++) begin : gen_group
    for (genvar i = 0; i < MaxGroupWidth; i++) begin : gen_pos
      localparam int unsigned Die = g * GroupWidth + i;
      localparam int unsigned Bit = MemberLsb + Die;
      if (g < NumGroups && i < GroupWidth && Die < NumDies) begin : gen_live
        assign member_win[g][i] = (beat_q == RecordBeatW'(Bit / AxiDataW)) &&
                                  rec_beat_i[Bit % AxiDataW];
        assign failed_win[g][i] = die_failed_mask_i[Die];
      end else begin : gen_none
        assign member_win[g][i] = 1'b0;
        assign failed_win[g][i] = 1'b0;
      end
    end
  end

  // Match every listed stripe of the record against the stripe read, in the beat that holds it
  assign own_stripe.group = RecGroupW'(group_q);
  assign own_stripe.row   = req_q.addr.page;

  for (genvar i = 0; i < UnprotListMax; i++) begin : gen_listed
    localparam int unsigned Bit = UnprotListLsb + i * RecStripeW;
    assign listed_win[i] = (beat_q == RecordBeatW'(Bit / AxiDataW)) &&
                           (rec_beat_i[Bit%AxiDataW+:RecStripeW] == own_stripe);
    assign listed_live[i] = (unprot_count_q > UnprotCountW'(i));
  end

  // Take every stripe as unprotected once the list has overflowed
  assign listed = ((listed_q & listed_live) != '0) ||
                  (unprot_count_q > UnprotCountW'(UnprotListMax));

  assign rec_last = rec_beat_valid_i && rec_beat_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      rec_error_q <= 1'b0;
      member_q <= '0;
      rotation_q <= '0;
      unprot_count_q <= '0;
      listed_q <= '0;
      failed_q <= '0;
    end else begin
      failed_q <= failed_win[group_q];
      if (rec_ar_gnt_i) begin
        beat_q <= '0;
        rec_error_q <= 1'b0;
        member_q <= '0;
        listed_q <= '0;
      end else if (rec_beat_valid_i) begin
        beat_q <= beat_q + 1'b1;
        rec_error_q <= rec_error_q || rec_beat_error_i;
        member_q <= member_q | member_win[group_q];
        listed_q <= listed_q | listed_win;
        if (beat_q == RotationBeatIdx) begin
          rotation_q <= rec_beat_i[RotationOff+:GroupPosW];
        end
        if (beat_q == UnprotCountBeatIdx) begin
          unprot_count_q <= rec_beat_i[UnprotCountW-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stripe checks
  // ---------------------------------------------------------------------------

  assign self_onehot = MaxGroupWidth'(1) << self_pos_q;
  assign others = member_q & ~self_onehot;
  assign check_bad = (listed && !use_slot_q) || !member_q[self_pos_q] || (others == '0) ||
                     ((others & failed_q) != '0);

  // Compare every slot against the stripe, registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      held_q <= '0;
      unprot_q <= '0;
      slot_stream_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        match_q[s] <= slot_stripe_i[s].valid && (slot_stripe_i[s].sb == req_q.addr.block) &&
                      (slot_stripe_i[s].row == req_q.addr.page) &&
                      (slot_stripe_i[s].group_base == base_q);
        held_q[s] <= slot_stripe_i[s].held;
        unprot_q[s] <= slot_stripe_i[s].unprotected;
        slot_stream_q[s] <= (slot_stripe_i[s].stream == STREAM_GC);
      end
    end
  end

  assign open_hit = match_q & ~held_q;
  assign held_hit = match_q & held_q;
  assign unprot_hit = match_q & unprot_q;

  always_comb begin
    held_pick  = '0;
    pad_stream = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (held_hit[s]) begin
        held_pick = SlotW'(s);
      end
      if (open_hit[s]) begin
        pad_stream = slot_stream_q[s] ? 2'b10 : 2'b01;
      end
    end
  end

  // A held slot that stops matching may have been reused, so its parity is no longer trusted
  assign slot_lost = use_slot_q && ((slot_sel_q & held_hit) == '0);

  // ---------------------------------------------------------------------------
  // Member walk
  // ---------------------------------------------------------------------------

  // Start at the rotation, so the first member met is the parity member
  assign walk_member = member_q[walk_pos_q];
  assign walk_self = (walk_pos_q == self_pos_q);
  assign walk_parity = walk_member && !par_found_q;
  assign walk_slot = walk_parity && !walk_self && use_slot_q;
  assign walk_read = walk_member && !walk_self && !walk_slot;
  assign walk_step = walk_active_q && !bad_q && (!walk_read || !rd_cand_valid_q || rd_gnt_i);
  assign walk_pos_next = ({1'b0, walk_pos_q} == size_q - 1'b1) ? '0 : walk_pos_q + 1'b1;
  assign run_start = (state_q == CtxCheck) && !check_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_pos_q <= '0;
      walk_left_q <= '0;
      par_found_q <= 1'b0;
      rd_cand_valid_q <= 1'b0;
      rd_cand_pos_q <= '0;
      rd_cand_die_q <= '0;
      slot_ready_q <= 1'b0;
    end else begin
      if (rd_gnt_i) begin
        rd_cand_valid_q <= 1'b0;
      end
      if (cand_load && slot_ready_q) begin
        slot_ready_q <= 1'b0;
      end
      if (run_start) begin
        walk_active_q <= 1'b1;
        walk_pos_q <= ({1'b0, rotation_q} < size_q) ? rotation_q : '0;
        walk_left_q <= size_q;
        par_found_q <= 1'b0;
        slot_ready_q <= 1'b0;
      end else if (walk_active_q && bad_q) begin
        walk_active_q <= 1'b0;
      end else if (walk_step) begin
        walk_pos_q  <= walk_pos_next;
        walk_left_q <= walk_left_q - 1'b1;
        if (walk_left_q == PosCountW'(1)) begin
          walk_active_q <= 1'b0;
        end
        if (walk_member) begin
          par_found_q <= 1'b1;
        end
        if (walk_slot) begin
          slot_ready_q <= 1'b1;
        end
        if (walk_read) begin
          rd_cand_valid_q <= 1'b1;
          rd_cand_pos_q   <= walk_pos_q;
          rd_cand_die_q   <= base_q + DieW'(walk_pos_q);
        end
      end
      if (state_q == CtxFree) begin
        walk_active_q   <= 1'b0;
        rd_cand_valid_q <= 1'b0;
      end
    end
  end

  assign rd_want_o = rd_cand_valid_q;
  assign rd_pos_o  = rd_cand_pos_q;
  assign rd_die_o  = rd_cand_die_q;

  // ---------------------------------------------------------------------------
  // Completed members
  // ---------------------------------------------------------------------------

  // Find the lowest completed member in two registered steps, first per segment
  always_comb begin
    for (int k = 0; k < NumSegs; k++) begin
      seg_any[k] = 1'b0;
      seg_idx[k] = '0;
      for (int b = SegW - 1; b >= 0; b--) begin
        if (ready_q[k*SegW+b]) begin
          seg_any[k] = 1'b1;
          seg_idx[k] = SegIdxW'(b);
        end
      end
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_pos   = '0;
    for (int k = NumSegs - 1; k >= 0; k--) begin
      if (seg_any_q[k]) begin
        pick_valid = 1'b1;
        pick_pos   = PosW'(k * SegW) | PosW'(seg_idx_q[k]);
      end
    end
  end

  // A load clears its ready bit and the start of a run clears them all, so the segment result
  // captured at either edge is stale
  assign cand_load = (state_q == CtxRun) && !rx_cand_valid_q && !bad_q &&
                     (slot_ready_q || (seg_ok_q && pick_valid));
  assign n_src_inc = walk_step && (walk_read || walk_slot);
  assign n_out_inc = walk_step && walk_read;
  assign n_out_dec = rd_cpl_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      seg_any_q <= '0;
      seg_idx_q <= '0;
      seg_ok_q <= 1'b0;
      rx_cand_valid_q <= 1'b0;
      rx_cand_slot_q <= 1'b0;
      rx_cand_pos_q <= '0;
      n_src_q <= '0;
      n_sent_q <= '0;
      n_out_q <= '0;
      last_sent_q <= 1'b0;
    end else begin
      seg_any_q <= seg_any;
      seg_idx_q <= seg_idx;
      seg_ok_q  <= !cand_load && (state_q == CtxRun);
      if (run_start) begin
        ready_q <= '0;
        rx_cand_valid_q <= 1'b0;
        n_src_q <= '0;
        n_sent_q <= '0;
        n_out_q <= '0;
        last_sent_q <= 1'b0;
      end else begin
        if (rd_cpl_valid_i && rd_cpl_ok_i && !bad_q) begin
          ready_q[rd_cpl_pos_i] <= 1'b1;
        end
        if (cand_load) begin
          rx_cand_valid_q <= 1'b1;
          rx_cand_slot_q  <= slot_ready_q;
          rx_cand_pos_q   <= pick_pos;
          if (!slot_ready_q) begin
            ready_q[pick_pos] <= 1'b0;
          end
        end
        if (rx_gnt_i) begin
          rx_cand_valid_q <= 1'b0;
          n_sent_q <= n_sent_q + 1'b1;
          if (rx_o.last) begin
            last_sent_q <= 1'b1;
          end
        end
        if (bad_q) begin
          rx_cand_valid_q <= 1'b0;
        end
        if (n_src_inc) begin
          n_src_q <= n_src_q + 1'b1;
        end
        if (n_out_inc && !n_out_dec) begin
          n_out_q <= n_out_q + 1'b1;
        end else if (n_out_dec && !n_out_inc) begin
          n_out_q <= n_out_q - 1'b1;
        end
      end
    end
  end

  // Hold the last XOR until the walk has counted every source
  assign last_ok = !walk_active_q && (n_sent_q + 1'b1 == n_src_q);
  assign real_want = rx_cand_valid_q && !bad_q && (last_ok || (n_sent_q + 1'b1 < n_src_q));

  // After a second erasure, close a started chain with an XOR of the scratch handle into itself
  assign scratch_want = (state_q == CtxRun) && bad_q && (n_sent_q != '0) && !last_sent_q &&
                        (n_out_q == '0);

  assign rx_want_o = real_want || scratch_want;
  assign rx_o.first = (n_sent_q == '0);
  assign rx_o.last = scratch_want || last_ok;
  assign rx_o.slot_source = !scratch_want && rx_cand_slot_q;
  assign rx_o.scratch = scratch_want;
  assign rx_o.pos = rx_cand_pos_q;

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------

  assign start_rec = (state_q == CtxRecData) && rec_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtxFree;
      req_q <= '0;
      qtr_q <= '0;
      group_q <= '0;
      base_q <= '0;
      size_q <= '0;
      self_pos_q <= '0;
      bad_q <= 1'b0;
      pad_sent_q <= 1'b0;
      pad_q <= '0;
      use_slot_q <= 1'b0;
      slot_q <= '0;
      slot_sel_q <= '0;
    end else begin
      pad_q <= '0;
      unique case (state_q)
        CtxFree: begin
          if (start_i) begin
            state_q <= CtxStart;
            req_q <= start_req_i;
            qtr_q <= start_qtr_i;
            group_q <= start_group_i;
            base_q <= start_base_i;
            size_q <= (start_group_i == LastGroup) ? PosCountW'(LastGroupSize) :
                                                     PosCountW'(GroupWidth);
            bad_q <= 1'b0;
            pad_sent_q <= 1'b0;
            use_slot_q <= 1'b0;
          end
        end
        CtxStart: begin
          // Wait one cycle, because the slot compare is registered from the request
          state_q <= CtxSlot;
        end
        CtxSlot: begin
          // Give up on a stripe its slot shows unprotected, whatever the record says. Pad an open
          // stripe once, then wait until its slot is released or held, and only then read the
          // record, because a release follows the record's unprotected flag. A held slot stands
          // in for the parity page even where the record lists the stripe.
          if (unprot_hit != '0) begin
            bad_q   <= 1'b1;
            state_q <= CtxDone;
          end else if (open_hit != '0) begin
            if (!pad_sent_q) begin
              pad_q <= pad_stream;
              pad_sent_q <= 1'b1;
            end
          end else begin
            state_q <= CtxRecAddr;
            use_slot_q <= (held_hit != '0);
            slot_q <= held_pick;
            slot_sel_q <= held_hit;
          end
        end
        CtxRecAddr: begin
          self_pos_q <= PosW'(req_q.addr.die - base_q);
          if (rec_ar_gnt_i) begin
            state_q <= CtxRecData;
          end
        end
        CtxRecData: begin
          // Read the record again after an error beat
          if (start_rec) begin
            state_q <= (rec_error_q || rec_beat_error_i) ? CtxRecAddr : CtxCheck;
          end
        end
        CtxCheck: begin
          if (check_bad) begin
            bad_q   <= 1'b1;
            state_q <= CtxDone;
          end else begin
            state_q <= CtxRun;
          end
        end
        CtxRun: begin
          if (slot_lost || (rd_cpl_valid_i && !rd_cpl_ok_i)) begin
            bad_q <= 1'b1;
          end
          if (rx_done_valid_i) begin
            bad_q   <= bad_q || rx_done_error_i || slot_lost;
            state_q <= CtxDone;
          end else if (bad_q && (n_sent_q == '0) && (n_out_q == '0)) begin
            state_q <= CtxDone;
          end
        end
        CtxDone: begin
          if (cpl_gnt_i) begin
            state_q <= CtxFree;
          end
        end
        default: begin
          state_q <= CtxFree;
        end
      endcase
    end
  end

  assign busy_o = (state_q != CtxFree);
  assign req_o = req_q;
  assign qtr_o = qtr_q;
  assign self_pos_o = self_pos_q;
  assign slot_o = slot_q;
  assign rec_ar_want_o = (state_q == CtxRecAddr);
  assign stripe_pad_o = pad_q;
  assign done_o = (state_q == CtxDone);
  assign ok_o = !bad_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_recon_ctx_rotation_in_beat, RotationOff + GroupPosW <= AxiDataW)
  `MDN_ASSERT_INIT(mdn_recon_ctx_group_fits, GroupWidth <= MaxGroupWidth)
  `MDN_ASSERT_INIT(mdn_recon_ctx_groups_listed, NumGroups <= MaxGroups)
  `MDN_ASSERT_INIT(mdn_recon_ctx_list_in_beats, AxiDataW % RecStripeW == 0)
  `MDN_ASSERT_INIT(mdn_recon_ctx_list_aligned, UnprotListLsb % RecStripeW == 0)
  `MDN_ASSERT_INIT(mdn_recon_ctx_count_in_beat, UnprotCountW <= AxiDataW)

  `MDN_ASSERT(mdn_recon_ctx_start_free, start_i |-> (state_q == CtxFree))
  `MDN_ASSERT(mdn_recon_ctx_listed_bad,
              (state_q == CtxCheck) && listed && !use_slot_q |=> (bad_q && done_o))
  `MDN_ASSERT(mdn_recon_ctx_beat_expected, rec_beat_valid_i |-> (state_q == CtxRecData))
  `MDN_ASSERT(mdn_recon_ctx_ar_gnt_wanted, rec_ar_gnt_i |-> rec_ar_want_o)
  `MDN_ASSERT(mdn_recon_ctx_rd_gnt_wanted, rd_gnt_i |-> rd_want_o)
  `MDN_ASSERT(mdn_recon_ctx_rx_gnt_wanted, rx_gnt_i |-> rx_want_o)
  `MDN_ASSERT(mdn_recon_ctx_cpl_gnt_done, cpl_gnt_i |-> done_o)
  `MDN_ASSERT(mdn_recon_ctx_cpl_outstanding,
              rd_cpl_valid_i |-> ((state_q == CtxRun) && (n_out_q != '0)))
  `MDN_ASSERT(mdn_recon_ctx_cpl_in_group, rd_cpl_valid_i |-> ({1'b0, rd_cpl_pos_i} < size_q))
  `MDN_ASSERT(mdn_recon_ctx_done_after_last,
              rx_done_valid_i |-> ((state_q == CtxRun) && last_sent_q))
  `MDN_ASSERT(mdn_recon_ctx_ready_in_group, (state_q == CtxRun) |-> ((ready_q & ~member_q) == '0))
  `MDN_ASSERT(mdn_recon_ctx_sent_bound, n_sent_q <= n_src_q)
  `MDN_ASSERT(mdn_recon_ctx_out_bound, n_out_q <= n_src_q)
  `MDN_ASSERT(mdn_recon_ctx_no_self_read, rd_want_o |-> (rd_pos_o != self_pos_q))
  `MDN_ASSERT(mdn_recon_ctx_last_once, last_sent_q |-> !rx_want_o)

endmodule
