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
  // Pad the GC page only on request. Its units come as source reads and reconstructions
  // complete, often further apart than PAD_IDLE, and a page padded early wastes GC space that
  // the victims' reserve does not count.
  localparam bit IdlePad = (Stream == STREAM_HOST);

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
  logic [OutCountW-1:0] cur_out;
  logic [OutCountW-1:0] cur_rw;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_out;
  logic [ClosingSlots-1:0][OutCountW-1:0] cls_rw;
  logic [ClosingSlots-1:0] cls_valid;
  logic [OutCountW-1:0] old_data;
  logic [StagingGuardSeqs-1:0][OldLowW-1:0] old_low;
  logic [BlockW-1:0] held_sb;

  // Rewrite queue head
  alloc_rewrite_t rw_head;
  logic [SectorsPerPage-1:0][LbaW-1:0] rw_head_lba;
  logic rw_head_unknown;
  logic rw_fetching;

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

  // Queue failed pages in order and fetch their staged LBAs
  mdn_alloc_rewrite u_rewrite (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rewrite_valid_i(rewrite_valid_i),
      .rewrite_ready_o(rewrite_ready_o),
      .rewrite_i      (rewrite_i),
      .query_valid_o  (query_valid_o),
      .query_ready_i  (query_ready_i),
      .query_seq_o    (query_seq_o),
      .answer_valid_i (answer_valid_i),
      .answer_i       (answer_i),
      .push_o         (rw_push),
      .pop_i          (rw_pop),
      .valid_o        (rw_valid),
      .lba_valid_o    (rw_lba_valid),
      .fetching_o     (rw_fetching),
      .head_o         (rw_head),
      .head_lba_o     (rw_head_lba),
      .head_unknown_o (rw_head_unknown),
      .held_sb_o      (held_sb)
  );

  assign rw_any = rw_valid;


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
  assign old_data_hit = staging_low ? (old_low[page_seq_q[StagingGuardW-1:0]] != '0) :
                                      (old_data != OutCountW'(rw_pending_old));
  assign staging_busy = old_data_hit || rw_fetching ||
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
      page_next.unmapped = rw_head_unknown;
      page_next.pool_idx = rw_head.pool_idx;
      page_next.fail_addr = rw_head.addr;
      page_next.p2l_en = 1'b1;
      page_next.unit_mask = rw_head.unit_mask;
      page_next.handle = rw_head.handle;
      page_next.tag = rw_head.tag;
      page_next.lba = rw_head_lba;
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
          if ((IdlePad && idle_timer_q >= cfg_i.pad_idle) || pad_req_i || stripe_pad_q) begin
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
                         !out_valid_q && cur_out == '0 && cur_rw == '0 &&
                         cls_out == '0 && cls_rw == '0;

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

  // Move a finished superblock to a closing entry, which closes once its work is done
  mdn_alloc_close u_close (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cur_active_i  (cur_active),
      .open_sb_i     (sb_q),
      .sum_row_i     (sum_row_q),
      .data_pages_i  (data_pages_q),
      .handoff_wait_i(state_q == StHandoff),
      .handoff_o     (handoff),
      .page_valid_i  (page_valid_o),
      .page_ready_i  (page_ready_i),
      .page_i        (out_q),
      .rw_push_i     (rw_push),
      .rewrite_i     (rewrite_i),
      .answer_valid_i(answer_valid_i),
      .answer_i      (answer_i),
      .held_sb_i     (held_sb),
      .done_valid_i  (done_valid_i),
      .done_sb_i     (done_sb_i),
      .done_kind_i   (done_kind_i),
      .done_fail_i   (done_fail_i),
      .done_seq_i    (done_seq_i),
      .clear_acc_i   (clear_acc_i),
      .clear_sb_i    (clear_sb_i),
      .close_req_o   (close_req_o),
      .close_o       (close_o),
      .close_done_i  (close_done_i),
      .cur_out_o     (cur_out),
      .cur_rw_o      (cur_rw),
      .cls_out_o     (cls_out),
      .cls_rw_o      (cls_rw),
      .cls_valid_o   (cls_valid),
      .old_data_o    (old_data),
      .old_low_o     (old_low)
  );

  assign open_req_o = (state_q == StOpen);

  // Status
  assign page_valid_o = out_valid_q;
  assign page_o = out_q;
  assign open_valid_o = cur_active;
  assign open_sb_o = sb_q;
  assign open_member_o = walk_member;
  assign unit_waiting_o = (count_q != '0);
  assign idle_o = (count_q == '0) && !rw_any && !out_valid_q && cur_out == '0 &&
                  cur_rw == '0 && cls_out == '0 && cls_rw == '0 && !flush_q &&
                  !stripe_pad_q && !close_early_q && !sum_mode_q && (state_q != StHandoff) &&
                  (cls_valid == '0);
  assign evt_pad_page_o = place && cand_data && !cand_summary && !cand_rewrite && !page_full;

  assign unused_in = ^{cfg_i, close_die_i, rw_head};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_page, page_valid_o, page_ready_i, page_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_stream_sum, sum_valid_o, sum_ready_i, sum_o)
  `MDN_ASSERT(mdn_alloc_stream_pending_counted, rw_pending_old |-> old_data != '0)
  `MDN_COVER(mdn_alloc_stream_cover_low_place, place && !cand_summary && old_data != '0)
  `MDN_ASSERT(mdn_alloc_stream_grant_wanted, slot_grant_i |-> slot_want_o)
  `MDN_ASSERT(mdn_alloc_stream_sum_done_expected, sum_done_i |-> sum_pend_q)
  `MDN_ASSERT(mdn_alloc_stream_staging_kept, place && !cand_summary |-> !staging_busy)
  `MDN_ASSERT(mdn_alloc_stream_sum_fits, place && in_sum_row && sum_page |-> sum_have_q)

  `MDN_COVER(mdn_alloc_stream_cover_rewrite, place && cand_rewrite && !cand_summary)
  `MDN_COVER(mdn_alloc_stream_cover_pad_page, place && cand_pad && !cand_data && !cand_rewrite)
  `MDN_COVER(mdn_alloc_stream_cover_sum_normal, enter_sum_normal)
  `MDN_COVER(mdn_alloc_stream_cover_sum_early, enter_sum_early && row_touched)
  `MDN_COVER(mdn_alloc_stream_cover_dead_end, dead_end)
  `MDN_COVER(mdn_alloc_stream_cover_staging_wait, run_free && staging_busy && cand_data)
  `MDN_COVER(mdn_alloc_stream_cover_place_past_closing, place && !cand_summary && cls_out != '0)
  `MDN_COVER(mdn_alloc_stream_cover_unmapped_rewrite,
             place && cand_rewrite && !cand_summary && rw_head_unknown)

  `MDN_ASSERT(mdn_alloc_stream_sealed_pads, place && sealed_q |-> cand_pad && !cand_data)
  `MDN_ASSERT(mdn_alloc_stream_sealed_in_pad, sealed_q |-> stripe_pad_q && !sum_mode_q)

endmodule
