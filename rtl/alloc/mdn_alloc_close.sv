// Stream closing entries and outstanding work

`include "mdn_assert.svh"

module mdn_alloc_close
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Open superblock and its hand-off
    input  logic                cur_active_i,
    input  logic [  BlockW-1:0] open_sb_i,
    input  logic [   PageW-1:0] sum_row_i,
    input  logic [PageSeqW-1:0] data_pages_i,
    input  logic                handoff_wait_i,
    output logic                handoff_o,

    // Pages taken by the issue stage
    input logic        page_valid_i,
    input logic        page_ready_i,
    input alloc_page_t page_i,

    // Rewrites queued, and staged beats that could not be read
    input logic                        rw_push_i,
    input alloc_rewrite_t              rewrite_i,
    input logic                        answer_valid_i,
    input p2l_answer_t                 answer_i,
    input logic           [BlockW-1:0] held_sb_i,

    // Completions and cleared failures of this stream
    input logic                      done_valid_i,
    input logic       [  BlockW-1:0] done_sb_i,
    input prog_kind_e                done_kind_i,
    input logic                      done_fail_i,
    input logic       [PageSeqW-1:0] done_seq_i,
    input logic                      clear_acc_i,
    input logic       [  BlockW-1:0] clear_sb_i,

    // Superblock close
    output logic         close_req_o,
    output alloc_close_t close_o,
    input  logic         close_done_i,

    // Outstanding work
    output logic [       OutCountW-1:0]                cur_out_o,
    output logic [       OutCountW-1:0]                cur_rw_o,
    output logic [    ClosingSlots-1:0][OutCountW-1:0] cls_out_o,
    output logic [    ClosingSlots-1:0][OutCountW-1:0] cls_rw_o,
    output logic [    ClosingSlots-1:0]                cls_valid_o,
    output logic [       OutCountW-1:0]                old_data_o,
    output logic [StagingGuardSeqs-1:0][  OldLowW-1:0] old_low_o
);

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
  logic [ClosingSlots-1:0] cls_held_hit;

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
  logic handoff;
  logic unused_in;

  // Count programs and rewrites per superblock, and the data programs of older ones
  assign cur_inc = (page_valid_i && page_ready_i) ? 2'd1 + 2'(page_i.final_page) : 2'd0;
  assign cur_dec = done_valid_i && cur_active_i && done_sb_i == open_sb_i;
  // A failed data page leaves the data counts when its rewrite is queued, which comes before
  // its completion is reported
  assign data_inc = page_valid_i && page_ready_i && (page_i.kind == PK_DATA);
  assign data_dec = done_valid_i && (done_kind_i == PK_DATA) && !done_fail_i;
  assign cur_data_dec = (data_dec && cur_dec) || cur_rw_inc;
  assign old_data_dec = (data_dec && !cur_dec) || (rw_push_i && !cur_rw_inc);
  assign cur_rw_inc = rw_push_i && cur_active_i && rewrite_i.addr.block == open_sb_i;
  assign cur_rw_dec = clear_acc_i && cur_active_i && clear_sb_i == open_sb_i;
  assign cur_out_next = cur_out_q + OutCountW'(cur_inc) - OutCountW'(cur_dec);
  assign cur_data_next = cur_data_q + OutCountW'(data_inc) - OutCountW'(cur_data_dec);

  // Track the data pages at the lowest page_seq values one by one
  always_comb begin
    for (int s = 0; s < StagingGuardSeqs; s++) begin
      issue_low[s] = data_inc && (page_i.page_seq == PageSeqW'(s));
      done_low[s] = data_dec && (done_seq_i == PageSeqW'(s));
      push_low[s] = rw_push_i && (rewrite_i.page_seq == PageSeqW'(s));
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
      cls_rw_inc[c] = rw_push_i && cls_valid_q[c] && rewrite_i.addr.block == cls_q[c].sb &&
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

  assign handoff  = handoff_wait_i && cls_free;

  // A failed page whose staged beat could not be read keeps its units mapped to it, so its
  // superblock closes held and GC never relocates or erases it
  assign held_hit = answer_valid_i && answer_i.error;
  always_comb begin
    for (int c = 0; c < ClosingSlots; c++) begin
      cls_held_hit[c] = held_hit && cls_valid_q[c] && cls_q[c].sb == held_sb_i;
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
      if (held_hit && cur_active_i && held_sb_i == open_sb_i) begin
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
        cls_q[cls_free_idx].sb <= open_sb_i;
        cls_q[cls_free_idx].summary_row <= sum_row_i;
        cls_q[cls_free_idx].data_pages <= data_pages_i;
        cls_q[cls_free_idx].held <= cur_held_q || (held_hit && held_sb_i == open_sb_i);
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

  assign handoff_o = handoff;
  assign cur_out_o = cur_out_q;
  assign cur_rw_o = cur_rw_q;
  assign cls_out_o = cls_out_q;
  assign cls_rw_o = cls_rw_q;
  assign cls_valid_o = cls_valid_q;
  assign old_data_o = old_data_q;
  assign old_low_o = old_low_q;

  assign unused_in = ^{page_i, rewrite_i, answer_i};

  `MDN_ASSERT(mdn_alloc_stream_done_matches, done_valid_i |-> cur_dec || cls_dec != '0)
  `MDN_ASSERT(mdn_alloc_stream_clear_matches, clear_acc_i |-> cur_rw_dec || cls_rw_dec != '0)
  `MDN_ASSERT(mdn_alloc_stream_rewrite_matches, rw_push_i |-> cur_rw_inc || cls_rw_inc != '0)
  `MDN_ASSERT(mdn_alloc_stream_one_closing_match, $onehot0(cls_dec) && $onehot0(cls_rw_dec))
  `MDN_ASSERT(mdn_alloc_stream_no_underflow, !(cur_dec && cur_out_q == '0 && cur_inc == '0))
  `MDN_ASSERT(mdn_alloc_stream_data_within, cur_data_q <= cur_out_q)
  `MDN_ASSERT(mdn_alloc_stream_old_data_no_underflow, !(old_data_dec && old_data_q == '0))
  `MDN_ASSERT(mdn_alloc_stream_cur_data_no_underflow,
              !(cur_data_dec && cur_data_q == '0 && !data_inc))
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
  `MDN_ASSERT(mdn_alloc_stream_old_data_closing, old_data_q != '0 |-> cls_valid_q != '0)
  `MDN_ASSERT(mdn_alloc_stream_held_matches,
              held_hit |-> (cur_active_i && held_sb_i == open_sb_i) || cls_held_hit != '0)
  `MDN_ASSERT(mdn_alloc_close_handoff_free, handoff |-> !cls_valid_q[cls_free_idx])
  `MDN_ASSERT(mdn_alloc_close_done_expected, close_done_i |-> close_active_q)
  `MDN_ASSERT_KNOWN(mdn_alloc_close_req_known, {close_req_o, handoff_o})

  `MDN_COVER(mdn_alloc_stream_cover_two_closing, cls_valid_q == '1)
  `MDN_COVER(mdn_alloc_stream_cover_held_closing, cls_held_hit != '0)

endmodule
