// Superblock table image engine

`include "mdn_assert.svh"

module mdn_meta_image
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Table commands
    input  logic       table_cmd_valid_i,
    input  table_cmd_e table_cmd_i,
    output logic       table_busy_o,
    output logic       table_ready_o,
    output logic       table_done_o,

    // Command state for the operation pipeline and the RAM port
    output table_state_e                tstate_o,
    output logic         [WordIdxW-1:0] tptr_o,
    input  logic                        pipe_busy_i,
    output logic                        image_live_o,
    output logic                        count_start_o,
    input  logic                        count_end_i,

    // Table RAM reads and loaded words
    output logic               save_rd_o,
    output logic               mark_rd_o,
    output logic [SbWordW-1:0] load_word_o,
    input  logic [SbWordW-1:0] ram_rdata_i,

    // Record marks of superblocks left open
    output logic                mark_want_o,
    output logic                mark_push_o,
    output logic [  BlockW-1:0] mark_base_o,
    output logic [SlotIdxW-1:0] mark_slot_o,
    input  logic                retire_push_ready_i,
    input  logic                retire_valid_i,
    input  logic                rec_write_busy_i,

    // Free count
    input  logic            leaves_free_i,
    input  logic            enters_free_i,
    output logic [BlockW:0] free_count_o,

    // Table image transfer
    output logic               img_load_start_o,
    output logic               img_save_start_o,
    input  logic               img_load_valid_i,
    input  logic [SbWordW-1:0] img_load_word_i,
    output logic               img_save_valid_o,
    input  logic               img_save_ready_i,
    output logic [SbWordW-1:0] img_save_word_o,
    input  logic               img_done_i,
    input  logic               img_error_i
);

  localparam int unsigned EntryBitsW = SbPerWord * SbEntryW;
  localparam int unsigned PadBitsW = SbWordW - EntryBitsW;
  localparam int unsigned FreeCountW = BlockW + 1;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(SbWords - 1);
  localparam int unsigned StateLsb = 4;
  localparam int unsigned StateW = $bits(sb_state_e);
  localparam sb_entry_t LeftOpenMask = '{
      valid_count: '0,
      erase_count: '0,
      state: SB_FREE,
      refresh: 1'b0,
      fail_flag: 1'b0,
      unprotected: 1'b0,
      left_open: 1'b1
  };

  // Free count
  logic [FreeCountW-1:0] free_count_q;

  // Table commands
  table_state_e tstate_q;
  table_cmd_e cmd_q;
  logic table_ready_q;
  logic table_done_q;
  logic [WordIdxW-1:0] tptr_q;
  logic tptr_last;
  logic [FreeCountW-1:0] load_free_q;
  logic [SlotIdxW-1:0] load_word_free;
  sb_state_e load_state;
  logic [SbWordW-1:0] load_word;
  logic save_rd;
  logic save_pending_q;
  logic save_full_q;
  logic save_all_read_q;
  logic img_load_start_q;
  logic img_save_start_q;
  logic image_live_q;
  logic count_start_q;

  // Save tags and record marks of superblocks left open
  logic [SbPerWord-1:0] save_tags;
  logic [SbPerWord-1:0] load_tags;
  logic load_open_q;
  logic mark_rd;
  logic mark_pending_q;
  logic mark_held_q;
  logic mark_all_read_q;
  logic mark_word_done;
  logic [SbPerWord-1:0] mark_mask_q;
  logic [BlockW-1:0] mark_base_q;
  logic [SlotIdxW-1:0] mark_slot;
  logic mark_want;
  logic mark_push;
  logic mark_done;

  // Count free superblocks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= '0;
    end else if ((tstate_q == T_INIT) && tptr_last) begin
      free_count_q <= FreeCountW'(NumBlocks);
    end else if ((tstate_q == T_LOAD) && img_done_i) begin
      free_count_q <= load_free_q;
    end else if (leaves_free_i) begin
      free_count_q <= free_count_q - 1'b1;
    end else if (enters_free_i) begin
      free_count_q <= free_count_q + 1'b1;
    end
  end

  assign free_count_o = free_count_q;

  // Settle the entries of a loaded word that a reset left in mid-operation. A relocation lost at
  // the reset starts again from closed, or from open for a superblock left open. An open
  // superblock has no stream after the reset and no summary row, so it is kept open, marked left
  // open for GC to relocate from the L2P table, and flagged unprotected, because a stripe of it
  // has no parity. Every count starts at zero and is counted again from the L2P table, because
  // the image's counts include map updates that the reset took from the L2P table in DRAM.
  always_comb begin
    load_word = img_load_word_i;
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      sb_entry_t entry;
      entry = sb_entry_t'(img_load_word_i[slot*SbEntryW+:SbEntryW]);
      entry.valid_count = '0;
      if (entry.state == SB_RELOCATING) begin
        entry.state = entry.left_open ? SB_OPEN : SB_CLOSED;
      end
      if (entry.state == SB_OPEN) begin
        entry.left_open   = 1'b1;
        entry.unprotected = 1'b1;
      end
      load_word[slot*SbEntryW+:SbEntryW] = entry;
    end
    load_word[SbWordW-1:EntryBitsW] = PadBitsW'(load_tags);
  end

  // Count the free entries of a loaded word
  always_comb begin
    load_word_free = '0;
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      load_state = sb_state_e'(img_load_word_i[slot*SbEntryW+StateLsb+:$bits(sb_state_e)]);
      if (((slot < LastWordSlots) || (tptr_q != LastWord)) && (load_state == SB_FREE)) begin
        load_word_free = load_word_free + 1'b1;
      end
    end
  end

  // Tag every open entry of each saved word in the spare bits of the word. A stream can place a
  // page after the word is read and the reset can come before that stripe's parity, so no state
  // of the parity slots at the save clears the tag. A superblock left open by an earlier load
  // gets no new pages, so its tag was settled by that load.
  always_comb begin
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      save_tags[slot] = (sb_state_e'(ram_rdata_i[slot*SbEntryW+StateLsb+:StateW]) == SB_OPEN) &&
          ((ram_rdata_i[slot*SbEntryW+:SbEntryW] & LeftOpenMask) == '0);
    end
  end

  assign img_save_word_o = {PadBitsW'(save_tags), ram_rdata_i[EntryBitsW-1:0]};

  // Keep the tags of a loaded word's open entries, leaving out the unused slots of the last word
  always_comb begin
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      load_tags[slot] = img_load_word_i[EntryBitsW+slot] &&
          (sb_state_e'(img_load_word_i[slot*SbEntryW+StateLsb+:StateW]) == SB_OPEN) &&
          ((slot < LastWordSlots) || !tptr_last);
    end
  end

  // Note whether a load has tagged entries, so that only then are records marked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q <= 1'b0;
    end else if (tstate_q == T_DRAIN) begin
      load_open_q <= 1'b0;
    end else if ((tstate_q == T_LOAD) && img_load_valid_i && (load_tags != '0)) begin
      load_open_q <= 1'b1;
    end
  end

  // Mark the record of every tagged superblock, one table word at a time. The record's count goes
  // above the list size, so that reconstruction takes each stripe as unprotected, because a
  // stripe that was open at the reset has no parity on NAND.
  assign mark_rd = (tstate_q == T_MARK) && !mark_held_q && !mark_all_read_q;
  assign mark_want = (mark_mask_q != '0);
  assign mark_push = mark_want && retire_push_ready_i;
  assign mark_word_done = mark_held_q && !mark_pending_q && !mark_want;
  assign mark_done = (tstate_q == T_MARK) && mark_all_read_q && !retire_valid_i &&
                     !rec_write_busy_i;

  always_comb begin
    mark_slot = '0;
    for (int slot = SbPerWord - 1; slot >= 0; slot--) begin
      if (mark_mask_q[slot]) begin
        mark_slot = SlotIdxW'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pending_q <= 1'b0;
      mark_held_q <= 1'b0;
      mark_all_read_q <= 1'b0;
      mark_mask_q <= '0;
      mark_base_q <= '0;
    end else begin
      mark_pending_q <= mark_rd;
      if (tstate_q != T_MARK) begin
        mark_held_q <= 1'b0;
        mark_all_read_q <= 1'b0;
        mark_base_q <= '0;
      end else if (mark_rd) begin
        mark_held_q <= 1'b1;
      end else if (mark_word_done) begin
        mark_held_q <= 1'b0;
        mark_all_read_q <= tptr_last;
        mark_base_q <= mark_base_q + BlockW'(SbPerWord);
      end
      if (mark_pending_q) begin
        mark_mask_q <= ram_rdata_i[EntryBitsW+:SbPerWord];
      end else if (mark_push) begin
        mark_mask_q <= mark_mask_q & ~(SbPerWord'(1) << mark_slot);
      end
    end
  end

  // Run table commands once the scan pipeline is empty, so no old pass publishes afterwards
  assign tptr_last = (tptr_q == LastWord);
  assign save_rd   = (tstate_q == T_SAVE) && !save_all_read_q && !save_pending_q && !save_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tstate_q <= T_IDLE;
      cmd_q <= TBL_INIT;
      table_ready_q <= 1'b0;
      table_done_q <= 1'b0;
      tptr_q <= '0;
      load_free_q <= '0;
      save_pending_q <= 1'b0;
      save_full_q <= 1'b0;
      save_all_read_q <= 1'b0;
      img_load_start_q <= 1'b0;
      img_save_start_q <= 1'b0;
      image_live_q <= 1'b0;
      count_start_q <= 1'b0;
    end else begin
      table_done_q <= 1'b0;
      count_start_q <= 1'b0;
      img_load_start_q <= 1'b0;
      img_save_start_q <= 1'b0;
      save_pending_q <= save_rd;
      if (save_pending_q) begin
        save_full_q <= 1'b1;
      end else if (img_save_ready_i) begin
        save_full_q <= 1'b0;
      end
      unique case (tstate_q)
        T_IDLE: begin
          if (table_cmd_valid_i) begin
            cmd_q <= table_cmd_i;
            tstate_q <= T_DRAIN;
          end
        end
        T_DRAIN: begin
          if (!pipe_busy_i) begin
            tptr_q <= '0;
            load_free_q <= '0;
            save_all_read_q <= 1'b0;
            unique case (cmd_q)
              TBL_INIT: begin
                table_ready_q <= 1'b0;
                image_live_q <= 1'b0;
                tstate_q <= T_INIT;
              end
              TBL_LOAD: begin
                table_ready_q <= 1'b0;
                image_live_q <= 1'b0;
                img_load_start_q <= 1'b1;
                tstate_q <= T_LOAD;
              end
              TBL_SAVE: begin
                img_save_start_q <= 1'b1;
                tstate_q <= T_SAVE;
              end
              default: begin
                table_done_q <= 1'b1;
                tstate_q <= T_IDLE;
              end
            endcase
          end
        end
        T_INIT: begin
          tptr_q <= tptr_q + 1'b1;
          if (tptr_last) begin
            table_ready_q <= 1'b1;
            table_done_q <= 1'b1;
            tstate_q <= T_IDLE;
          end
        end
        T_LOAD: begin
          if (img_load_valid_i) begin
            tptr_q <= tptr_q + 1'b1;
            load_free_q <= load_free_q + FreeCountW'(load_word_free);
          end
          if (img_done_i && !img_error_i) begin
            count_start_q <= 1'b1;
            tstate_q <= T_COUNT;
          end else if (img_done_i) begin
            table_done_q <= 1'b1;
            tstate_q <= T_IDLE;
          end
        end
        T_COUNT: begin
          if (count_end_i && !count_start_q && !img_error_i && load_open_q) begin
            tptr_q   <= '0;
            tstate_q <= T_MARK;
          end else if (count_end_i && !count_start_q) begin
            table_ready_q <= !img_error_i;
            image_live_q <= !img_error_i;
            table_done_q <= 1'b1;
            tstate_q <= T_IDLE;
          end
        end
        T_MARK: begin
          if (mark_word_done) begin
            tptr_q <= tptr_q + 1'b1;
          end
          if (mark_done) begin
            table_ready_q <= !img_error_i;
            image_live_q <= !img_error_i;
            table_done_q <= 1'b1;
            tstate_q <= T_IDLE;
          end
        end
        T_SAVE: begin
          if (save_rd) begin
            tptr_q <= tptr_q + 1'b1;
            save_all_read_q <= tptr_last;
          end
          if (img_done_i) begin
            image_live_q <= !img_error_i;
            table_done_q <= 1'b1;
            tstate_q <= T_IDLE;
          end
        end
        default: begin
          tstate_q <= T_IDLE;
        end
      endcase
    end
  end

  // The RAM holds its read data until the next read, and none comes until the word is taken
  assign img_save_valid_o = save_full_q;

  assign img_load_start_o = img_load_start_q;
  assign img_save_start_o = img_save_start_q;

  assign table_busy_o = (tstate_q != T_IDLE);
  assign table_ready_o = table_ready_q;
  assign table_done_o = table_done_q;

  assign tstate_o = tstate_q;
  assign tptr_o = tptr_q;
  assign image_live_o = image_live_q;
  assign count_start_o = count_start_q;
  assign save_rd_o = save_rd;
  assign mark_rd_o = mark_rd;
  assign load_word_o = load_word;
  assign mark_want_o = mark_want;
  assign mark_push_o = mark_push;
  assign mark_base_o = mark_base_q;
  assign mark_slot_o = mark_slot;

  `MDN_ASSERT_INIT(mdn_meta_table_tag_room, PadBitsW >= SbPerWord)
  `MDN_ASSERT_INIT(mdn_meta_table_state_lsb, StateLsb == $bits(sb_entry_t)
                   - ValidCountW - EraseCountW - $bits(sb_state_e))
  `MDN_ASSERT_HANDSHAKE(mdn_meta_img_save, img_save_valid_o, img_save_ready_i, img_save_word_o)
  `MDN_ASSERT(mdn_meta_free_count_range, free_count_q <= FreeCountW'(NumBlocks))
  `MDN_ASSERT(mdn_meta_mark_not_ready, (tstate_q == T_MARK) |-> !table_ready_q)
  `MDN_ASSERT(mdn_meta_image_mark_one, mark_push |-> mark_mask_q[mark_slot])
  `MDN_ASSERT_KNOWN(mdn_meta_image_state_known, {tstate_q, table_ready_q, table_busy_o})
  `MDN_COVER(mdn_meta_cover_mark, mark_push)

endmodule
