// Write stream control

`include "mdn_assert.svh"

module mdn_alloc_stream
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
#(
    parameter stream_e Stream = STREAM_HOST
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Units and flush markers
    input  logic                     unit_valid_i,
    output logic                     unit_ready_o,
    input  alloc_unit_t              unit_i,
    input  logic                     unit_flush_i,
    input  logic                     unit_allow_i,
    input  logic                     pad_req_i,
    input  logic                     stripe_pad_i,
    input  logic                     quiesce_hold_i,
    output logic                     flush_done_valid_o,
    input  logic                     flush_done_ready_i,
    output logic        [  TagW-1:0] flush_tag_o,
    input  logic                     close_die_valid_i,
    input  logic        [  DieW-1:0] close_die_i,
    input  logic                     member_failed_i,
    input  logic                     unprot_close_i,
    input  logic        [BlockW-1:0] unprot_sb_i,

    // Superblock open and close
    output logic                         open_req_o,
    input  logic                         open_done_i,
    input  logic         [   BlockW-1:0] open_sb_i,
    input  logic         [  NumDies-1:0] open_member_i,
    input  logic         [GroupPosW-1:0] open_rotation_i,
    output logic                         close_req_o,
    output alloc_close_t                 close_o,
    input  logic                         close_done_i,

    // Parity slot
    output logic             slot_want_o,
    input  logic             slot_grant_i,
    input  logic [SlotW-1:0] slot_i,

    // Placed pages
    output logic        page_valid_o,
    input  logic        page_ready_i,
    output alloc_page_t page_o,

    // Rewrites and their staged LBAs
    input  logic                          rewrite_valid_i,
    output logic                          rewrite_ready_o,
    input  alloc_rewrite_t                rewrite_i,
    output logic                          query_valid_o,
    input  logic                          query_ready_i,
    output logic           [PageSeqW-1:0] query_seq_o,
    input  logic                          answer_valid_i,
    input  p2l_answer_t                   answer_i,

    // Summary copies
    output logic         sum_valid_o,
    input  logic         sum_ready_i,
    output summary_req_t sum_o,
    input  logic         sum_done_i,

    // Completions and cleared failures of this stream
    input logic                      done_valid_i,
    input logic       [  BlockW-1:0] done_sb_i,
    input prog_kind_e                done_kind_i,
    input logic                      done_fail_i,
    input logic                      done_set_i,
    input logic       [PageSeqW-1:0] done_seq_i,
    input logic                      clear_acc_i,
    input logic       [  BlockW-1:0] clear_sb_i,

    // Status
    output logic               open_valid_o,
    output logic [ BlockW-1:0] open_sb_o,
    output logic [NumDies-1:0] open_member_o,
    output logic               idle_o,
    output logic               unit_waiting_o,
    output logic               evt_pad_page_o
);

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StOpen    = 3'd1,
    StScan    = 3'd2,
    StRun     = 3'd3,
    StHandoff = 3'd4
  } stream_state_e;

  localparam logic [PageW-1:0] LastRowIdx = PageW'(LastRow);
  localparam logic [HandleW-1:0] StreamHandleOffset = HandleW'(Stream * SummarySetHandles);
  localparam int unsigned FillW = 3;
  localparam int unsigned RewriteIdxW = $clog2(RewriteQueueDepth);
  localparam int unsigned RewriteCountW = $clog2(RewriteQueueDepth + 1);

  stream_state_e state_q;
  logic [BlockW-1:0] sb_q;
  logic [PageSeqW-1:0] page_seq_q;

  // Open page
  alloc_unit_t [SectorsPerPage-1:0] units_q;
  logic [FillW-1:0] count_q;
  logic pad_fill_q;
  logic [15:0] idle_timer_q;

  // Stripe and pad state
  logic stripe_slot_valid_q;
  logic [SlotW-1:0] stripe_slot_q;
  logic stripe_pad_q;
  logic sealed_q;
  logic seal;
  logic close_early_q;
  logic flush_q;
  logic flush_done_q;
  logic flush_reached;
  logic [TagW-1:0] flush_tag_q;

  // Summary row
  logic sum_mode_q;
  logic [PageW-1:0] sum_row_q;
  logic [PageSeqW-1:0] data_pages_q;
  logic [PageSeqW-1:0] sum_count_q;
  logic [PageSeqW-1:0] sum_idx_q;
  logic sum_pend_q;
  logic sum_have_q;
  logic [1:0] set_busy_q;

  // Placed page waiting for the issue stage
  logic out_valid_q;
  alloc_page_t out_q;

  // Outstanding work of the open and the closing superblock
  logic [OutCountW-1:0] cur_out_q;
  logic [OutCountW-1:0] cur_data_q;
  logic [OutCountW-1:0] old_data_q;
  logic [StagingGuardSeqs-1:0] cur_low_q;
  logic [StagingGuardSeqs-1:0][OldLowW-1:0] old_low_q;
  logic [OutCountW-1:0] cur_rw_q;
  logic [ClosingSlots-1:0] cls_valid_q;
  alloc_close_t [ClosingSlots-1:0] cls_q;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_out_q;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_rw_q;
  logic close_active_q;
  logic close_sel_q;
  logic cur_held_q;
  logic held_hit;
  logic [BlockW-1:0] held_sb;
  logic [ClosingSlots-1:0] cls_held_hit;

  // Rewrite queue with the staged LBAs of its entries
  alloc_rewrite_t [RewriteQueueDepth-1:0] rw_entry_q;
  logic [RewriteQueueDepth-1:0][SectorsPerPage-1:0][LbaW-1:0] rw_lba_q;
  logic [RewriteQueueDepth-1:0] rw_unknown_q;
  logic answer_blank;
  logic [RewriteIdxW-1:0] rw_head_q;
  logic [RewriteIdxW-1:0] rw_tail_q;
  logic [RewriteCountW-1:0] rw_count_q;
  logic [RewriteCountW-1:0] rw_fetched_q;
  logic query_sent_q;

  logic walk_ready;
  logic [NumDies-1:0] walk_member;
  logic [DieSpan-1:0] walk_member_span;
  logic slot_valid;
  logic [DieW-1:0] slot_die;
  logic [PageW-1:0] slot_row;
  logic slot_first;
  logic slot_last;
  logic [DieW-1:0] parity_die;
  logic row_touched;
  logic exhausted;
  logic walk_take;
  logic walk_jump;

  logic unused_in;
  logic rw_valid;
  logic rw_lba_valid;
  logic rw_pop;
  logic [RewriteIdxW-1:0] rw_fetch_idx;
  logic rw_push;
  logic rw_pending;
  logic rw_pending_old;
  logic staging_busy;
  logic staging_low;
  logic old_data_hit;

  logic cur_active;
  logic hold;
  logic page_full;
  logic data_unit_ok;
  logic flush_ok;
  logic unit_take;
  logic flush_take;
  logic run_free;
  logic in_sum_row;
  logic sum_page;
  logic cand_summary;
  logic cand_rewrite;
  logic cand_data;
  logic cand_pad;
  logic cand_any;
  logic place;
  logic at_boundary;
  logic entering;
  logic dead_end;
  logic enter_sum_normal;
  logic enter_sum_early;
  logic sum_row_end;
  logic handoff;
  logic rw_any;
  logic [SectorsPerPage-1:0] fill_mask;
  alloc_page_t page_next;
  logic [1:0] cur_inc;
  logic cur_dec;
  logic data_inc;
  logic data_dec;
  logic cur_data_dec;
  logic old_data_dec;
  logic [StagingGuardSeqs-1:0] issue_low;
  logic [StagingGuardSeqs-1:0] done_low;
  logic [StagingGuardSeqs-1:0] push_low;
  logic [StagingGuardSeqs-1:0] cur_low_next;
  logic [ClosingSlots-1:0] cls_dec;
  logic [ClosingSlots-1:0] cls_ready;
  logic cls_free;
  logic cls_free_idx;
  logic cur_rw_inc;
  logic [ClosingSlots-1:0] cls_rw_inc;
  logic cur_rw_dec;
  logic [ClosingSlots-1:0] cls_rw_dec;
  logic [OutCountW-1:0] cur_out_next;
  logic [OutCountW-1:0] cur_data_next;
  logic [OutCountW-1:0] cur_rw_next;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_out_next;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_rw_next;
  logic close_hit;
  logic fail_hit;
  logic unprot_hit;
  logic quiesce_hit;

  mdn_alloc_walk u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (open_done_i),
      .member_i     (open_member_i),
      .rotation_i   (open_rotation_i),
      .clear_i      (handoff),
      .ready_o      (walk_ready),
      .member_o     (walk_member),
      .slot_valid_o (slot_valid),
      .slot_die_o   (slot_die),
      .slot_row_o   (slot_row),
      .slot_first_o (slot_first),
      .slot_last_o  (slot_last),
      .parity_die_o (parity_die),
      .row_touched_o(row_touched),
      .exhausted_o  (exhausted),
      .take_i       (walk_take),
      .jump_i       (walk_jump)
  );

  // Queue failed pages in order. Entries from the head up to the fetch index have their LBAs.
  assign rewrite_ready_o = (rw_count_q != RewriteCountW'(RewriteQueueDepth));
  assign rw_push = rewrite_valid_i && rewrite_ready_o;
  assign rw_valid = (rw_count_q != '0);
  assign rw_lba_valid = (rw_fetched_q != '0);
  assign rw_fetch_idx = rw_head_q + RewriteIdxW'(rw_fetched_q);
  assign rw_any = rw_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_entry_q <= '0;
      rw_lba_q <= '0;
      rw_unknown_q <= '0;
      rw_head_q <= '0;
      rw_tail_q <= '0;
      rw_count_q <= '0;
      rw_fetched_q <= '0;
      query_sent_q <= 1'b0;
    end else begin
      if (rw_push) begin
        rw_entry_q[rw_tail_q] <= rewrite_i;
        rw_tail_q <= rw_tail_q + 1'b1;
      end
      if (rw_pop) begin
        rw_head_q <= rw_head_q + 1'b1;
      end
      rw_count_q <= rw_count_q + RewriteCountW'(rw_push) - RewriteCountW'(rw_pop);

      // Fetch the staged LBAs of each entry as soon as it arrives
      if (query_valid_o && query_ready_i) begin
        query_sent_q <= 1'b1;
      end
      // Keep no LBA of a beat that could not be read, so nothing maps a wrong one
      if (answer_valid_i) begin
        query_sent_q <= 1'b0;
        rw_lba_q[rw_fetch_idx] <= answer_i.error ? '1 : answer_i.lba;
        rw_unknown_q[rw_fetch_idx] <= answer_i.error || answer_blank;
      end
      rw_fetched_q <= rw_fetched_q + RewriteCountW'(answer_valid_i) - RewriteCountW'(rw_pop);
    end
  end

  // Treat a real unit staged as all ones as unknown. Only an unmapped rewrite stages one, and
  // it may fail again.
  always_comb begin
    answer_blank = 1'b0;
    for (int s = 0; s < SectorsPerPage; s++) begin
      if (rw_entry_q[rw_fetch_idx].unit_mask[s] && (answer_i.lba[s] == '1)) begin
        answer_blank = 1'b1;
      end
    end
  end

  assign query_valid_o = (rw_fetched_q != rw_count_q) && !query_sent_q;
  assign query_seq_o = rw_entry_q[rw_fetch_idx].page_seq;

  // Staging is one area per stream indexed by page_seq, so a new superblock would overwrite
  // the beats of an older one. Place no page that writes a beat while an older superblock
  // still has a data program that may fail, or a queued rewrite has not read its beat back.
  // Summary, pad and parity programs are not waited for, because no failure of theirs reads
  // staging.
  //
  // A failed page that waits at the completion stage for room in the queue has failed
  // already, so it no longer counts as a program that may fail. Only its own beat is kept
  // until it is queued. Counting it would make the queue wait on its own entry.
  //
  // Outstanding data pages of older superblocks at the lowest page_seq values are known one by
  // one, so a page placed there waits only for the page with the same page_seq.
  assign rw_pending = rewrite_valid_i && !rw_push;
  assign rw_pending_old = rw_pending && !(cur_active && rewrite_i.addr.block == sb_q);
  assign staging_low = (page_seq_q < PageSeqW'(StagingGuardSeqs));
  assign old_data_hit = staging_low ? (old_low_q[page_seq_q[StagingGuardW-1:0]] != '0) :
                                      (old_data_q != OutCountW'(rw_pending_old));
  assign staging_busy = old_data_hit || (rw_fetched_q != rw_count_q) ||
                        (rw_pending && rewrite_i.page_seq == page_seq_q);
  assign cur_active = (state_q == StScan) || (state_q == StRun) || (state_q == StHandoff);

  // Accept units while no pad or flush holds the stream
  assign hold = flush_q || close_early_q || stripe_pad_q;
  assign page_full = (count_q == FillW'(SectorsPerPage));
  assign data_unit_ok = !hold && !page_full && !pad_fill_q && unit_allow_i;
  assign flush_ok = !hold;
  assign unit_ready_o = unit_flush_i ? flush_ok : data_unit_ok;
  assign unit_take = unit_valid_i && !unit_flush_i && data_unit_ok;
  assign flush_take = unit_valid_i && unit_flush_i && flush_ok;

  // Choose what goes into the next data position
  assign run_free = (state_q == StRun) && !out_valid_q && slot_valid;
  assign in_sum_row = sum_mode_q && (slot_row == sum_row_q);
  assign sum_page = (sum_idx_q < sum_count_q);
  assign cand_summary = in_sum_row && (!sum_page || sum_have_q);
  assign cand_rewrite = !sum_mode_q && rw_lba_valid && !sealed_q;
  assign cand_data = !sum_mode_q && (page_full || (pad_fill_q && count_q != '0));
  assign cand_pad = !sum_mode_q && stripe_pad_q && !slot_first && count_q == '0 &&
                    (!rw_any || sealed_q);

  // Seal a padded stripe at its last page with real units: that page closes every quarter at the
  // parity unit, and the pad pages after it send no XOR requests. A rewrite that arrives later
  // waits for the next stripe. A page placed as the flush is taken seals too, because no unit
  // can follow the flush into the stripe.
  assign seal = (stripe_pad_q || flush_take) && !sealed_q && !sum_mode_q && !rw_any &&
                !cand_summary && !cand_rewrite;
  assign cand_any = cand_summary || (!staging_busy && (cand_rewrite || cand_data || cand_pad));
  assign place = run_free && cand_any && (!slot_first || stripe_slot_valid_q) && !entering;
  assign slot_want_o = run_free && cand_any && slot_first && !stripe_slot_valid_q && !entering;
  assign walk_take = place;

  // Enter the summary row at the last row or after an early close
  assign at_boundary = run_free && slot_first && !sum_mode_q;
  assign enter_sum_normal = at_boundary && (slot_row == LastRowIdx);
  assign enter_sum_early = at_boundary && !enter_sum_normal && close_early_q && !stripe_pad_q &&
                           count_q == '0 && !rw_any;
  assign entering = enter_sum_normal || enter_sum_early;
  assign walk_jump = enter_sum_early;

  // A superblock with no group of two members has no position at all
  assign dead_end = (state_q == StRun) && !sum_mode_q && exhausted && !out_valid_q;
  assign sum_row_end = sum_mode_q && (state_q == StRun) && !out_valid_q &&
                       (exhausted || (slot_valid && slot_row != sum_row_q));

  always_comb begin
    for (int s = 0; s < SectorsPerPage; s++) begin
      fill_mask[s] = (FillW'(s) < count_q);
    end
  end

  // Build the page for the current position
  always_comb begin
    page_next = '0;
    page_next.stream = Stream;
    page_next.addr.die = slot_die;
    page_next.addr.block = sb_q;
    page_next.addr.page = slot_row;
    page_next.slot = stripe_slot_q;
    page_next.page_seq = page_seq_q;
    page_next.first = slot_first;
    page_next.final_page = slot_last;
    page_next.xor_en = !sealed_q || sum_mode_q;
    page_next.xor_final = slot_last || seal;
    page_next.parity_die = parity_die;
    if (cand_summary) begin
      page_next.page_seq = sum_idx_q;
      if (sum_page) begin
        page_next.kind = PK_SUMMARY;
        for (int s = 0; s < SectorsPerPage; s++) begin
          page_next.handle[s] = cfg_i.summary_handle_base + StreamHandleOffset +
                                HandleW'({sum_idx_q[0], 2'(s)});
        end
      end else begin
        page_next.kind = PK_PAD;
        for (int s = 0; s < SectorsPerPage; s++) begin
          page_next.handle[s] = cfg_i.pad_handle;
        end
      end
    end else if (cand_rewrite) begin
      page_next.kind = PK_DATA;
      page_next.rewrite = 1'b1;
      page_next.unmapped = rw_unknown_q[rw_head_q];
      page_next.pool_idx = rw_entry_q[rw_head_q].pool_idx;
      page_next.fail_addr = rw_entry_q[rw_head_q].addr;
      page_next.p2l_en = 1'b1;
      page_next.unit_mask = rw_entry_q[rw_head_q].unit_mask;
      page_next.handle = rw_entry_q[rw_head_q].handle;
      page_next.tag = rw_entry_q[rw_head_q].tag;
      page_next.lba = rw_lba_q[rw_head_q];
    end else if (cand_data) begin
      page_next.kind = PK_DATA;
      page_next.p2l_en = 1'b1;
      page_next.unit_mask = fill_mask;
      for (int s = 0; s < SectorsPerPage; s++) begin
        page_next.handle[s] = fill_mask[s] ? units_q[s].handle : cfg_i.pad_handle;
        page_next.tag[s] = fill_mask[s] ? units_q[s].tag : '0;
        page_next.lba[s] = units_q[s].lba;
        page_next.aux[s] = units_q[s].aux;
        page_next.lost[s] = fill_mask[s] && units_q[s].lost;
      end
    end else begin
      page_next.kind   = PK_PAD;
      page_next.p2l_en = 1'b1;
      for (int s = 0; s < SectorsPerPage; s++) begin
        page_next.handle[s] = cfg_i.pad_handle;
      end
    end
  end

  assign rw_pop = place && cand_rewrite && !cand_summary;

  // Stream state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      sb_q <= '0;
      page_seq_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
      stripe_slot_valid_q <= 1'b0;
      stripe_slot_q <= '0;
      sealed_q <= 1'b0;
      sum_mode_q <= 1'b0;
      sum_row_q <= '0;
      data_pages_q <= '0;
      sum_count_q <= '0;
      sum_idx_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (count_q != '0 || rw_valid) begin
            state_q <= StOpen;
          end
        end
        StOpen: begin
          if (open_done_i) begin
            sb_q <= open_sb_i;
            page_seq_q <= '0;
            state_q <= StScan;
          end
        end
        StScan: begin
          if (walk_ready) begin
            state_q <= StRun;
          end
        end
        StRun: begin
          if (sum_row_end) begin
            state_q <= StHandoff;
          end
          if (dead_end) begin
            state_q <= StHandoff;
            sum_row_q <= '0;
            data_pages_q <= page_seq_q;
          end
        end
        default: begin
          if (handoff) begin
            state_q <= StIdle;
            sum_mode_q <= 1'b0;
          end
        end
      endcase

      if (page_valid_o && page_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (place) begin
        out_valid_q <= 1'b1;
        out_q <= page_next;
        if (cand_summary) begin
          sum_idx_q <= sum_idx_q + 1'b1;
        end else begin
          page_seq_q <= page_seq_q + 1'b1;
        end
        if (slot_last) begin
          stripe_slot_valid_q <= 1'b0;
        end
      end

      // Keep the seal until the stripe's last position is placed
      if (place && slot_last) begin
        sealed_q <= 1'b0;
      end else if (place && seal) begin
        sealed_q <= 1'b1;
      end
      if (slot_grant_i) begin
        stripe_slot_valid_q <= 1'b1;
        stripe_slot_q <= slot_i;
      end

      if (enter_sum_normal || enter_sum_early) begin
        sum_mode_q <= 1'b1;
        sum_row_q <= enter_sum_early && row_touched ? slot_row + 1'b1 : slot_row;
        data_pages_q <= page_seq_q;
        sum_count_q <= (page_seq_q + PageSeqW'((1 << SummaryShift) - 1)) >> SummaryShift;
        sum_idx_q <= '0;
      end
    end
  end

  // Open page and pad triggers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q <= '0;
      count_q <= '0;
      pad_fill_q <= 1'b0;
      idle_timer_q <= '0;
    end else begin
      if (place && cand_data && !cand_summary && !cand_rewrite) begin
        count_q <= '0;
        pad_fill_q <= 1'b0;
        idle_timer_q <= '0;
      end else begin
        if (unit_take) begin
          units_q[count_q[SectorW-1:0]] <= unit_i;
          count_q <= count_q + 1'b1;
        end
        if (count_q != '0 && !pad_fill_q) begin
          idle_timer_q <= idle_timer_q + 1'b1;
          if (idle_timer_q >= cfg_i.pad_idle || pad_req_i || stripe_pad_q) begin
            pad_fill_q <= 1'b1;
          end
        end
      end
    end
  end

  // Stripe pad, early close and flush
  assign walk_member_span = DieSpan'(walk_member);
  // A close request also closes a superblock that holds any other failed die, because the
  // rebuild walk cannot pass it and the die may wait in the rebuild queue for its own request
  assign close_hit = close_die_valid_i && cur_active && !sum_mode_q && !close_early_q &&
                     (walk_member_span[close_die_i[DieIdxW-1:0]] || member_failed_i);
  assign fail_hit = done_valid_i && done_fail_i && cur_active && !sum_mode_q && (done_sb_i == sb_q);
  assign unprot_hit = unprot_close_i && cur_active && !sum_mode_q && (unprot_sb_i == sb_q);
  // The GC stream closes on quiesce only once the GC unit has nothing more to place
  assign quiesce_hit = cfg_i.quiesce && (state_q == StRun) && !sum_mode_q && !close_early_q &&
                       !unit_valid_i && !quiesce_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stripe_pad_q <= 1'b0;
      close_early_q <= 1'b0;
      flush_q <= 1'b0;
      flush_tag_q <= '0;
    end else begin
      if (flush_take) begin
        flush_q <= 1'b1;
        flush_tag_q <= unit_i.tag;
      end
      if (flush_done_valid_o && flush_done_ready_i) begin
        flush_q <= 1'b0;
      end
      if (close_hit || fail_hit || unprot_hit || quiesce_hit) begin
        close_early_q <= 1'b1;
      end
      if (handoff) begin
        close_early_q <= 1'b0;
      end

      // Pad until the open stripe has its final page. Units and rewrites that wait past a summary
      // row or an idle stream keep the pad, so the stripe they go to in the next superblock is
      // padded too. A rewrite under a flush pads its stripe again, because the flush covers it.
      if (flush_take || stripe_pad_i || close_hit || fail_hit || unprot_hit || quiesce_hit ||
          (flush_q && rw_push)) begin
        stripe_pad_q <= 1'b1;
      end else if (stripe_pad_q && count_q == '0 && !rw_any) begin
        if (state_q == StIdle || sum_mode_q || (run_free && slot_first)) begin
          stripe_pad_q <= 1'b0;
        end
      end
    end
  end

  // Hold the flush completion once reached, because the summary row may start behind it
  assign flush_reached = flush_q && !stripe_pad_q && count_q == '0 && !rw_any &&
                         !out_valid_q && cur_out_q == '0 && cur_rw_q == '0 &&
                         cls_out_q == '0 && cls_rw_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_done_q <= 1'b0;
    end else if (flush_done_q) begin
      if (flush_done_ready_i) begin
        flush_done_q <= 1'b0;
      end
    end else if (flush_reached) begin
      flush_done_q <= 1'b1;
    end
  end

  assign flush_done_valid_o = flush_done_q;
  assign flush_tag_o = flush_tag_q;

  // Summary copies, one at a time, alternating between two handle sets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_pend_q <= 1'b0;
      sum_have_q <= 1'b0;
      set_busy_q <= '0;
    end else begin
      if (sum_valid_o && sum_ready_i) begin
        sum_pend_q <= 1'b1;
        set_busy_q[sum_idx_q[0]] <= 1'b1;
      end
      if (sum_done_i) begin
        sum_pend_q <= 1'b0;
        sum_have_q <= 1'b1;
      end
      if (place && cand_summary && sum_page) begin
        sum_have_q <= 1'b0;
      end
      if (done_valid_i && done_kind_i == PK_SUMMARY) begin
        set_busy_q[done_set_i] <= 1'b0;
      end
    end
  end

  assign sum_valid_o = sum_mode_q && (state_q == StRun) && sum_page && !sum_pend_q &&
                       !sum_have_q && !set_busy_q[sum_idx_q[0]];
  assign sum_o.stream = Stream;
  assign sum_o.sb = sb_q;
  assign sum_o.data_pages = data_pages_q;
  assign sum_o.summary_page = PageW'(sum_idx_q);
  assign sum_o.handle_base = cfg_i.summary_handle_base + StreamHandleOffset +
                             HandleW'({sum_idx_q[0], 2'b00});

  // Count programs and rewrites per superblock, and the data programs of older ones
  assign cur_inc = (page_valid_o && page_ready_i) ? 2'd1 + 2'(out_q.final_page) : 2'd0;
  assign cur_dec = done_valid_i && cur_active && done_sb_i == sb_q;
  // A failed data page leaves the data counts when its rewrite is queued, which comes before
  // its completion is reported
  assign data_inc = page_valid_o && page_ready_i && (out_q.kind == PK_DATA);
  assign data_dec = done_valid_i && (done_kind_i == PK_DATA) && !done_fail_i;
  assign cur_data_dec = (data_dec && cur_dec) || cur_rw_inc;
  assign old_data_dec = (data_dec && !cur_dec) || (rw_push && !cur_rw_inc);
  assign cur_rw_inc = rw_push && cur_active && rewrite_i.addr.block == sb_q;
  assign cur_rw_dec = clear_acc_i && cur_active && clear_sb_i == sb_q;
  assign cur_out_next = cur_out_q + OutCountW'(cur_inc) - OutCountW'(cur_dec);
  assign cur_data_next = cur_data_q + OutCountW'(data_inc) - OutCountW'(cur_data_dec);

  // Track the data pages at the lowest page_seq values one by one
  always_comb begin
    for (int s = 0; s < StagingGuardSeqs; s++) begin
      issue_low[s] = data_inc && (out_q.page_seq == PageSeqW'(s));
      done_low[s] = data_dec && (done_seq_i == PageSeqW'(s));
      push_low[s] = rw_push && (rewrite_i.page_seq == PageSeqW'(s));
      cur_low_next[s] = (cur_low_q[s] || issue_low[s]) &&
                        !((done_low[s] && cur_dec) || (push_low[s] && cur_rw_inc));
    end
  end
  assign cur_rw_next = cur_rw_q + OutCountW'(cur_rw_inc) - OutCountW'(cur_rw_dec);

  always_comb begin
    cls_free = 1'b0;
    cls_free_idx = 1'b0;
    for (int c = ClosingSlots - 1; c >= 0; c--) begin
      cls_dec[c] = done_valid_i && cls_valid_q[c] && done_sb_i == cls_q[c].sb && !cur_dec;
      cls_rw_inc[c] = rw_push && cls_valid_q[c] && rewrite_i.addr.block == cls_q[c].sb &&
                      !cur_rw_inc;
      cls_rw_dec[c] = clear_acc_i && cls_valid_q[c] && clear_sb_i == cls_q[c].sb && !cur_rw_dec;
      cls_out_next[c] = cls_out_q[c] - OutCountW'(cls_dec[c]);
      cls_rw_next[c] = cls_rw_q[c] + OutCountW'(cls_rw_inc[c]) - OutCountW'(cls_rw_dec[c]);
      cls_ready[c] = cls_valid_q[c] && cls_out_q[c] == '0 && cls_rw_q[c] == '0;
      if (!cls_valid_q[c]) begin
        cls_free = 1'b1;
        cls_free_idx = 1'(c);
      end
    end
  end

  assign handoff  = (state_q == StHandoff) && cls_free;

  // A failed page whose staged beat could not be read keeps its units mapped to it, so its
  // superblock closes held and GC never relocates or erases it
  assign held_hit = answer_valid_i && answer_i.error;
  assign held_sb  = rw_entry_q[rw_fetch_idx].addr.block;
  always_comb begin
    for (int c = 0; c < ClosingSlots; c++) begin
      cls_held_hit[c] = held_hit && cls_valid_q[c] && cls_q[c].sb == held_sb;
    end
  end

  // Move a finished superblock to a closing entry, which closes once its work is done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_out_q <= '0;
      cur_data_q <= '0;
      old_data_q <= '0;
      cur_low_q <= '0;
      old_low_q <= '0;
      cur_rw_q <= '0;
      cls_valid_q <= '0;
      cls_q <= '0;
      cls_out_q <= '0;
      cls_rw_q <= '0;
      close_active_q <= 1'b0;
      close_sel_q <= 1'b0;
      cur_held_q <= 1'b0;
    end else begin
      if (held_hit && cur_active && held_sb == sb_q) begin
        cur_held_q <= 1'b1;
      end
      for (int c = 0; c < ClosingSlots; c++) begin
        if (cls_held_hit[c]) begin
          cls_q[c].held <= 1'b1;
        end
      end
      cur_out_q  <= cur_out_next;
      cur_data_q <= cur_data_next;
      old_data_q <= old_data_q - OutCountW'(old_data_dec);
      cur_low_q  <= cur_low_next;
      for (int s = 0; s < StagingGuardSeqs; s++) begin
        old_low_q[s] <= old_low_q[s] -
            OldLowW'((done_low[s] && !cur_dec) || (push_low[s] && !cur_rw_inc));
      end
      cur_rw_q  <= cur_rw_next;
      cls_out_q <= cls_out_next;
      cls_rw_q  <= cls_rw_next;
      if (handoff) begin
        cls_valid_q[cls_free_idx] <= 1'b1;
        cls_q[cls_free_idx].sb <= sb_q;
        cls_q[cls_free_idx].summary_row <= sum_row_q;
        cls_q[cls_free_idx].data_pages <= data_pages_q;
        cls_q[cls_free_idx].held <= cur_held_q || (held_hit && held_sb == sb_q);
        cur_held_q <= 1'b0;
        cls_out_q[cls_free_idx] <= cur_out_next;
        cls_rw_q[cls_free_idx] <= cur_rw_next;
        cur_out_q <= '0;
        cur_data_q <= '0;
        old_data_q <= old_data_q + cur_data_next - OutCountW'(old_data_dec);
        cur_low_q <= '0;
        for (int s = 0; s < StagingGuardSeqs; s++) begin
          old_low_q[s] <= old_low_q[s] + OldLowW'(cur_low_next[s]) -
              OldLowW'((done_low[s] && !cur_dec) || (push_low[s] && !cur_rw_inc));
        end
        cur_rw_q <= '0;
      end
      if (close_active_q) begin
        if (close_done_i) begin
          close_active_q <= 1'b0;
          cls_valid_q[close_sel_q] <= 1'b0;
        end
      end else if (cls_ready != '0) begin
        close_active_q <= 1'b1;
        close_sel_q <= !cls_ready[0];
      end
    end
  end

  assign close_req_o = close_active_q;
  assign close_o = cls_q[close_sel_q];
  assign open_req_o = (state_q == StOpen);

  // Status
  assign page_valid_o = out_valid_q;
  assign page_o = out_q;
  assign open_valid_o = cur_active;
  assign open_sb_o = sb_q;
  assign open_member_o = walk_member;
  assign unit_waiting_o = (count_q != '0);
  assign idle_o = (count_q == '0) && !rw_any && !out_valid_q && cur_out_q == '0 &&
                  cur_rw_q == '0 && cls_out_q == '0 && cls_rw_q == '0 && !flush_q &&
                  !stripe_pad_q && !close_early_q && !sum_mode_q && (state_q != StHandoff) &&
                  (cls_valid_q == '0);
  assign evt_pad_page_o = place && cand_data && !cand_summary && !cand_rewrite && !page_full;

  assign unused_in = ^{cfg_i, close_die_i};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_page, page_valid_o, page_ready_i, page_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_sum, sum_valid_o, sum_ready_i, sum_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_query, query_valid_o, query_ready_i, query_seq_o)
  `MDN_ASSERT(mdn_alloc_stream_done_matches, done_valid_i |-> cur_dec || cls_dec != '0)
  `MDN_ASSERT(mdn_alloc_stream_clear_matches, clear_acc_i |-> cur_rw_dec || cls_rw_dec != '0)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_matches, rw_push |-> cur_rw_inc || cls_rw_inc != '0)
  `MDN_ASSERT(mdn_alloc_stream_one_closing_match, $onehot0(cls_dec) && $onehot0(cls_rw_dec))
  `MDN_ASSERT(mdn_alloc_stream_no_underflow, !(cur_dec && cur_out_q == '0 && cur_inc == '0))
  `MDN_ASSERT(mdn_alloc_stream_data_within, cur_data_q <= cur_out_q)
  `MDN_ASSERT(mdn_alloc_stream_old_data_no_underflow, !(old_data_dec && old_data_q == '0))
  `MDN_ASSERT(mdn_alloc_stream_cur_data_no_underflow,
              !(cur_data_dec && cur_data_q == '0 && !data_inc))
  `MDN_ASSERT(mdn_alloc_stream_pending_counted, rw_pending_old |-> old_data_q != '0)
  `MDN_ASSERT(mdn_alloc_stream_low_within_old, old_low_q != '0 |-> old_data_q != '0)
  for (genvar s = 0; s < StagingGuardSeqs; s++) begin : g_low_checks
    `MDN_ASSERT(mdn_alloc_stream_low_issue_once, issue_low[s] |-> !cur_low_q[s])
    `MDN_ASSERT(
        mdn_alloc_stream_low_cur_counted,
        (done_low[s] && cur_dec) || (push_low[s] && cur_rw_inc) |-> cur_low_q[s] || issue_low[s])
    `MDN_ASSERT(mdn_alloc_stream_low_old_counted,
                (done_low[s] && !cur_dec) || (push_low[s] && !cur_rw_inc) |-> old_low_q[s] != '0)
    `MDN_ASSERT(mdn_alloc_stream_low_old_range, old_low_q[s] <= OldLowW'(ClosingSlots))
  end
  `MDN_COVER(mdn_alloc_stream_cover_low_place, place && !cand_summary && old_data_q != '0)
  `MDN_ASSERT(mdn_alloc_stream_old_data_closing, old_data_q != '0 |-> cls_valid_q != '0)
  `MDN_ASSERT(mdn_alloc_stream_grant_wanted, slot_grant_i |-> slot_want_o)
  `MDN_ASSERT(mdn_alloc_stream_sum_done_expected, sum_done_i |-> sum_pend_q)
  `MDN_ASSERT(mdn_alloc_stream_answer_expected, answer_valid_i |-> query_sent_q)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_fetched, rw_pop |-> rw_lba_valid)
  `MDN_ASSERT(mdn_alloc_stream_held_matches,
              held_hit |-> (cur_active && held_sb == sb_q) || cls_held_hit != '0)
  `MDN_ASSERT(mdn_alloc_stream_fetch_range, rw_fetched_q <= rw_count_q)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_pointers,
              RewriteIdxW'(rw_tail_q - rw_head_q) == RewriteIdxW'(rw_count_q))
  `MDN_ASSERT(mdn_alloc_stream_staging_kept, place && !cand_summary |-> !staging_busy)
  `MDN_ASSERT(mdn_alloc_stream_sum_fits, place && in_sum_row && sum_page |-> sum_have_q)

  `MDN_COVER(mdn_alloc_stream_cover_rewrite, place && cand_rewrite && !cand_summary)
  `MDN_COVER(mdn_alloc_stream_cover_pad_page, place && cand_pad && !cand_data && !cand_rewrite)
  `MDN_COVER(mdn_alloc_stream_cover_sum_normal, enter_sum_normal)
  `MDN_COVER(mdn_alloc_stream_cover_sum_early, enter_sum_early && row_touched)
  `MDN_COVER(mdn_alloc_stream_cover_two_closing, cls_valid_q == '1)
  `MDN_COVER(mdn_alloc_stream_cover_dead_end, dead_end)
  `MDN_COVER(mdn_alloc_stream_cover_staging_wait, run_free && staging_busy && cand_data)
  `MDN_COVER(mdn_alloc_stream_cover_place_past_closing, place && !cand_summary && cls_out_q != '0)
  `MDN_COVER(mdn_alloc_stream_cover_unmapped_rewrite,
             place && cand_rewrite && !cand_summary && rw_unknown_q[rw_head_q])
  `MDN_COVER(mdn_alloc_stream_cover_two_fetched, rw_fetched_q > RewriteCountW'(1))
  `MDN_COVER(mdn_alloc_stream_cover_held_closing, cls_held_hit != '0)

  `MDN_ASSERT(mdn_alloc_stream_sealed_pads, place && sealed_q |-> cand_pad && !cand_data)
  `MDN_ASSERT(mdn_alloc_stream_sealed_in_pad, sealed_q |-> stripe_pad_q && !sum_mode_q)

endmodule
