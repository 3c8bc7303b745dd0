// Victim scan trees

`include "mdn_assert.svh"

module mdn_gc_scan
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Table scan of the metadata unit
    input logic          scan_valid_i,
    input sb_scan_beat_t scan_i,

    // Flagged superblocks first in the order of the next pass
    input logic flags_first_i,

    // Registered beat for the erase fence
    output logic                                  view_valid_o,
    output logic                                  view_first_o,
    output logic                                  view_last_o,
    output logic [   BlockW-1:0]                  view_base_o,
    output logic [SbPerWord-1:0][ValidCountW-1:0] view_count_o,

    // Result of each full pass
    output logic     pass_valid_o,
    output gc_pass_t pass_o
);

  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(SbWords - 1);

  // Stage 0: registered beat
  logic s0_valid_q;
  logic s0_first_q;
  logic s0_last_q;
  logic [WordIdxW-1:0] s0_word_q;
  logic s0_flags_first_q;
  sb_entry_t [SbPerWord-1:0] s0_entry_q;

  // Stage 1: first tree level
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  logic [BlockW-1:0] s1_base_q;
  gc_cand_t s1_norm_q[3];
  gc_cand_t s1_wl_q[3];
  gc_cand_t s1_max_q[3];
  gc_cand_t s1_min_q[3];
  logic [SbPerWord-1:0][ValidCountW-1:0] s1_count_q;

  // Stage 2: second tree level
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  logic [BlockW-1:0] s2_base_q;
  gc_cand_t s2_norm_q[2];
  gc_cand_t s2_wl_q[2];
  gc_cand_t s2_max_q[2];
  gc_cand_t s2_min_q[2];

  // Stage 3: word result
  logic s3_valid_q;
  logic s3_first_q;
  logic s3_last_q;
  logic [BlockW-1:0] s3_base_q;
  gc_cand_t s3_norm_q;
  gc_cand_t s3_wl_q;
  gc_cand_t s3_max_q;
  gc_cand_t s3_min_q;

  // Stage 4: pass accumulators
  gc_cand_t acc_norm_q;
  gc_cand_t acc_wl_q;
  gc_cand_t acc_max_q;
  gc_cand_t acc_min_q;
  logic [BlockW-1:0] acc_norm_sb_q;
  logic [BlockW-1:0] acc_wl_sb_q;
  logic acc_open_q;
  logic fold_done_q;

  gc_cand_t leaf_norm[SbPerWord];
  gc_cand_t leaf_wl[SbPerWord];
  gc_cand_t leaf_max[SbPerWord];
  gc_cand_t leaf_min[SbPerWord];
  gc_cand_t fold_norm;
  gc_cand_t fold_wl;
  gc_cand_t fold_max;
  gc_cand_t fold_min;
  logic [BlockW-1:0] fold_norm_sb;
  logic [BlockW-1:0] fold_wl_sb;
  logic [BlockW-1:0] word_norm_sb;
  logic [BlockW-1:0] word_wl_sb;
  logic [BlockW-1:0] word_base;
  logic take_norm;
  logic take_wl;
  logic take_max;
  logic take_min;

  // Victim order: flagged first, then valid count, then erase count
  function automatic logic norm_better(input gc_cand_t b, input gc_cand_t a);
    logic unused_slot;
    logic plain_lt;
    logic plain_eq;
    logic count_lt;
    logic count_eq;
    logic erase_lt;
    plain_lt = !b.plain && a.plain;
    plain_eq = b.plain == a.plain;
    count_lt = b.count < a.count;
    count_eq = b.count == a.count;
    erase_lt = b.erase < a.erase;
    unused_slot = ^{b.slot, a.slot, b.left_open, a.left_open};
    norm_better = b.valid && (!a.valid || plain_lt || (plain_eq && (count_lt || (count_eq && erase_lt))));
  endfunction

  function automatic logic erase_lower(input logic b_valid, input logic [EraseCountW-1:0] b_erase,
                                       input logic a_valid, input logic [EraseCountW-1:0] a_erase);
    erase_lower = b_valid && (!a_valid || (b_erase < a_erase));
  endfunction

  function automatic logic erase_higher(input logic b_valid, input logic [EraseCountW-1:0] b_erase,
                                        input logic a_valid, input logic [EraseCountW-1:0] a_erase);
    erase_higher = b_valid && (!a_valid || (b_erase > a_erase));
  endfunction

  // Register the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_first_q <= 1'b0;
      s0_last_q  <= 1'b0;
      s0_word_q  <= '0;
      s0_flags_first_q <= 1'b1;
    end else begin
      s0_valid_q <= scan_valid_i;
      s0_first_q <= scan_valid_i && (scan_i.word == '0);
      s0_last_q  <= scan_valid_i && (scan_i.word == LastWord);
      s0_word_q  <= scan_i.word;

      // Keep the order of a pass from its first word on
      if (scan_valid_i && (scan_i.word == '0)) begin
        s0_flags_first_q <= flags_first_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_valid_i) begin
      s0_entry_q <= scan_i.entry;
    end
  end

  // Build the leaves
  // A superblock that a table load left open is a candidate like a closed one. It is still open
  // in the table, so its claim and its relocation differ. A pass without the flag order counts
  // every candidate as plain.
  always_comb begin
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      leaf_norm[slot] = '{
          valid:
          (s0_entry_q[slot].state == SB_CLOSED) ||
          ((s0_entry_q[slot].state == SB_OPEN) && s0_entry_q[slot].left_open),
          plain:
          !(s0_flags_first_q && (
          s0_entry_q[slot].refresh || s0_entry_q[slot].fail_flag || s0_entry_q[slot].unprotected
          )),
          left_open: (s0_entry_q[slot].state == SB_OPEN),
          count: s0_entry_q[slot].valid_count,
          erase: s0_entry_q[slot].erase_count,
          slot: 3'(slot)
      };
      leaf_wl[slot] = leaf_norm[slot];
      leaf_max[slot] = leaf_norm[slot];
      leaf_max[slot].valid = (s0_entry_q[slot].state != SB_RETIRED);
      leaf_min[slot] = leaf_max[slot];
    end
  end

  // Reduce six to three
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s1_first_q <= s0_first_q;
      s1_last_q  <= s0_last_q;
    end
  end

  assign word_base = BlockW'({s0_word_q, 2'b00}) + BlockW'({s0_word_q, 1'b0});

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_base_q <= word_base;
      for (int unsigned pair = 0; pair < 3; pair++) begin
        s1_norm_q[pair] <= norm_better(
            leaf_norm[2*pair+1], leaf_norm[2*pair]
        ) ? leaf_norm[2*pair+1] : leaf_norm[2*pair];
        s1_wl_q[pair] <= erase_lower(
            leaf_wl[2*pair+1].valid,
            leaf_wl[2*pair+1].erase,
            leaf_wl[2*pair].valid,
            leaf_wl[2*pair].erase
        ) ? leaf_wl[2*pair+1] : leaf_wl[2*pair];
        s1_max_q[pair] <= erase_higher(
            leaf_max[2*pair+1].valid,
            leaf_max[2*pair+1].erase,
            leaf_max[2*pair].valid,
            leaf_max[2*pair].erase
        ) ? leaf_max[2*pair+1] : leaf_max[2*pair];
        s1_min_q[pair] <= erase_lower(
            leaf_min[2*pair+1].valid,
            leaf_min[2*pair+1].erase,
            leaf_min[2*pair].valid,
            leaf_min[2*pair].erase
        ) ? leaf_min[2*pair+1] : leaf_min[2*pair];
      end
      for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
        s1_count_q[slot] <= s0_entry_q[slot].valid_count;
      end
    end
  end

  // Reduce three to two
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_base_q <= s1_base_q;
      s2_norm_q[0] <= norm_better(s1_norm_q[1], s1_norm_q[0]) ? s1_norm_q[1] : s1_norm_q[0];
      s2_wl_q[0] <= erase_lower(
          s1_wl_q[1].valid, s1_wl_q[1].erase, s1_wl_q[0].valid, s1_wl_q[0].erase
      ) ? s1_wl_q[1] : s1_wl_q[0];
      s2_max_q[0] <= erase_higher(
          s1_max_q[1].valid, s1_max_q[1].erase, s1_max_q[0].valid, s1_max_q[0].erase
      ) ? s1_max_q[1] : s1_max_q[0];
      s2_min_q[0] <= erase_lower(
          s1_min_q[1].valid, s1_min_q[1].erase, s1_min_q[0].valid, s1_min_q[0].erase
      ) ? s1_min_q[1] : s1_min_q[0];
      s2_norm_q[1] <= s1_norm_q[2];
      s2_wl_q[1] <= s1_wl_q[2];
      s2_max_q[1] <= s1_max_q[2];
      s2_min_q[1] <= s1_min_q[2];
    end
  end

  // Reduce two to one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_first_q <= s2_first_q;
      s3_last_q  <= s2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_base_q <= s2_base_q;
      s3_norm_q <= norm_better(s2_norm_q[1], s2_norm_q[0]) ? s2_norm_q[1] : s2_norm_q[0];
      s3_wl_q <= erase_lower(
          s2_wl_q[1].valid, s2_wl_q[1].erase, s2_wl_q[0].valid, s2_wl_q[0].erase
      ) ? s2_wl_q[1] : s2_wl_q[0];
      s3_max_q <= erase_higher(
          s2_max_q[1].valid, s2_max_q[1].erase, s2_max_q[0].valid, s2_max_q[0].erase
      ) ? s2_max_q[1] : s2_max_q[0];
      s3_min_q <= erase_lower(
          s2_min_q[1].valid, s2_min_q[1].erase, s2_min_q[0].valid, s2_min_q[0].erase
      ) ? s2_min_q[1] : s2_min_q[0];
    end
  end

  // Fold the word into the pass; the accumulator always holds lower indices, so it wins ties
  assign word_norm_sb = s3_base_q + BlockW'(s3_norm_q.slot);
  assign word_wl_sb = s3_base_q + BlockW'(s3_wl_q.slot);
  assign take_norm = s3_first_q || !acc_open_q || norm_better(s3_norm_q, acc_norm_q);
  assign take_wl = s3_first_q || !acc_open_q || erase_lower(
      s3_wl_q.valid, s3_wl_q.erase, acc_wl_q.valid, acc_wl_q.erase
  );
  assign take_max = s3_first_q || !acc_open_q || erase_higher(
      s3_max_q.valid, s3_max_q.erase, acc_max_q.valid, acc_max_q.erase
  );
  assign take_min = s3_first_q || !acc_open_q || erase_lower(
      s3_min_q.valid, s3_min_q.erase, acc_min_q.valid, acc_min_q.erase
  );
  assign fold_norm = take_norm ? s3_norm_q : acc_norm_q;
  assign fold_wl = take_wl ? s3_wl_q : acc_wl_q;
  assign fold_max = take_max ? s3_max_q : acc_max_q;
  assign fold_min = take_min ? s3_min_q : acc_min_q;
  assign fold_norm_sb = take_norm ? word_norm_sb : acc_norm_sb_q;
  assign fold_wl_sb = take_wl ? word_wl_sb : acc_wl_sb_q;

  // Keep the pass; a pass counts only when it started at word 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q  <= 1'b0;
      fold_done_q <= 1'b0;
      acc_norm_q  <= '0;
      acc_wl_q    <= '0;
      acc_max_q   <= '0;
      acc_min_q   <= '0;
    end else begin
      fold_done_q <= 1'b0;
      if (s3_valid_q) begin
        acc_norm_q <= fold_norm;
        acc_wl_q   <= fold_wl;
        acc_max_q  <= fold_max;
        acc_min_q  <= fold_min;
        if (s3_first_q) begin
          acc_open_q  <= !s3_last_q;
          fold_done_q <= s3_last_q;
        end else if (s3_last_q) begin
          acc_open_q  <= 1'b0;
          fold_done_q <= acc_open_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      acc_norm_sb_q <= fold_norm_sb;
      acc_wl_sb_q   <= fold_wl_sb;
    end
  end

  // Publish the pass
  assign pass_valid_o = fold_done_q;
  assign pass_o = '{
          normal_valid: acc_norm_q.valid,
          normal_sb: acc_norm_sb_q,
          normal_flagged: !acc_norm_q.plain,
          normal_left_open: acc_norm_q.left_open,
          normal_count: acc_norm_q.count,
          wl_valid: acc_wl_q.valid,
          wl_sb: acc_wl_sb_q,
          wl_left_open: acc_wl_q.left_open,
          wl_count: acc_wl_q.count,
          wear_valid: acc_max_q.valid && acc_min_q.valid,
          wear_max: acc_max_q.erase,
          wear_min: acc_min_q.erase
      };

  // Beat view for the erase fence
  assign view_valid_o = s1_valid_q;
  assign view_first_o = s1_first_q;
  assign view_last_o  = s1_last_q;
  assign view_base_o  = s1_base_q;
  assign view_count_o = s1_count_q;

  `MDN_ASSERT_KNOWN(mdn_gc_scan_valid_known, scan_valid_i)
  `MDN_ASSERT(mdn_gc_scan_pass_one_cycle, pass_valid_o |=> !pass_valid_o)
  if (SbWords < (1 << WordIdxW)) begin : gen_word_range
    `MDN_ASSERT(mdn_gc_scan_word_range, scan_valid_i |-> scan_i.word <= LastWord)
  end

endmodule
