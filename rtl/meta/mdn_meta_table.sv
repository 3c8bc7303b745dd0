// Superblock table

`include "mdn_assert.svh"

module mdn_meta_table
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Claims by test and set
    input  logic          claim_valid_i    [2],
    output logic          claim_ready_o    [2],
    input  sb_claim_t     claim_i          [2],
    output logic          claim_rsp_valid_o[2],
    input  logic          claim_rsp_ready_i[2],
    output sb_claim_rsp_t claim_rsp_o      [2],

    // Flags
    input  logic     flag_valid_i[2],
    output logic     flag_ready_o[2],
    input  sb_flag_t flag_i      [2],

    // Erase results
    input  logic       erased_valid_i,
    output logic       erased_ready_o,
    input  erase_cpl_t erased_i,

    // Combined valid-count deltas
    input  logic                     vc_valid_i,
    output logic                     vc_ready_o,
    input  logic        [BlockW-1:0] vc_sb_i,
    input  logic signed [DeltaW-1:0] vc_delta_i,

    // Erase failures for the record
    output logic         retire_valid_o,
    input  logic         retire_ready_i,
    output meta_retire_t retire_o,
    input  logic         rec_write_busy_i,

    // Erase failure event for the log
    output logic       err_valid_o,
    output err_entry_t err_o,

    // Free candidate, count and scan
    output logic                       free_cand_valid_o,
    output logic          [BlockW-1:0] free_cand_o,
    output logic          [  BlockW:0] free_count_o,
    output logic                       scan_valid_o,
    output sb_scan_beat_t              scan_o,

    // Table commands
    input  logic       table_cmd_valid_i,
    input  table_cmd_e table_cmd_i,
    output logic       table_busy_o,
    output logic       table_ready_o,
    output logic       table_done_o,

    // Table image transfer
    output logic               img_load_start_o,
    output logic               img_save_start_o,
    input  logic               img_load_valid_i,
    input  logic [SbWordW-1:0] img_load_word_i,
    output logic               img_save_valid_o,
    input  logic               img_save_ready_i,
    output logic [SbWordW-1:0] img_save_word_o,
    input  logic               img_done_i,
    input  logic               img_error_i,

    // Valid counts of a load from the L2P table
    output logic count_start_o,
    input  logic count_idle_i,

    // Image write-through
    output logic                sync_valid_o,
    output logic [WordIdxW-1:0] sync_word_idx_o,
    output logic [ SbWordW-1:0] sync_word_o,
    input  logic                sync_sent_i,
    input  logic                sync_b_valid_i,
    input  logic                sync_b_error_i
);

  localparam int unsigned NumSources = 6;
  localparam int unsigned SrcClaim0 = 0;
  localparam int unsigned SrcClaim1 = 1;
  localparam int unsigned SrcErased = 2;
  localparam int unsigned SrcFlag0 = 3;
  localparam int unsigned SrcFlag1 = 4;
  localparam int unsigned SrcVc = 5;
  localparam int unsigned EntryBitsW = SbPerWord * SbEntryW;
  localparam int unsigned PadBitsW = SbWordW - EntryBitsW;
  localparam int unsigned RamFlopBits = 1024;
  localparam int unsigned MacroWords = 256;
  localparam int unsigned BulkWords = (SbWords * SbWordW <= RamFlopBits) ? 0 :
      (SbWords / MacroWords) * MacroWords;
  localparam int unsigned TailWords = SbWords - BulkWords;
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(SbWords - 1);
  localparam logic [EraseCountW-1:0] EraseCountMax = '1;

  logic active_q;

  // Request arbitration
  logic [NumSources-1:0] src_req;
  logic [NumSources-1:0] src_gnt;
  logic src_accept;
  meta_op_t src_op;
  logic [1:0] claim_busy_q;
  logic retire_push_ready;
  logic retire_push;
  meta_retire_t retire_push_data;
  logic erase_fail_accept;
  logic [1:0] unused_retire_count;

  // Operation pipeline
  logic a_valid_q;
  meta_op_t a_op_q;
  logic a_free;
  logic a_to_l;
  logic [LocateProdW-1:0] a_prod;
  logic l_valid_q;
  meta_op_t l_op_q;
  logic [WordIdxW-1:0] l_word_q;
  logic [BlockW-1:0] l_slot_wide;
  logic unused_slot;
  logic [BlockW:0] l_word_first;
  logic l_issue;
  logic p1_valid_q;
  meta_op_t p1_op_q;
  logic [WordIdxW-1:0] p1_word_q;
  logic [SlotIdxW-1:0] p1_slot_q;
  logic p2_valid_q;
  meta_op_t p2_op_q;
  logic [WordIdxW-1:0] p2_word_q;
  logic [SlotIdxW-1:0] p2_slot_q;
  logic [SbWordW-1:0] p2_data_q;
  sb_entry_t [SbPerWord-1:0] p2_entries;
  sb_entry_t [SbPerWord-1:0] p2_new_entries;
  sb_entry_t p2_old;
  sb_entry_t p2_new;
  logic p2_granted;
  logic [SbWordW-1:0] p2_new_word;
  logic p2_leaves_free;
  logic p2_enters_free;

  // Image write-through
  logic image_live;
  logic sync_room;
  logic sync_busy;
  logic sync_push;
  logic sync_open;
  meta_sync_t sync_push_data;
  logic [1:0] sync_release;
  logic [SbPerWord-1:0] sync_tags;
  logic claim_hold_q[2];

  // Claim responses
  logic claim_rsp_valid_q[2];
  sb_claim_rsp_t claim_rsp_q[2];
  logic [1:0] rsp_valid_vec;
  logic [1:0] rsp_ready_vec;
  sb_claim_rsp_t [1:0] rsp_vec;

  // Table RAM port
  logic ram_req;
  logic ram_we;
  logic [WordIdxW-1:0] ram_addr;
  logic [SbWordW-1:0] ram_wdata;
  logic [SbWordW-1:0] ram_rdata;

  // Scan
  logic ops_enabled;
  logic op_can;
  logic scan_can;
  logic scan_issue;
  logic scan_turn_q;
  logic scan_restart;
  logic scan_busy;
  logic [WordIdxW-1:0] scan_ptr_q;
  logic [BlockW-1:0] scan_base_q;
  logic sp1_valid_q;
  logic [WordIdxW-1:0] sp1_word_q;
  logic [BlockW-1:0] sp1_base_q;
  logic scan_tree_busy;

  // Table commands and image transfer
  table_state_e tstate;
  logic table_ready;
  logic [WordIdxW-1:0] tptr;
  logic pipe_busy;
  logic save_rd;
  logic mark_rd;
  logic [SbWordW-1:0] load_word;
  logic mark_want;
  logic mark_push;
  logic [BlockW-1:0] mark_base;
  logic [SlotIdxW-1:0] mark_slot;

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Collect eligible requests
  assign src_req[SrcClaim0] = claim_valid_i[0] && !claim_busy_q[0];
  assign src_req[SrcClaim1] = claim_valid_i[1] && !claim_busy_q[1];
  assign src_req[SrcErased] = erased_valid_i && retire_push_ready && !mark_want;
  assign src_req[SrcFlag0] = flag_valid_i[0];
  assign src_req[SrcFlag1] = flag_valid_i[1];
  assign src_req[SrcVc] = vc_valid_i;

  mdn_rr_arb #(
      .N(NumSources)
  ) u_src_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .gnt_o    (src_gnt),
      .advance_i(src_accept)
  );

  assign a_free = !a_valid_q || a_to_l;
  assign src_accept = active_q && a_free && (src_gnt != '0);

  assign claim_ready_o[0] = active_q && a_free && src_gnt[SrcClaim0];
  assign claim_ready_o[1] = active_q && a_free && src_gnt[SrcClaim1];
  assign erased_ready_o = active_q && a_free && src_gnt[SrcErased];
  assign flag_ready_o[0] = active_q && a_free && src_gnt[SrcFlag0];
  assign flag_ready_o[1] = active_q && a_free && src_gnt[SrcFlag1];
  assign vc_ready_o = active_q && a_free && src_gnt[SrcVc];

  // Build the operation of the granted source
  always_comb begin
    src_op = '0;
    src_op.from_state = SB_FREE;
    src_op.to_state = SB_FREE;
    src_op.flag = SF_REFRESH;
    src_op.kind = OP_VC;
    if (src_gnt[SrcClaim0] || src_gnt[SrcClaim1]) begin
      src_op.kind = OP_CLAIM;
      src_op.port = src_gnt[SrcClaim1];
      src_op.sb = src_gnt[SrcClaim1] ? claim_i[1].sb : claim_i[0].sb;
      src_op.from_state = src_gnt[SrcClaim1] ? claim_i[1].from_state : claim_i[0].from_state;
      src_op.to_state = src_gnt[SrcClaim1] ? claim_i[1].to_state : claim_i[0].to_state;
    end else if (src_gnt[SrcErased]) begin
      src_op.kind = erased_i.ok ? OP_ERASE_OK : OP_ERASE_FAIL;
      src_op.sb   = erased_i.block;
    end else if (src_gnt[SrcFlag0] || src_gnt[SrcFlag1]) begin
      src_op.kind = OP_FLAG;
      src_op.sb   = src_gnt[SrcFlag1] ? flag_i[1].sb : flag_i[0].sb;
      src_op.flag = src_gnt[SrcFlag1] ? flag_i[1].flag : flag_i[0].flag;
    end else begin
      src_op.sb = vc_sb_i;
      src_op.delta = vc_delta_i;
    end
  end

  // Track claims waiting for their response
  for (genvar port = 0; port < 2; port++) begin : gen_claim_busy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_busy_q[port] <= 1'b0;
      end else if (claim_valid_i[port] && claim_ready_o[port]) begin
        claim_busy_q[port] <= 1'b1;
      end else if (claim_rsp_valid_o[port] && claim_rsp_ready_i[port]) begin
        claim_busy_q[port] <= 1'b0;
      end
    end
  end

  // Queue erase failures and superblocks left open for the record, and report the failures
  assign erase_fail_accept = erased_valid_i && erased_ready_o && !erased_i.ok;
  assign retire_push = erase_fail_accept || mark_push;

  always_comb begin
    if (mark_push) begin
      retire_push_data = '{sb: mark_base + BlockW'(mark_slot), die: '0, left_open: 1'b1};
    end else begin
      retire_push_data = '{sb: erased_i.block, die: erased_i.die, left_open: 1'b0};
    end
  end

  mdn_fifo #(
      .Width($bits(meta_retire_t)),
      .Depth(2)
  ) u_retire_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retire_push),
      .push_ready_o(retire_push_ready),
      .push_data_i (retire_push_data),
      .pop_valid_o (retire_valid_o),
      .pop_ready_i (retire_ready_i),
      .pop_data_o  (retire_o),
      .count_o     (unused_retire_count)
  );

  assign err_valid_o = erase_fail_accept;
  assign err_o = '{
          src: ERR_SRC_META,
          code: ERR_ERASE_FAIL,
          info: {12'd0, erased_i.die, erased_i.block}
      };

  // Stage A: accepted operation
  assign a_to_l = a_valid_q && (!l_valid_q || l_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= src_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (src_accept) begin
      a_op_q <= src_op;
    end
  end

  // Stage L: locate the word of the superblock
  assign a_prod = LocateProdW'(a_op_q.sb) * LocateProdW'(LocateMul);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
    end else if (!l_valid_q || l_issue) begin
      l_valid_q <= a_to_l;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_to_l) begin
      l_op_q   <= a_op_q;
      l_word_q <= WordIdxW'(a_prod >> LocateShift);
    end
  end

  // Share the port: writes first, then operations and scan in turn. The scan always takes the
  // cycle after an operation read, so two reads of one word never overlap a read-modify-write.
  assign ops_enabled = (table_ready && (tstate == T_IDLE)) || (tstate == T_COUNT);
  assign op_can = l_valid_q && ops_enabled && !p1_valid_q && !p2_valid_q && sync_room;
  assign scan_can = table_ready && (tstate == T_IDLE) && !p2_valid_q;
  assign l_issue = op_can && (!scan_can || !scan_turn_q);
  assign scan_issue = scan_can && !l_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_turn_q <= 1'b0;
    end else if (l_issue) begin
      scan_turn_q <= 1'b1;
    end else if (scan_issue) begin
      scan_turn_q <= 1'b0;
    end
  end

  // Stage P1: read issued, slot from the word index
  assign l_slot_wide  = l_op_q.sb - BlockW'(l_word_q) * BlockW'(SbPerWord);
  assign unused_slot  = ^l_slot_wide[BlockW-1:SlotIdxW];
  assign l_word_first = (BlockW + 1)'(l_word_q) * (BlockW + 1)'(SbPerWord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= l_issue;
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l_issue) begin
      p1_op_q   <= l_op_q;
      p1_word_q <= l_word_q;
      p1_slot_q <= SlotIdxW'(l_slot_wide);
    end
    if (p1_valid_q) begin
      p2_op_q   <= p1_op_q;
      p2_word_q <= p1_word_q;
      p2_slot_q <= p1_slot_q;
      p2_data_q <= ram_rdata;
    end
  end

  // Stage P2: modify the entry and write the word back
  assign p2_entries = p2_data_q[EntryBitsW-1:0];

  always_comb begin
    p2_old = p2_entries[0];
    for (int unsigned slot = 1; slot < SbPerWord; slot++) begin
      if (p2_slot_q == SlotIdxW'(slot)) begin
        p2_old = p2_entries[slot];
      end
    end
  end

  always_comb begin
    p2_new = p2_old;
    p2_granted = 1'b0;
    case (p2_op_q.kind)
      OP_VC: begin
        p2_new.valid_count = p2_old.valid_count + p2_op_q.delta[ValidCountW-1:0];
      end
      OP_CLAIM: begin
        p2_granted = (p2_old.state == p2_op_q.from_state);
        if (p2_granted) begin
          p2_new.state = p2_op_q.to_state;
        end
      end
      OP_FLAG: begin
        case (p2_op_q.flag)
          SF_REFRESH: p2_new.refresh = 1'b1;
          SF_FAIL: p2_new.fail_flag = 1'b1;
          SF_UNPROTECTED: p2_new.unprotected = 1'b1;
          default: ;
        endcase
      end
      OP_ERASE_OK: begin
        if (p2_old.erase_count != EraseCountMax) begin
          p2_new.erase_count = p2_old.erase_count + 1'b1;
        end
        p2_new.state = SB_FREE;
        p2_new.refresh = 1'b0;
        p2_new.fail_flag = 1'b0;
        p2_new.unprotected = 1'b0;
        p2_new.left_open = 1'b0;
      end
      // Keep a victim relocating after a failed member erase until its final result frees it,
      // so that a saved table image never holds it retired for good
      default: ;
    endcase
  end

  always_comb begin
    p2_new_entries = p2_entries;
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      if (p2_slot_q == SlotIdxW'(slot)) begin
        p2_new_entries[slot] = p2_new;
      end
    end
  end

  if (PadBitsW > 0) begin : gen_word_pad
    assign p2_new_word = {p2_data_q[SbWordW-1:EntryBitsW], p2_new_entries};
  end else begin : gen_word_full
    assign p2_new_word = p2_new_entries;
  end

  assign p2_leaves_free = p2_valid_q && (p2_old.state == SB_FREE) && (p2_new.state != SB_FREE);
  assign p2_enters_free = p2_valid_q && (p2_old.state != SB_FREE) && (p2_new.state == SB_FREE);

  // Write a word through to the image once a save or load has made one, for every state or flag
  // change. An open answers its claim only once the word is in DRAM, because the open's pages
  // can be named in the L2P table in DRAM as soon as they report.
  always_comb begin
    sync_push = 1'b0;
    if (p2_valid_q && image_live) begin
      unique case (p2_op_q.kind)
        OP_CLAIM: sync_push = p2_granted && (p2_op_q.from_state != p2_op_q.to_state);
        OP_FLAG: sync_push = (p2_new != p2_old);
        OP_ERASE_OK: sync_push = 1'b1;
        default: sync_push = 1'b0;
      endcase
    end
  end

  // Tag the open entries of the word as a save does
  always_comb begin
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      sync_tags[slot] = (p2_new_entries[slot].state == SB_OPEN) && !p2_new_entries[slot].left_open;
    end
  end

  assign sync_open = (p2_op_q.kind == OP_CLAIM) && (p2_op_q.from_state == SB_FREE) &&
                     (p2_op_q.to_state == SB_OPEN);
  assign sync_push_data = '{
          word_idx: p2_word_q,
          word: {PadBitsW'(sync_tags), p2_new_entries},
          hold: sync_open,
          port: p2_op_q.port
      };

  mdn_meta_sync u_sync (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (sync_push),
      .push_ready_o   (sync_room),
      .push_i         (sync_push_data),
      .sync_valid_o   (sync_valid_o),
      .sync_word_idx_o(sync_word_idx_o),
      .sync_word_o    (sync_word_o),
      .sync_sent_i    (sync_sent_i),
      .sync_b_valid_i (sync_b_valid_i),
      .sync_b_error_i (sync_b_error_i),
      .release_o      (sync_release),
      .busy_o         (sync_busy)
  );

  // Answer claims
  for (genvar port = 0; port < 2; port++) begin : gen_claim_rsp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_rsp_valid_q[port] <= 1'b0;
        claim_rsp_q[port] <= '0;
      end else if (p2_valid_q && (p2_op_q.kind == OP_CLAIM) && (p2_op_q.port == 1'(port))) begin
        claim_rsp_valid_q[port] <= 1'b1;
        claim_rsp_q[port] <= '{sb: p2_op_q.sb, granted: p2_granted};
      end else if (claim_rsp_ready_i[port] && !claim_hold_q[port]) begin
        claim_rsp_valid_q[port] <= 1'b0;
      end
    end

    // Hold the response of an open until its word is in the image
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        claim_hold_q[port] <= 1'b0;
      end else if (sync_push && sync_push_data.hold && (p2_op_q.port == 1'(port))) begin
        claim_hold_q[port] <= 1'b1;
      end else if (sync_release[port]) begin
        claim_hold_q[port] <= 1'b0;
      end
    end

    assign claim_rsp_valid_o[port] = claim_rsp_valid_q[port] && !claim_hold_q[port];
    assign claim_rsp_o[port] = claim_rsp_q[port];
    assign rsp_valid_vec[port] = claim_rsp_valid_o[port];
    assign rsp_ready_vec[port] = claim_rsp_ready_i[port];
    assign rsp_vec[port] = claim_rsp_q[port];
  end

  // Drive the table RAM
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if (p2_valid_q) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = p2_word_q;
      ram_wdata = p2_new_word;
    end else if (tstate == T_INIT) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = tptr;
    end else if (tstate == T_LOAD) begin
      ram_req = img_load_valid_i;
      ram_we = 1'b1;
      ram_addr = tptr;
      ram_wdata = load_word;
    end else if (save_rd) begin
      ram_req  = 1'b1;
      ram_addr = tptr;
    end else if (mark_rd) begin
      ram_req  = 1'b1;
      ram_addr = tptr;
    end else if (l_issue) begin
      ram_req  = 1'b1;
      ram_addr = l_word_q;
    end else if (scan_issue) begin
      ram_req  = 1'b1;
      ram_addr = scan_ptr_q;
    end
  end

  // Whole 256-word macros for the bulk of the table, and the macro that wastes the fewest bits
  // for the rest (683 words: two 256x256 and three 64x256, 22 KiB instead of 24)
  if (BulkWords == 0 || TailWords == 0) begin : gen_one_ram
    mdn_ram_sp #(
        .Words(SbWords),
        .Width(SbWordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );
  end else begin : gen_split_ram
    localparam int unsigned TailAddrW = (TailWords > 1) ? $clog2(TailWords) : 1;
    localparam logic [WordIdxW-1:0] BulkLimit = WordIdxW'(BulkWords);

    logic in_tail;
    logic tail_read_q;
    logic [TailAddrW-1:0] tail_addr;
    logic [SbWordW-1:0] bulk_rdata;
    logic [SbWordW-1:0] tail_rdata;

    assign in_tail   = (ram_addr >= BulkLimit);
    assign tail_addr = TailAddrW'(ram_addr - BulkLimit);

    // Remember which part answered the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_read_q <= 1'b0;
      end else if (ram_req && !ram_we) begin
        tail_read_q <= in_tail;
      end
    end

    mdn_ram_sp #(
        .Words(BulkWords),
        .Width(SbWordW)
    ) u_ram_bulk (
        .clk_i  (clk_i),
        .req_i  (ram_req && !in_tail),
        .we_i   (ram_we),
        .addr_i ($clog2(BulkWords)'(ram_addr)),
        .wdata_i(ram_wdata),
        .rdata_o(bulk_rdata)
    );

    mdn_ram_sp #(
        .Words(TailWords),
        .Width(SbWordW)
    ) u_ram_tail (
        .clk_i  (clk_i),
        .req_i  (ram_req && in_tail),
        .we_i   (ram_we),
        .addr_i (tail_addr),
        .wdata_i(ram_wdata),
        .rdata_o(tail_rdata)
    );

    assign ram_rdata = tail_read_q ? tail_rdata : bulk_rdata;
  end

  // Advance the scan pointer, restarting after every table command
  assign scan_restart = (tstate == T_DRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q  <= '0;
      scan_base_q <= '0;
    end else if (scan_restart) begin
      scan_ptr_q  <= '0;
      scan_base_q <= '0;
    end else if (scan_issue) begin
      if (scan_ptr_q == LastWord) begin
        scan_ptr_q  <= '0;
        scan_base_q <= '0;
      end else begin
        scan_ptr_q  <= scan_ptr_q + 1'b1;
        scan_base_q <= scan_base_q + BlockW'(SbPerWord);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sp1_valid_q <= 1'b0;
    end else begin
      sp1_valid_q <= scan_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_issue) begin
      sp1_word_q <= scan_ptr_q;
      sp1_base_q <= scan_base_q;
    end
  end

  // Scan output and free candidate
  mdn_meta_scan u_scan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .word_valid_i     (sp1_valid_q),
      .word_idx_i       (sp1_word_q),
      .word_base_i      (sp1_base_q),
      .word_i           (ram_rdata),
      .restart_i        (scan_restart),
      .leave_valid_i    (p2_leaves_free),
      .leave_sb_i       (p2_op_q.sb),
      .scan_valid_o     (scan_valid_o),
      .scan_o           (scan_o),
      .free_cand_valid_o(free_cand_valid_o),
      .free_cand_o      (free_cand_o),
      .busy_o           (scan_tree_busy)
  );

  // Run table commands once the scan pipeline is empty, so no old pass publishes afterwards
  assign scan_busy = sp1_valid_q || scan_tree_busy;
  assign pipe_busy = p1_valid_q || p2_valid_q || scan_busy || sync_busy;

  // Table commands, image transfer, record marks and free count
  mdn_meta_image u_image (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .table_cmd_valid_i  (table_cmd_valid_i),
      .table_cmd_i        (table_cmd_i),
      .table_busy_o       (table_busy_o),
      .table_ready_o      (table_ready),
      .table_done_o       (table_done_o),
      .tstate_o           (tstate),
      .tptr_o             (tptr),
      .pipe_busy_i        (pipe_busy),
      .image_live_o       (image_live),
      .count_start_o      (count_start_o),
      .count_end_i        (count_idle_i && !a_valid_q && !l_valid_q && !p1_valid_q && !p2_valid_q),
      .save_rd_o          (save_rd),
      .mark_rd_o          (mark_rd),
      .load_word_o        (load_word),
      .ram_rdata_i        (ram_rdata),
      .mark_want_o        (mark_want),
      .mark_push_o        (mark_push),
      .mark_base_o        (mark_base),
      .mark_slot_o        (mark_slot),
      .retire_push_ready_i(retire_push_ready),
      .retire_valid_i     (retire_valid_o),
      .rec_write_busy_i   (rec_write_busy_i),
      .leaves_free_i      (p2_leaves_free),
      .enters_free_i      (p2_enters_free),
      .free_count_o       (free_count_o),
      .img_load_start_o   (img_load_start_o),
      .img_save_start_o   (img_save_start_o),
      .img_load_valid_i   (img_load_valid_i),
      .img_load_word_i    (img_load_word_i),
      .img_save_valid_o   (img_save_valid_o),
      .img_save_ready_i   (img_save_ready_i),
      .img_save_word_o    (img_save_word_o),
      .img_done_i         (img_done_i),
      .img_error_i        (img_error_i)
  );

  assign table_ready_o = table_ready;

  `MDN_ASSERT_INIT(mdn_meta_table_fits, EntryBitsW <= SbWordW)
  `MDN_ASSERT_INIT(mdn_meta_table_last_slots, LastWordSlots >= 1 && LastWordSlots <= SbPerWord)
  `MDN_ASSERT_INIT(mdn_meta_table_locate_range, NumBlocks <= 4096)

  for (genvar port = 0; port < 2; port++) begin : gen_port_assert
    `MDN_ASSERT_HANDSHAKE(mdn_meta_claim_rsp, rsp_valid_vec[port], rsp_ready_vec[port],
                          rsp_vec[port])
    `MDN_ASSERT(mdn_meta_claim_range,
                claim_valid_i[port] |-> {1'b0, claim_i[port].sb} < (BlockW + 1)'(NumBlocks))
    `MDN_ASSERT(mdn_meta_flag_range,
                flag_valid_i[port] |-> {1'b0, flag_i[port].sb} < (BlockW + 1)'(NumBlocks))
  end

  `MDN_ASSERT(mdn_meta_erased_range,
              erased_valid_i |-> {1'b0, erased_i.block} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(mdn_meta_no_rmw_overlap, l_issue |-> !p1_valid_q && !p2_valid_q)
  `MDN_ASSERT(mdn_meta_slot_range, p1_valid_q |-> p1_slot_q < SlotIdxW'(SbPerWord))
  `MDN_ASSERT(
      mdn_meta_locate_exact,
      l_valid_q |-> (l_word_first <= {1'b0, l_op_q.sb}) && ({1'b0, l_op_q.sb} < l_word_first + (BlockW + 1)'(SbPerWord)))
  `MDN_ASSERT(
      mdn_meta_ops_idle_when_busy,
      table_busy_o && (tstate != T_DRAIN) && (tstate != T_COUNT) |-> !p1_valid_q && !p2_valid_q)
  `MDN_ASSERT_KNOWN(mdn_meta_free_known, {free_cand_valid_o, free_count_o, table_busy_o})
  `MDN_COVER(mdn_meta_cover_claim_refused, p2_valid_q && (p2_op_q.kind == OP_CLAIM) && !p2_granted)
  `MDN_ASSERT(mdn_meta_sync_room, sync_push |-> sync_room)
  for (genvar port = 0; port < 2; port++) begin : gen_hold_assert
    `MDN_ASSERT(mdn_meta_claim_hold_valid, claim_hold_q[port] |-> claim_rsp_valid_q[port])
  end
  `MDN_ASSERT(mdn_meta_mark_in_pass, mark_push |-> (tstate == T_MARK) && !erase_fail_accept)
  `MDN_ASSERT(mdn_meta_mark_range,
              mark_push |-> {1'b0, retire_push_data.sb} < (BlockW + 1)'(NumBlocks))

endmodule
