// Program completion handling

`include "mdn_assert.svh"

module mdn_alloc_cpl
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Completions from the scheduler
    input  logic      prog_cpl_valid_i,
    output logic      prog_cpl_ready_o,
    input  prog_cpl_t prog_cpl_i,

    // Map updates still owed by accepted descriptors
    input logic [MapPendW-1:0] map_pending_i,
    input logic                map_acc_i,

    // Host XOR requests owed by the pages taken so far, and the oldest one not retired
    input logic [XorSeqW-1:0] xor_end_i,
    input logic [XorSeqW-1:0] xor_retired_i,

    // GC data pages issued, and the oldest GC XOR request not retired
    input logic               gc_issue_i,
    input logic [XorSeqW-1:0] gc_xor_end_i,
    input logic [XorSeqW-1:0] gc_xor_retired_i,

    // GC pages whose handles can go back to their pool
    output logic          gc_done_valid_o,
    input  logic          gc_done_ready_i,
    output gc_page_done_t gc_done_o,
    output logic          gc_pages_out_o,

    // Host completions and flushes
    output logic                wr_done_valid_o,
    input  logic                wr_done_ready_i,
    output wr_done_t            wr_done_o,
    input  logic                flush_done_valid_i,
    output logic                flush_done_ready_o,
    input  logic     [TagW-1:0] flush_tag_i,

    // Slots, flags and retired blocks
    input  logic               held_valid_i,
    input  logic               given_up_i,
    input  logic [NumDies-1:0] die_failed_mask_i,
    output logic               parity_die_gone_o,

    // Stripes whose parity the parity unit could not make
    input  logic          unprot_valid_i,
    output logic          unprot_ready_o,
    input  slot_stripe_t  unprot_stripe_i,
    output logic          slot_free_valid_o,
    input  logic          slot_free_ready_i,
    output slot_free_t    slot_free_o,
    output logic          flag_valid_o,
    input  logic          flag_ready_i,
    output sb_flag_t      flag_o,
    output logic          retire_valid_o,
    input  logic          retire_ready_i,
    output alloc_retire_t retire_o,

    // Failed data pages back to their stream
    output logic           [1:0] rewrite_valid_o,
    input  logic           [1:0] rewrite_ready_i,
    output alloc_rewrite_t       rewrite_o,

    // Finished completions reported to the streams
    output logic                      done_valid_o,
    output stream_e                   done_stream_o,
    output logic       [  BlockW-1:0] done_sb_o,
    output prog_kind_e                done_kind_o,
    output logic                      done_fail_o,
    output logic                      done_set_o,
    output logic       [PageSeqW-1:0] done_seq_o,

    // Error entries and status
    output logic       err_valid_o,
    output err_entry_t err_o,
    output logic       idle_o
);

  prog_cpl_t cpl_q;
  logic busy_q;
  logic slot_free_q;
  logic slot_hold_q;
  logic flag_q;
  logic flag_unprot_q;
  logic retire_q;
  logic retire_block_q;
  logic retire_unprot_q;
  logic [DieW-1:0] stripe_die_q;
  logic notice_q;
  logic notice_take;
  page_addr_t notice_addr;
  logic rewrite_q;
  logic err_valid_q;
  err_entry_t err_q;

  // Host completions waiting for their map updates and XOR reads
  logic [DoneCountW-1:0] wd_count;
  logic wd_head_map_wait;
  logic wd_head_xor_wait;
  logic flush_queued_q;

  logic take;
  logic fail;
  logic is_data;
  logic is_parity;
  logic [DieSpan-1:0] failed_span;
  logic parity_die_gone;
  logic all_done;
  logic needs_done;
  logic [HandleW-1:0] summary_offset;
  logic wd_space;
  logic wd_push_units;
  logic wd_push_flush;
  logic wd_push;
  logic wd_pop;
  wr_done_t wd_push_entry;
  logic [MapPendW-1:0] wd_push_map_left;

  // GC pages programmed and waiting for their XOR reads
  logic [GcDoneCountW-1:0] gd_count;
  gc_page_done_t gd_push_entry;
  logic gd_head_map_wait;
  logic gd_head_xor_wait;
  logic [GcPagesOutW-1:0] gc_pages_out_q;
  logic needs_gc_done;
  logic gd_space;
  logic gd_push;
  logic gd_pop;
  logic gc_cpl_take;

  assign take = prog_cpl_valid_i && prog_cpl_ready_o;
  assign fail = (prog_cpl_i.status != PS_OK);
  assign is_data = (prog_cpl_i.desc.kind == PK_DATA);
  assign is_parity = (prog_cpl_i.desc.kind == PK_PARITY);

  // Free the slot of a parity page whose die has failed, with no hold and no log entry. The
  // page is lost with the rest of that die, and a hold would keep the slot for good.
  assign failed_span = DieSpan'(die_failed_mask_i);
  assign parity_die_gone = (prog_cpl_i.status == PS_DIE_FAIL) ||
                           failed_span[prog_cpl_i.desc.addr.die[DieIdxW-1:0]];
  assign parity_die_gone_o = parity_die_gone;
  assign all_done = busy_q && !slot_free_q && !flag_q && !flag_unprot_q && !retire_q && !rewrite_q;
  assign needs_done = prog_cpl_valid_i && is_data && !fail &&
                      (prog_cpl_i.desc.stream == STREAM_HOST) && (prog_cpl_i.desc.unit_mask != '0);

  assign needs_gc_done = prog_cpl_valid_i && is_data && !fail &&
                         (prog_cpl_i.desc.stream == STREAM_GC) && (prog_cpl_i.desc.unit_mask != '0);

  // A host page that completes needs room in the wr_done queue, and a GC page in the GC queue
  assign wd_space = (wd_count != DoneCountW'(DoneQueueDepth));
  assign gd_space = (gd_count != GcDoneCountW'(GcDoneDepth));
  assign prog_cpl_ready_o = !busy_q && (wd_space || !needs_done) && (gd_space || !needs_gc_done);

  // Take an unprotected stripe when no completion is offered
  assign unprot_ready_o = !busy_q && !prog_cpl_valid_i;
  assign notice_take = unprot_valid_i && unprot_ready_o;

  always_comb begin
    notice_addr = '0;
    notice_addr.block = unprot_stripe_i.sb;
    notice_addr.page = unprot_stripe_i.row;
  end

  // Take one completion and work out what it owes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q <= '0;
      busy_q <= 1'b0;
      slot_free_q <= 1'b0;
      slot_hold_q <= 1'b0;
      flag_q <= 1'b0;
      flag_unprot_q <= 1'b0;
      retire_q <= 1'b0;
      retire_block_q <= 1'b0;
      retire_unprot_q <= 1'b0;
      stripe_die_q <= '0;
      notice_q <= 1'b0;
      rewrite_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      err_valid_q <= 1'b0;
      if (notice_take) begin
        cpl_q <= '0;
        cpl_q.desc.kind <= PK_PARITY;
        cpl_q.desc.stream <= unprot_stripe_i.stream;
        cpl_q.desc.addr <= notice_addr;
        busy_q <= 1'b1;
        notice_q <= 1'b1;
        slot_free_q <= 1'b0;
        slot_hold_q <= 1'b0;
        flag_q <= 1'b0;
        flag_unprot_q <= 1'b1;
        retire_q <= 1'b1;
        retire_block_q <= 1'b0;
        retire_unprot_q <= 1'b1;
        stripe_die_q <= unprot_stripe_i.group_base;
        rewrite_q <= 1'b0;
        err_valid_q <= 1'b1;
        err_q.src <= ERR_SRC_ALLOC;
        err_q.code <= ERR_UNPROTECTED;
        err_q.info <= 32'(notice_addr);
      end else if (take) begin
        notice_q <= 1'b0;
        retire_block_q <= 1'b1;
        retire_unprot_q <= 1'b0;
        stripe_die_q <= prog_cpl_i.desc.addr.die;
        cpl_q <= prog_cpl_i;
        busy_q <= 1'b1;
        slot_free_q <= 1'b0;
        slot_hold_q <= 1'b0;
        flag_q <= 1'b0;
        flag_unprot_q <= 1'b0;
        retire_q <= 1'b0;
        rewrite_q <= 1'b0;
        err_q.src <= ERR_SRC_ALLOC;
        err_q.info <= 32'(prog_cpl_i.desc.addr);

        // Data page that failed goes back for a rewrite
        if (is_data && fail) begin
          rewrite_q <= 1'b1;
          retire_q <= 1'b1;
          flag_q <= 1'b1;
          err_valid_q <= 1'b1;
          err_q.code <= ERR_PROG_FAIL;
        end

        // Parity page: free the slot, or hold it as the stripe's parity if no slot is held now.
        // The parity unit shows a hold from the cycle after its slot_free, and the next
        // completion cannot be taken before then. A held stripe is listed in its record too,
        // because the slot is lost at a reset. The slot of a stripe given up lacks a unit, so
        // it is freed and never held, and the entry already in the record stands.
        if (is_parity) begin
          slot_free_q <= 1'b1;
          if (fail && !parity_die_gone) begin
            retire_q <= 1'b1;
            flag_q <= 1'b1;
            err_valid_q <= 1'b1;
            if (given_up_i) begin
              err_q.code <= ERR_PARITY_FAIL;
            end else if (held_valid_i) begin
              flag_unprot_q <= 1'b1;
              retire_unprot_q <= 1'b1;
              err_q.code <= ERR_UNPROTECTED;
            end else begin
              slot_hold_q <= 1'b1;
              retire_unprot_q <= 1'b1;
              err_q.code <= ERR_PARITY_FAIL;
            end
          end
        end
      end else begin
        if (slot_free_valid_o && slot_free_ready_i) begin
          slot_free_q <= 1'b0;
        end
        if (flag_valid_o && flag_ready_i) begin
          if (flag_q) begin
            flag_q <= 1'b0;
          end else begin
            flag_unprot_q <= 1'b0;
          end
        end
        if (retire_valid_o && retire_ready_i) begin
          retire_q <= 1'b0;
        end
        if ((rewrite_valid_o & rewrite_ready_i) != '0) begin
          rewrite_q <= 1'b0;
        end
        if (all_done) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Queue completed host units and finished flushes in order
  assign wd_push_units = take && needs_done;
  assign wd_push_flush = flush_done_valid_i && !flush_queued_q && !take && wd_space;
  assign wd_push = wd_push_units || wd_push_flush;

  always_comb begin
    wd_push_entry = '0;
    if (wd_push_units) begin
      wd_push_entry.kind = WD_UNITS;
      wd_push_entry.mask = prog_cpl_i.desc.unit_mask;
      wd_push_entry.tag  = prog_cpl_i.desc.tag;
    end else begin
      wd_push_entry.kind   = WD_FLUSH;
      wd_push_entry.tag[0] = flush_tag_i;
    end
  end

  // A flush entry needs no map wait, because the units queued ahead of it waited already
  assign wd_push_map_left = wd_push_units ? map_pending_i - MapPendW'(map_acc_i) : '0;

  mdn_alloc_done_queue #(
      .Width  ($bits(wr_done_t)),
      .Depth  (DoneQueueDepth),
      .MapWait(1'b1)
  ) u_wr_done_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (wd_push),
      .push_data_i    (wd_push_entry),
      .push_map_left_i(wd_push_map_left),
      .push_xor_end_i (xor_end_i),
      .map_acc_i      (map_acc_i),
      .xor_retired_i  (xor_retired_i),
      .pop_valid_o    (wr_done_valid_o),
      .pop_ready_i    (wr_done_ready_i),
      .pop_data_o     (wr_done_o),
      .count_o        (wd_count),
      .head_map_wait_o(wd_head_map_wait),
      .head_xor_wait_o(wd_head_xor_wait)
  );

  assign wd_pop = wr_done_valid_o && wr_done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_queued_q <= 1'b0;
    end else begin
      if (wd_push_flush) begin
        flush_queued_q <= 1'b1;
      end
      if (flush_done_ready_o) begin
        flush_queued_q <= 1'b0;
      end
    end
  end

  // Hold the host stream until WD_FLUSH has left, so no unit overtakes the flush
  assign flush_done_ready_o = wd_pop && (wr_done_o.kind == WD_FLUSH);

  // Queue programmed GC pages until their XOR reads have retired, as host pages wait above. A
  // failed page keeps its handles for the rewrite, which reports again.
  assign gc_cpl_take = take && is_data && (prog_cpl_i.desc.stream == STREAM_GC);
  assign gd_push = take && needs_gc_done;

  assign gd_push_entry.handle = prog_cpl_i.desc.handle;
  assign gd_push_entry.unit_mask = prog_cpl_i.desc.unit_mask;

  mdn_alloc_done_queue #(
      .Width  ($bits(gc_page_done_t)),
      .Depth  (GcDoneDepth),
      .MapWait(1'b0)
  ) u_gc_done_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (gd_push),
      .push_data_i    (gd_push_entry),
      .push_map_left_i('0),
      .push_xor_end_i (gc_xor_end_i),
      .map_acc_i      (1'b0),
      .xor_retired_i  (gc_xor_retired_i),
      .pop_valid_o    (gc_done_valid_o),
      .pop_ready_i    (gc_done_ready_i),
      .pop_data_o     (gc_done_o),
      .count_o        (gd_count),
      .head_map_wait_o(gd_head_map_wait),
      .head_xor_wait_o(gd_head_xor_wait)
  );

  assign gd_pop = gc_done_valid_o && gc_done_ready_i;

  // Count GC pages from their descriptor until their handles have gone back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_pages_out_q <= '0;
    end else begin
      gc_pages_out_q <= gc_pages_out_q + GcPagesOutW'(gc_issue_i) -
          GcPagesOutW'(gc_cpl_take && !gd_push) - GcPagesOutW'(gd_pop);
    end
  end
  assign gc_pages_out_o = (gc_pages_out_q != '0);

  // Slot release and flags
  assign slot_free_valid_o = slot_free_q;
  assign slot_free_o.slot = cpl_q.desc.slot;
  assign slot_free_o.hold = slot_hold_q;

  assign flag_valid_o = flag_q || flag_unprot_q;
  assign flag_o.sb = cpl_q.desc.addr.block;
  assign flag_o.flag = flag_q ? SF_FAIL : SF_UNPROTECTED;

  assign retire_valid_o = retire_q;
  assign retire_o.sb = cpl_q.desc.addr.block;
  assign retire_o.die = cpl_q.desc.addr.die;
  assign retire_o.block_fail = retire_block_q;
  assign retire_o.unprotect = retire_unprot_q;
  assign retire_o.held = slot_hold_q;
  assign retire_o.row = cpl_q.desc.addr.page;
  assign retire_o.stripe_die = stripe_die_q;

  assign rewrite_valid_o[STREAM_HOST] = rewrite_q && (cpl_q.desc.stream == STREAM_HOST);
  assign rewrite_valid_o[STREAM_GC] = rewrite_q && (cpl_q.desc.stream == STREAM_GC);
  assign rewrite_o.pool_idx = cpl_q.desc.pool_idx;
  assign rewrite_o.addr = cpl_q.desc.addr;
  assign rewrite_o.page_seq = cpl_q.desc.page_seq;
  assign rewrite_o.unit_mask = cpl_q.desc.unit_mask;
  assign rewrite_o.handle = cpl_q.desc.handle;
  assign rewrite_o.tag = cpl_q.desc.tag;

  // Report the completion once everything it owes has gone out
  assign done_valid_o = all_done && !notice_q;
  assign done_stream_o = cpl_q.desc.stream;
  assign done_sb_o = cpl_q.desc.addr.block;
  assign done_kind_o = cpl_q.desc.kind;
  assign done_fail_o = (cpl_q.status != PS_OK) &&
                       (cpl_q.desc.kind == PK_DATA || cpl_q.desc.kind == PK_PARITY);
  assign summary_offset = cpl_q.desc.handle[0] - cfg_i.summary_handle_base;
  assign done_set_o = summary_offset[2];
  assign done_seq_o = cpl_q.desc.page_seq;

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  // Wait for the record engine too, so that a record update reaches the metadata unit before a
  // table save
  assign idle_o = !busy_q && (wd_count == '0) && (gd_count == '0) && retire_ready_i;

  logic unused_in;
  assign unused_in = ^{cfg_i, summary_offset, gd_head_map_wait, gd_head_xor_wait,
                       unprot_stripe_i.valid, unprot_stripe_i.held,
                       unprot_stripe_i.unprotected};

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_wr_done, wr_done_valid_o, wr_done_ready_i, wr_done_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_slot_free, slot_free_valid_o, slot_free_ready_i, slot_free_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_flag, flag_valid_o, flag_ready_i, flag_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_retire, retire_valid_o, retire_ready_i, retire_o)
  `MDN_ASSERT(mdn_alloc_cpl_one_rewrite, $onehot0(rewrite_valid_o))
  `MDN_ASSERT(mdn_alloc_cpl_one_held, slot_free_valid_o && slot_hold_q |-> !held_valid_i)
  `MDN_ASSERT_KNOWN(mdn_alloc_cpl_valid_known, prog_cpl_valid_i)
  `MDN_ASSERT(mdn_alloc_cpl_wd_room, wd_push |-> wd_space)
  `MDN_ASSERT(mdn_alloc_cpl_wd_one_push, !(wd_push_units && wd_push_flush))
  `MDN_ASSERT(mdn_alloc_cpl_flush_queued, flush_done_ready_o |-> flush_queued_q)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_cpl_gc_done, gc_done_valid_o, gc_done_ready_i, gc_done_o)
  `MDN_ASSERT(mdn_alloc_cpl_gd_room, gd_push |-> gd_space)
  `MDN_ASSERT(mdn_alloc_cpl_gc_pages_counted, (gc_cpl_take || gd_pop) |-> gc_pages_out_q != '0)
  `MDN_ASSERT(mdn_alloc_cpl_gc_pages_cover_queue, GcPagesOutW'(gd_count) <= gc_pages_out_q)

  `MDN_ASSERT(mdn_alloc_cpl_one_take, !(take && notice_take))
  `MDN_ASSERT(mdn_alloc_cpl_notice_stripe, unprot_valid_i |-> unprot_stripe_i.valid)
  `MDN_COVER(mdn_alloc_cpl_cover_notice, notice_take)
  `MDN_COVER(mdn_alloc_cpl_cover_hold, slot_free_valid_o && slot_free_ready_i && slot_hold_q)
  `MDN_COVER(mdn_alloc_cpl_cover_unprotected, flag_valid_o && flag_ready_i && !flag_q)
  `MDN_COVER(mdn_alloc_cpl_cover_map_wait, wd_count != '0 && wd_head_map_wait)
  `MDN_COVER(mdn_alloc_cpl_cover_xor_wait, wd_count != '0 && !wd_head_map_wait && wd_head_xor_wait)
  `MDN_COVER(mdn_alloc_cpl_cover_wd_full, !wd_space && prog_cpl_valid_i && needs_done)
  `MDN_COVER(mdn_alloc_cpl_cover_flush_wait,
             wd_count != '0 && wr_done_o.kind == WD_FLUSH && wd_head_xor_wait)

endmodule
