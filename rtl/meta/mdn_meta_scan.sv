// Table scan and free candidate

`include "mdn_assert.svh"

module mdn_meta_scan
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Word read from the table in the previous cycle
    input logic                word_valid_i,
    input logic [WordIdxW-1:0] word_idx_i,
    input logic [  BlockW-1:0] word_base_i,
    input logic [ SbWordW-1:0] word_i,

    // Table command start, and a superblock leaving the free state
    input logic              restart_i,
    input logic              leave_valid_i,
    input logic [BlockW-1:0] leave_sb_i,

    // Scan beat for GC and the free candidate
    output logic                       scan_valid_o,
    output sb_scan_beat_t              scan_o,
    output logic                       free_cand_valid_o,
    output logic          [BlockW-1:0] free_cand_o,
    output logic                       busy_o
);

  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(SbWords - 1);
  localparam int unsigned EntryBitsW = SbPerWord * SbEntryW;
  localparam sb_entry_t PadEntry = '{
      valid_count: '0,
      erase_count: '0,
      state: SB_RETIRED,
      refresh: 1'b0,
      fail_flag: 1'b0,
      unprotected: 1'b0,
      left_open: 1'b0
  };

  logic sc_valid_q;
  logic [WordIdxW-1:0] sc_word_q;
  logic [BlockW-1:0] sc_base_q;
  sb_entry_t [SbPerWord-1:0] sc_entry_q;
  sb_entry_t [SbPerWord-1:0] rd_entry_masked;
  logic [SbPerWord-1:0] slot_live;
  logic unused_pad;

  // Minimum tree
  meta_cand_t leaf[SbPerWord];
  logic m1_valid_q;
  logic m1_first_q;
  logic m1_last_q;
  meta_cand_t m1_q[3];
  logic m2_valid_q;
  logic m2_first_q;
  logic m2_last_q;
  meta_cand_t m2_q[2];
  logic m3_valid_q;
  logic m3_first_q;
  logic m3_last_q;
  meta_cand_t m3_q;
  meta_cand_t best_q;
  meta_cand_t best_next;
  logic free_cand_valid_q;
  logic [BlockW-1:0] free_cand_q;

  function automatic logic cand_left_wins(logic left_found, logic [EraseCountW-1:0] left_count,
                                          logic right_found, logic [EraseCountW-1:0] right_count);
    return left_found && (!right_found || (left_count <= right_count));
  endfunction

  function automatic meta_cand_t cand_pick(meta_cand_t left, meta_cand_t right);
    return cand_left_wins(left.found, left.erase_count, right.found, right.erase_count) ? left :
        right;
  endfunction

  // Mark the entries past the last superblock retired
  for (genvar slot = 0; slot < SbPerWord; slot++) begin : gen_slot_live
    if (slot < LastWordSlots) begin : gen_live
      assign slot_live[slot] = 1'b1;
    end else begin : gen_pad
      assign slot_live[slot] = (word_idx_i != LastWord);
    end
    assign rd_entry_masked[slot] = slot_live[slot] ? word_i[slot*SbEntryW+:SbEntryW] : PadEntry;
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      sc_word_q  <= word_idx_i;
      sc_base_q  <= word_base_i;
      sc_entry_q <= rd_entry_masked;
    end
  end

  assign scan_valid_o = sc_valid_q;
  assign scan_o = '{word: sc_word_q, entry: sc_entry_q};

  // Minimum tree, one compare level per stage
  for (genvar slot = 0; slot < SbPerWord; slot++) begin : gen_leaf
    assign leaf[slot] = '{
            found: (sc_entry_q[slot].state == SB_FREE),
            erase_count: sc_entry_q[slot].erase_count,
            sb: sc_base_q + BlockW'(slot)
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= sc_valid_q;
      m2_valid_q <= m1_valid_q;
      m3_valid_q <= m2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sc_valid_q) begin
      m1_first_q <= (sc_word_q == '0);
      m1_last_q  <= (sc_word_q == LastWord);
      for (int unsigned pair = 0; pair < 3; pair++) begin
        m1_q[pair] <= cand_pick(leaf[2*pair], leaf[2*pair+1]);
      end
    end
    if (m1_valid_q) begin
      m2_first_q <= m1_first_q;
      m2_last_q <= m1_last_q;
      m2_q[0] <= cand_pick(m1_q[0], m1_q[1]);
      m2_q[1] <= m1_q[2];
    end
    if (m2_valid_q) begin
      m3_first_q <= m2_first_q;
      m3_last_q <= m2_last_q;
      m3_q <= cand_pick(m2_q[0], m2_q[1]);
    end
  end

  // Keep the pass minimum, earlier superblocks winning ties
  always_comb begin
    best_next = best_q;
    if (m3_first_q || (m3_q.found && (!best_q.found || (m3_q.erase_count < best_q.erase_count)))) begin
      best_next = m3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q <= '0;
      free_cand_valid_q <= 1'b0;
      free_cand_q <= '0;
    end else begin
      if (m3_valid_q) begin
        best_q <= best_next;
      end
      if (restart_i) begin
        free_cand_valid_q <= 1'b0;
      end else if (m3_valid_q && m3_last_q) begin
        free_cand_valid_q <= best_next.found;
        free_cand_q <= best_next.sb;
      end else if (leave_valid_i && (leave_sb_i == free_cand_q)) begin
        free_cand_valid_q <= 1'b0;
      end
    end
  end

  assign free_cand_valid_o = free_cand_valid_q;
  assign free_cand_o = free_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_valid_q <= 1'b0;
    end else begin
      sc_valid_q <= word_valid_i;
    end
  end

  assign busy_o = sc_valid_q || m1_valid_q || m2_valid_q || m3_valid_q;

  // Bits above the six entries are never read
  if (SbWordW > EntryBitsW) begin : gen_unused_pad
    assign unused_pad = ^word_i[SbWordW-1:EntryBitsW];
  end else begin : gen_no_pad
    assign unused_pad = 1'b0;
  end

  `MDN_ASSERT_KNOWN(mdn_meta_scan_known, scan_valid_o ? scan_o : '0)
  `MDN_ASSERT_KNOWN(mdn_meta_cand_known, {free_cand_valid_o, busy_o})
  `MDN_ASSERT(mdn_meta_free_cand_range,
              free_cand_valid_q |-> {1'b0, free_cand_q} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(mdn_meta_scan_order, scan_valid_o && $past(scan_valid_o)
                                   && (scan_o.word != '0) |-> scan_o.word == $past(scan_o.word)
                                   + 1'b1)

endmodule
