// Superblock metadata

`include "mdn_assert.svh"

module mdn_meta
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Valid-count changes from the map cache
    input  logic       vc_valid_i,
    output logic       vc_ready_o,
    input  vc_change_t vc_i,

    // P2L beats, staged LBAs of a failed page and summary copies
    input  logic         p2l_valid_i,
    output logic         p2l_ready_o,
    input  p2l_beat_t    p2l_i,
    input  logic         p2l_query_valid_i,
    output logic         p2l_query_ready_o,
    input  p2l_query_t   p2l_query_i,
    output logic         p2l_answer_valid_o,
    input  logic         p2l_answer_ready_i,
    output p2l_answer_t  p2l_answer_o,
    input  logic         sum_req_valid_i,
    output logic         sum_req_ready_o,
    input  summary_req_t sum_req_i,
    output logic         sum_done_valid_o,
    input  logic         sum_done_ready_i,

    // Superblock records
    input  logic        rec_req_valid_i,
    output logic        rec_req_ready_o,
    input  sb_rec_req_t rec_req_i,
    output logic        rec_rsp_valid_o,
    input  logic        rec_rsp_ready_i,
    output sb_rec_rsp_t rec_rsp_o,

    // Claims by test and set: port 0 allocator, port 1 GC
    input  logic          claim_valid_i    [2],
    output logic          claim_ready_o    [2],
    input  sb_claim_t     claim_i          [2],
    output logic          claim_rsp_valid_o[2],
    input  logic          claim_rsp_ready_i[2],
    output sb_claim_rsp_t claim_rsp_o      [2],

    // Flags: port 0 allocator, port 1 scheduler
    input  logic     flag_valid_i[2],
    output logic     flag_ready_o[2],
    input  sb_flag_t flag_i      [2],

    // Erase results from GC
    input  logic       erased_valid_i,
    output logic       erased_ready_o,
    input  erase_cpl_t erased_i,

    // Free candidate and count
    output logic              free_cand_valid_o,
    output logic [BlockW-1:0] free_cand_o,
    output logic [  BlockW:0] free_count_o,

    // Table scan for victim selection
    output logic          scan_valid_o,
    output sb_scan_beat_t scan_o,

    // Table commands
    input  logic       table_cmd_valid_i,
    input  table_cmd_e table_cmd_i,
    output logic       table_busy_o,
    output logic       table_ready_o,
    output logic       table_done_o,

    // Record writes not yet answered by DRAM
    output logic rec_write_busy_o,

    // DRAM port
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output axi_req_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  axi_r_t   dram_r_i,
    output logic     dram_aw_valid_o,
    input  logic     dram_aw_ready_i,
    output axi_req_t dram_aw_o,
    output logic     dram_w_valid_o,
    input  logic     dram_w_ready_i,
    output axi_w_t   dram_w_o,
    input  logic     dram_b_valid_i,
    output logic     dram_b_ready_o,
    input  axi_b_t   dram_b_i,

    // Buffer port
    output logic     buf_ar_valid_o,
    input  logic     buf_ar_ready_i,
    output axi_req_t buf_ar_o,
    input  logic     buf_r_valid_i,
    output logic     buf_r_ready_o,
    input  axi_r_t   buf_r_i,
    output logic     buf_aw_valid_o,
    input  logic     buf_aw_ready_i,
    output axi_req_t buf_aw_o,
    output logic     buf_w_valid_o,
    input  logic     buf_w_ready_i,
    output axi_w_t   buf_w_o,
    input  logic     buf_b_valid_i,
    output logic     buf_b_ready_o,
    input  axi_b_t   buf_b_i,

    // Error log
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam int unsigned ErrDepth = 4;
  localparam int unsigned NumErrEvents = 4;
  localparam int unsigned DropCountW = 16;

  // Valid-count buffer to table
  cfg_t                            cfg_unit;
  logic         [    AxiAddrW-1:0] record_base_q;
  logic         [    AxiAddrW-1:0] staging_base_q;
  logic         [    AxiAddrW-1:0] table_base_q;
  logic         [    AxiAddrW-1:0] buffer_base_q;
  logic                            vc_pop_valid;
  logic                            sync_valid;
  logic                            count_start;
  logic                            count_busy;
  logic                            count_vc_valid;
  logic                            count_vc_ready;
  logic         [      BlockW-1:0] count_vc_sb;
  logic signed  [      DeltaW-1:0] count_vc_delta;
  logic                            buf_vc_ready;
  logic                            buf_pop_valid;
  logic                            buf_pop_ready;
  logic         [      BlockW-1:0] buf_pop_sb;
  logic signed  [      DeltaW-1:0] buf_pop_delta;
  logic         [    WordIdxW-1:0] sync_word_idx;
  logic         [     SbWordW-1:0] sync_word;
  logic                            sync_sent;
  logic                            sync_b_valid;
  logic                            sync_b_error;
  logic                            vc_pop_ready;
  logic         [      BlockW-1:0] vc_pop_sb;
  logic signed  [      DeltaW-1:0] vc_pop_delta;

  // Table to DRAM engine
  logic                            retire_valid;
  logic                            retire_ready;
  meta_retire_t                    retire;
  logic                            img_load_start;
  logic                            img_save_start;
  logic                            img_load_valid;
  logic         [     SbWordW-1:0] img_load_word;
  logic                            img_save_valid;
  logic                            img_save_ready;
  logic         [     SbWordW-1:0] img_save_word;
  logic                            img_done;
  logic                            img_error;

  // Summary copy to DRAM engine
  logic                            sum_ar_valid;
  logic                            sum_ar_ready;
  axi_req_t                        sum_ar;
  logic                            sum_r_valid;
  logic         [    AxiDataW-1:0] sum_r_data;
  logic                            copy_active;
  stream_e                         copy_stream;
  logic         [             1:0] staged_idle;
  logic                            p2l_waiting;

  // Error events
  logic         [NumErrEvents-1:0] event_valid;
  err_entry_t                      event_entry      [NumErrEvents];
  logic                            err_push;
  logic                            err_push_ready;
  err_entry_t                      err_push_entry;
  logic         [NumErrEvents-1:0] event_pick;
  logic         [  DropCountW-1:0] drop_count_q;
  logic         [             3:0] vc_used;
  logic         [             2:0] unused_err_count;

  // Combine valid-count changes
  mdn_meta_vc_buf #(
      .Entries(8)
  ) u_vc_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vc_valid_i (vc_valid_i && !count_busy),
      .vc_ready_o (buf_vc_ready),
      .vc_i       (vc_i),
      .pop_valid_o(buf_pop_valid),
      .pop_ready_i(buf_pop_ready),
      .pop_sb_o   (buf_pop_sb),
      .pop_delta_o(buf_pop_delta),
      .used_o     (vc_used)
  );

  assign vc_ready_o = buf_vc_ready && !count_busy;

  // Give the sums of a load's count to the table ahead of the map cache, which is idle then
  assign vc_pop_valid = count_busy ? count_vc_valid : buf_pop_valid;
  assign vc_pop_sb = count_busy ? count_vc_sb : buf_pop_sb;
  assign vc_pop_delta = count_busy ? count_vc_delta : buf_pop_delta;
  assign count_vc_ready = count_busy && vc_pop_ready;
  assign buf_pop_ready = !count_busy && vc_pop_ready;

  // Superblock table
  mdn_meta_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .claim_valid_i    (claim_valid_i),
      .claim_ready_o    (claim_ready_o),
      .claim_i          (claim_i),
      .claim_rsp_valid_o(claim_rsp_valid_o),
      .claim_rsp_ready_i(claim_rsp_ready_i),
      .claim_rsp_o      (claim_rsp_o),
      .flag_valid_i     (flag_valid_i),
      .flag_ready_o     (flag_ready_o),
      .flag_i           (flag_i),
      .erased_valid_i   (erased_valid_i),
      .erased_ready_o   (erased_ready_o),
      .erased_i         (erased_i),
      .vc_valid_i       (vc_pop_valid),
      .vc_ready_o       (vc_pop_ready),
      .vc_sb_i          (vc_pop_sb),
      .vc_delta_i       (vc_pop_delta),
      .retire_valid_o   (retire_valid),
      .retire_ready_i   (retire_ready),
      .retire_o         (retire),
      .rec_write_busy_i (rec_write_busy_o),
      .err_valid_o      (event_valid[0]),
      .err_o            (event_entry[0]),
      .free_cand_valid_o(free_cand_valid_o),
      .free_cand_o      (free_cand_o),
      .free_count_o     (free_count_o),
      .scan_valid_o     (scan_valid_o),
      .scan_o           (scan_o),
      .table_cmd_valid_i(table_cmd_valid_i),
      .table_cmd_i      (table_cmd_i),
      .table_busy_o     (table_busy_o),
      .table_ready_o    (table_ready_o),
      .table_done_o     (table_done_o),
      .img_load_start_o (img_load_start),
      .img_save_start_o (img_save_start),
      .img_load_valid_i (img_load_valid),
      .img_load_word_i  (img_load_word),
      .img_save_valid_o (img_save_valid),
      .img_save_ready_i (img_save_ready),
      .img_save_word_o  (img_save_word),
      .img_done_i       (img_done),
      .img_error_i      (img_error),
      .count_start_o    (count_start),
      .count_idle_i     (!count_busy && (vc_used == '0)),
      .sync_valid_o     (sync_valid),
      .sync_word_idx_o  (sync_word_idx),
      .sync_word_o      (sync_word),
      .sync_sent_i      (sync_sent),
      .sync_b_valid_i   (sync_b_valid),
      .sync_b_error_i   (sync_b_error)
  );

  // Register the DRAM and buffer bases. The units' address adds are 40 bits wide and must start
  // at a flop, not at the configuration port. A base changes only by an APB write, which takes
  // two cycles, so no command that follows the write sees the cycle of delay.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_base_q <= '0;
      staging_base_q <= '0;
      table_base_q <= '0;
      buffer_base_q <= '0;
    end else begin
      record_base_q <= cfg_i.record_base;
      staging_base_q <= cfg_i.staging_base;
      table_base_q <= cfg_i.table_base;
      buffer_base_q <= cfg_i.buffer_base;
    end
  end

  always_comb begin
    cfg_unit = cfg_i;
    cfg_unit.record_base = record_base_q;
    cfg_unit.staging_base = staging_base_q;
    cfg_unit.table_base = table_base_q;
    cfg_unit.buffer_base = buffer_base_q;
  end

  // Records, P2L staging and table image in DRAM
  mdn_meta_dram u_dram (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_unit),
      .p2l_valid_i       (p2l_valid_i),
      .p2l_ready_o       (p2l_ready_o),
      .p2l_i             (p2l_i),
      .p2l_query_valid_i (p2l_query_valid_i),
      .p2l_query_ready_o (p2l_query_ready_o),
      .p2l_query_i       (p2l_query_i),
      .p2l_answer_valid_o(p2l_answer_valid_o),
      .p2l_answer_ready_i(p2l_answer_ready_i),
      .p2l_answer_o      (p2l_answer_o),
      .rec_req_valid_i   (rec_req_valid_i),
      .rec_req_ready_o   (rec_req_ready_o),
      .rec_req_i         (rec_req_i),
      .rec_rsp_valid_o   (rec_rsp_valid_o),
      .rec_rsp_ready_i   (rec_rsp_ready_i),
      .rec_rsp_o         (rec_rsp_o),
      .retire_valid_i    (retire_valid),
      .retire_ready_o    (retire_ready),
      .retire_i          (retire),
      .img_load_start_i  (img_load_start),
      .img_save_start_i  (img_save_start),
      .img_load_valid_o  (img_load_valid),
      .img_load_word_o   (img_load_word),
      .img_save_valid_i  (img_save_valid),
      .img_save_ready_o  (img_save_ready),
      .img_save_word_i   (img_save_word),
      .img_done_o        (img_done),
      .img_error_o       (img_error),
      .count_start_i     (count_start),
      .count_busy_o      (count_busy),
      .count_vc_valid_o  (count_vc_valid),
      .count_vc_ready_i  (count_vc_ready),
      .count_vc_sb_o     (count_vc_sb),
      .count_vc_delta_o  (count_vc_delta),
      .sync_valid_i      (sync_valid),
      .sync_word_idx_i   (sync_word_idx),
      .sync_word_i       (sync_word),
      .sync_sent_o       (sync_sent),
      .sync_b_valid_o    (sync_b_valid),
      .sync_b_error_o    (sync_b_error),
      .sum_ar_valid_i    (sum_ar_valid),
      .sum_ar_ready_o    (sum_ar_ready),
      .sum_ar_i          (sum_ar),
      .sum_r_valid_o     (sum_r_valid),
      .sum_r_data_o      (sum_r_data),
      .copy_active_i     (copy_active),
      .copy_stream_i     (copy_stream),
      .staged_idle_o     (staged_idle),
      .rec_write_busy_o  (rec_write_busy_o),
      .dram_ar_valid_o   (dram_ar_valid_o),
      .dram_ar_ready_i   (dram_ar_ready_i),
      .dram_ar_o         (dram_ar_o),
      .dram_r_valid_i    (dram_r_valid_i),
      .dram_r_ready_o    (dram_r_ready_o),
      .dram_r_i          (dram_r_i),
      .dram_aw_valid_o   (dram_aw_valid_o),
      .dram_aw_ready_i   (dram_aw_ready_i),
      .dram_aw_o         (dram_aw_o),
      .dram_w_valid_o    (dram_w_valid_o),
      .dram_w_ready_i    (dram_w_ready_i),
      .dram_w_o          (dram_w_o),
      .dram_b_valid_i    (dram_b_valid_i),
      .dram_b_ready_o    (dram_b_ready_o),
      .dram_b_i          (dram_b_i),
      .err_r_valid_o     (event_valid[1]),
      .err_r_o           (event_entry[1]),
      .err_b_valid_o     (event_valid[2]),
      .err_b_o           (event_entry[2])
  );

  // Flag a P2L beat left waiting, so no copy is ordered ahead of it
  assign p2l_waiting = p2l_valid_i && !p2l_ready_o;

  // Summary copy from staging to the buffer
  mdn_meta_copy u_copy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_unit),
      .sum_req_valid_i (sum_req_valid_i),
      .sum_req_ready_o (sum_req_ready_o),
      .sum_req_i       (sum_req_i),
      .sum_done_valid_o(sum_done_valid_o),
      .sum_done_ready_i(sum_done_ready_i),
      .rd_ar_valid_o   (sum_ar_valid),
      .rd_ar_ready_i   (sum_ar_ready),
      .rd_ar_o         (sum_ar),
      .rd_valid_i      (sum_r_valid),
      .rd_data_i       (sum_r_data),
      .staged_idle_i   (staged_idle),
      .p2l_waiting_i   (p2l_waiting),
      .active_o        (copy_active),
      .stream_o        (copy_stream),
      .buf_aw_valid_o  (buf_aw_valid_o),
      .buf_aw_ready_i  (buf_aw_ready_i),
      .buf_aw_o        (buf_aw_o),
      .buf_w_valid_o   (buf_w_valid_o),
      .buf_w_ready_i   (buf_w_ready_i),
      .buf_w_o         (buf_w_o),
      .buf_b_valid_i   (buf_b_valid_i),
      .buf_b_ready_o   (buf_b_ready_o),
      .buf_b_i         (buf_b_i),
      .err_valid_o     (event_valid[3]),
      .err_o           (event_entry[3])
  );

  // The buffer port only writes
  assign buf_ar_valid_o = 1'b0;
  assign buf_ar_o = '0;
  assign buf_r_ready_o = rst_ni;

  // Log one event a cycle and count the others that arrive with it
  assign event_pick = event_valid & (~event_valid + 1'b1);
  assign err_push = (event_valid != '0);

  always_comb begin
    err_push_entry = '0;
    for (int unsigned index = 0; index < NumErrEvents; index++) begin
      if (event_pick[index]) begin
        err_push_entry = event_entry[index];
      end
    end
  end

  mdn_fifo #(
      .Width($bits(err_entry_t)),
      .Depth(ErrDepth),
      .CheckPushHold(1'b0)
  ) u_err_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_data_i (err_push_entry),
      .pop_valid_o (err_valid_o),
      .pop_ready_i (err_ready_i),
      .pop_data_o  (err_o),
      .count_o     (unused_err_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if ((err_push && !err_push_ready) || ((event_valid & ~event_pick) != '0)) begin
      if (drop_count_q != '1) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
    end
  end

  // The read side of the buffer port is never used
  logic unused_buf_read;
  assign unused_buf_read = ^{buf_ar_ready_i, buf_r_valid_i, buf_r_i};

  `MDN_ASSERT_HANDSHAKE(mdn_meta_err_out, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_sum_done, sum_done_valid_o, sum_done_ready_i, 1'b0)
  `MDN_ASSERT_KNOWN(mdn_meta_ready_known, {vc_ready_o, p2l_ready_o, rec_req_ready_o,
                                           sum_req_ready_o, erased_ready_o})
  `MDN_ASSERT_KNOWN(mdn_meta_valid_known, {p2l_answer_valid_o, rec_rsp_valid_o, sum_done_valid_o,
                                           err_valid_o, free_cand_valid_o, scan_valid_o})
  `MDN_ASSERT(mdn_meta_sum_behind_beat, sum_req_valid_i && sum_req_ready_o |-> !p2l_waiting)
  `MDN_ASSERT(mdn_meta_query_behind_beat, p2l_query_valid_i && p2l_query_ready_o |-> !p2l_waiting)
  `MDN_ASSERT(mdn_meta_count_alone, count_busy |-> !buf_pop_valid)
  `MDN_COVER(mdn_meta_cover_err_drop, (event_valid & ~event_pick) != '0)
  `MDN_COVER(mdn_meta_cover_sum_beat_wait, sum_req_valid_i && p2l_waiting)

endmodule
