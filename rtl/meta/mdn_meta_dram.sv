// Metadata DRAM engine

`include "mdn_assert.svh"

module mdn_meta_dram
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // P2L beats and queries
    input  logic        p2l_valid_i,
    output logic        p2l_ready_o,
    input  p2l_beat_t   p2l_i,
    input  logic        p2l_query_valid_i,
    output logic        p2l_query_ready_o,
    input  p2l_query_t  p2l_query_i,
    output logic        p2l_answer_valid_o,
    input  logic        p2l_answer_ready_i,
    output p2l_answer_t p2l_answer_o,

    // Superblock records
    input  logic         rec_req_valid_i,
    output logic         rec_req_ready_o,
    input  sb_rec_req_t  rec_req_i,
    output logic         rec_rsp_valid_o,
    input  logic         rec_rsp_ready_i,
    output sb_rec_rsp_t  rec_rsp_o,
    input  logic         retire_valid_i,
    output logic         retire_ready_o,
    input  meta_retire_t retire_i,

    // Table image
    input  logic               img_load_start_i,
    input  logic               img_save_start_i,
    output logic               img_load_valid_o,
    output logic [SbWordW-1:0] img_load_word_o,
    input  logic               img_save_valid_i,
    output logic               img_save_ready_o,
    input  logic [SbWordW-1:0] img_save_word_i,
    output logic               img_done_o,
    output logic               img_error_o,

    // Valid counts of a load, from the L2P table
    input  logic                     count_start_i,
    output logic                     count_busy_o,
    output logic                     count_vc_valid_o,
    input  logic                     count_vc_ready_i,
    output logic        [BlockW-1:0] count_vc_sb_o,
    output logic signed [DeltaW-1:0] count_vc_delta_o,

    // Table words written through to the image
    input  logic                sync_valid_i,
    input  logic [WordIdxW-1:0] sync_word_idx_i,
    input  logic [ SbWordW-1:0] sync_word_i,
    output logic                sync_sent_o,
    output logic                sync_b_valid_o,
    output logic                sync_b_error_o,

    // Staging reads of the summary copy
    input  logic                    sum_ar_valid_i,
    output logic                    sum_ar_ready_o,
    input  axi_req_t                sum_ar_i,
    output logic                    sum_r_valid_o,
    output logic     [AxiDataW-1:0] sum_r_data_o,
    input  logic                    copy_active_i,
    input  stream_e                 copy_stream_i,
    output logic     [         1:0] staged_idle_o,
    output logic                    rec_write_busy_o,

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

    // AXI error events
    output logic       err_r_valid_o,
    output err_entry_t err_r_o,
    output logic       err_b_valid_o,
    output err_entry_t err_b_o
);

  localparam int unsigned PendW = 5;
  localparam logic [PendW-1:0] PendMax = '1;
  localparam int unsigned RecOutW = 4;
  localparam logic [RecOutW-1:0] RecOutMax = '1;
  localparam logic [AxiLenW-1:0] RecordLen = AxiLenW'(RecordBeats - 1);
  localparam logic [AxiLenW-1:0] SyncLen = AxiLenW'(1);
  localparam logic [AxiLenW-1:0] ImageLen = AxiLenW'(ImageBurstBeats - 1);
  localparam logic [AxiLenW-1:0] ImageLastLen =
      AxiLenW'(ImageBeats - (ImageBursts - 1) * ImageBurstBeats - 1);
  localparam logic [ImageBurstW-1:0] ImageBurstCount = ImageBurstW'(ImageBursts);
  localparam logic [ImageBeatW-1:0] ImageBeatCount = ImageBeatW'(ImageBeats);
  localparam int unsigned RetireIdxW = $clog2(SbRecordBytes * 8);

  logic active_q;
  logic unused_in;

  // Staged P2L beat
  logic p2l_held_q;
  logic [AxiAddrW-1:0] p2l_offset_q;
  logic [AxiDataW-1:0] p2l_data_q;
  stream_e p2l_stream_q;
  logic [1:0] stream_blocked;
  logic p2l_take;
  logic [PendW-1:0] pend_q[2];
  logic [1:0] pend_inc;
  logic [1:0] pend_dec;

  // Query
  query_state_e qstate_q;
  p2l_query_t query_q;
  p2l_answer_t answer_q;
  logic [QueryTryW-1:0] query_try_q;
  logic query_ar_want;

  // Records
  rec_state_e rstate_q;
  logic [RecOutW-1:0] rec_out_q;
  logic [RecordBeatW-1:0] rec_beat_q;
  sb_rec_rsp_t rec_rsp_q;
  meta_retire_t retire_q;
  logic [RetireIdxW-1:0] retire_idx;
  logic [RetireIdxW-BeatBitW-1:0] retire_beat;
  logic [AxiDataW-1:0] retire_beat_q;
  logic rec_ar_want;
  logic [MarkTryW-1:0] mark_try_q;
  logic mark_try_last;
  logic mark_rd_fail;
  logic mark_wr_fail;
  logic mark_end;
  logic mark_failed;

  // Image
  img_mode_e img_mode_q;
  logic [ImageBurstW-1:0] img_burst_q;
  logic [ImageBeatW-1:0] img_beat_q;
  logic [ImageBurstW-1:0] img_b_q;
  logic [AxiDataW-1:0] img_low_q;
  logic img_load_valid_q;
  logic [SbWordW-1:0] img_load_word_q;
  logic img_last_q;
  logic img_done_q;
  logic img_error_q;
  logic img_ar_want;
  logic img_aw_want;

  // Count of a load
  logic count_busy;
  logic count_ar_want;
  axi_req_t count_ar;
  logic ar_count;
  logic count_r_ready;
  logic count_r_valid;

  // Address channels
  logic ar_valid_q;
  axi_req_t ar_q;
  axi_req_t ar_next;
  logic ar_want;
  logic ar_free;
  logic ar_img;
  logic ar_rec;
  logic ar_query;
  logic ar_sum;
  logic aw_valid_q;
  axi_req_t aw_q;
  logic aw_done_q;
  wr_src_e wsrc_q;
  wr_src_e wsrc_pick;
  logic [AxiLenW-1:0] w_beat_q;
  logic [AxiLenW-1:0] w_len_q;
  logic w_fire;
  logic w_last;

  // Response channels
  logic r_fire;
  logic r_error;
  logic [(1<<AxiUidW)-1:0] r_err_seen_q;
  logic r_burst_error;
  logic b_fire;
  logic b_error;

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // P2L beats
  // ---------------------------------------------------------------------------

  // Hold beats of a stream while its staging is read back
  for (genvar stream = 0; stream < 2; stream++) begin : gen_block
    assign stream_blocked[stream] =
        (copy_active_i && (copy_stream_i == stream_e'(stream))) ||
        ((qstate_q == Q_WAIT) && (query_q.stream == stream_e'(stream))) ||
        (pend_q[stream] == PendMax);
    assign staged_idle_o[stream] = (pend_q[stream] == '0);
  end

  assign p2l_ready_o = active_q && !p2l_held_q && !(p2l_valid_i && stream_blocked[p2l_i.stream]);
  assign p2l_take = p2l_valid_i && p2l_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2l_held_q <= 1'b0;
    end else if (p2l_take) begin
      p2l_held_q <= 1'b1;
    end else if (w_fire && w_last && (wsrc_q == W_P2L)) begin
      p2l_held_q <= 1'b0;
    end
  end

  // Keep the offset and add the base when the address is sent, off the input port's path
  always_ff @(posedge clk_i) begin
    if (p2l_take) begin
      p2l_offset_q <= AxiAddrW'({p2l_i.stream, p2l_i.page_seq[StagingSeqW-1:0], 4'd0});
      p2l_data_q <= p2l_i.lba;
      p2l_stream_q <= p2l_i.stream;
    end
  end

  // Count staged writes without a response, per stream
  for (genvar stream = 0; stream < 2; stream++) begin : gen_pend
    assign pend_inc[stream] = p2l_take && (p2l_i.stream == stream_e'(stream));
    assign pend_dec[stream] = b_fire && (dram_b_i.id == ((stream == 0) ? WidP2lHost : WidP2lGc));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[stream] <= '0;
      end else if (pend_inc[stream] && !pend_dec[stream]) begin
        pend_q[stream] <= pend_q[stream] + 1'b1;
      end else if (pend_dec[stream] && !pend_inc[stream]) begin
        pend_q[stream] <= pend_q[stream] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P2L queries
  // ---------------------------------------------------------------------------

  // Take a query only after a beat offered with it, so the beat is ordered first
  assign p2l_query_ready_o = active_q && (qstate_q == Q_IDLE) && (!p2l_valid_i || p2l_ready_o);
  assign query_ar_want = (qstate_q == Q_WAIT) && (pend_q[query_q.stream] == '0);

  // Read a failed beat again. Its stream stays blocked in Q_WAIT, so the beat cannot change
  // between attempts. Data of a failed read never reaches the answer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qstate_q <= Q_IDLE;
      query_q <= '0;
      answer_q <= '0;
      query_try_q <= '0;
    end else begin
      unique case (qstate_q)
        Q_IDLE: begin
          if (p2l_query_valid_i && p2l_query_ready_o) begin
            query_q <= p2l_query_i;
            query_try_q <= '0;
            qstate_q <= Q_WAIT;
          end
        end
        Q_WAIT: begin
          if (ar_query) begin
            qstate_q <= Q_DATA;
          end
        end
        Q_DATA: begin
          if (r_fire && (dram_r_i.id == RidP2l)) begin
            if (r_error && (query_try_q != QueryTryW'(QueryTries - 1))) begin
              query_try_q <= query_try_q + 1'b1;
              qstate_q <= Q_WAIT;
            end else begin
              answer_q <= '{lba: r_error ? '0 : dram_r_i.data, error: r_error};
              qstate_q <= Q_ANSWER;
            end
          end
        end
        Q_ANSWER: begin
          if (p2l_answer_ready_i) begin
            qstate_q <= Q_IDLE;
          end
        end
        default: qstate_q <= Q_IDLE;
      endcase
    end
  end

  assign p2l_answer_valid_o = (qstate_q == Q_ANSWER);
  assign p2l_answer_o = answer_q;

  // ---------------------------------------------------------------------------
  // Records and retired bits
  // ---------------------------------------------------------------------------

  assign retire_idx = RetireIdxW'(RetiredLsb) + RetireIdxW'(retire_q.die);
  assign retire_beat = retire_q.left_open ? '0 : retire_idx[RetireIdxW-1:BeatBitW];
  assign rec_ar_want = ((rstate_q == R_RD_WAIT) || (rstate_q == R_RET_WAIT)) && (rec_out_q == '0);
  assign rec_req_ready_o = active_q &&
      (((rstate_q == R_RD_WAIT) && ar_rec) ||
       ((rstate_q == R_WR) && w_fire && w_last && (wsrc_q == W_REC)));

  // A mark of a superblock left open reads and writes its beat up to four times each, and leaves
  // the queue only once its write is answered, so the load waits for the outcome. No other record
  // write is out while a mark runs, because its read waited for every response, so the next
  // record response is the mark's own.
  assign mark_try_last = (mark_try_q == MarkTryW'(MarkTries - 1));
  assign mark_rd_fail = (rstate_q == R_RET_DATA) && retire_q.left_open && r_fire &&
                        (dram_r_i.id == RidRecord) && r_error;
  assign mark_wr_fail = (rstate_q == R_RET_RESP) && b_fire && (dram_b_i.id == WidRecord) && b_error;
  assign mark_end = (mark_rd_fail && mark_try_last) ||
                    ((rstate_q == R_RET_RESP) && b_fire && (dram_b_i.id == WidRecord) &&
                     (!b_error || mark_try_last));
  assign mark_failed = (mark_rd_fail || mark_wr_fail) && mark_try_last;
  assign retire_ready_o = mark_end ||
      ((rstate_q == R_RET_WR) && !retire_q.left_open && w_fire && w_last && (wsrc_q == W_RET));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rstate_q <= R_IDLE;
      rec_beat_q <= '0;
      rec_rsp_q <= '0;
      retire_q <= '0;
      retire_beat_q <= '0;
      mark_try_q <= '0;
    end else begin
      unique case (rstate_q)
        R_IDLE: begin
          rec_beat_q <= '0;
          mark_try_q <= '0;
          if (active_q && retire_valid_i) begin
            retire_q <= retire_i;
            rstate_q <= R_RET_WAIT;
          end else if (active_q && rec_req_valid_i) begin
            rstate_q <= rec_req_i.write ? R_WR : R_RD_WAIT;
          end
        end
        R_RD_WAIT: begin
          if (ar_rec) begin
            rec_rsp_q.sb <= rec_req_i.sb;
            rec_rsp_q.error <= 1'b0;
            rstate_q <= R_RD_DATA;
          end
        end
        R_RD_DATA: begin
          if (r_fire && (dram_r_i.id == RidRecord)) begin
            rec_rsp_q.record[rec_beat_q*AxiDataW+:AxiDataW] <= dram_r_i.data;
            rec_rsp_q.error <= rec_rsp_q.error || r_error;
            rec_beat_q <= rec_beat_q + 1'b1;
            if (dram_r_i.last) begin
              rstate_q <= R_RSP;
            end
          end
        end
        R_RSP: begin
          if (rec_rsp_ready_i) begin
            rstate_q <= R_IDLE;
          end
        end
        R_WR: begin
          if (w_fire && w_last && (wsrc_q == W_REC)) begin
            rstate_q <= R_IDLE;
          end
        end
        R_RET_WAIT: begin
          if (ar_rec) begin
            rstate_q <= R_RET_DATA;
          end
        end
        R_RET_DATA: begin
          if (mark_rd_fail && !mark_try_last) begin
            mark_try_q <= mark_try_q + 1'b1;
            rstate_q   <= R_RET_WAIT;
          end else if (mark_rd_fail) begin
            rstate_q <= R_IDLE;
          end else if (r_fire && (dram_r_i.id == RidRecord)) begin
            if (retire_q.left_open) begin
              retire_beat_q <= {dram_r_i.data[AxiDataW-1:UnprotCountW], UnprotCountAll};
            end else begin
              retire_beat_q <= dram_r_i.data | (AxiDataW'(1) << retire_idx[BeatBitW-1:0]);
            end
            mark_try_q <= '0;
            rstate_q   <= R_RET_WR;
          end
        end
        R_RET_WR: begin
          if (w_fire && w_last && (wsrc_q == W_RET)) begin
            rstate_q <= retire_q.left_open ? R_RET_RESP : R_IDLE;
          end
        end
        R_RET_RESP: begin
          if (mark_wr_fail && !mark_try_last) begin
            mark_try_q <= mark_try_q + 1'b1;
            rstate_q   <= R_RET_WR;
          end else if (b_fire && (dram_b_i.id == WidRecord)) begin
            rstate_q <= R_IDLE;
          end
        end
        default: rstate_q <= R_IDLE;
      endcase
    end
  end

  assign rec_rsp_valid_o = (rstate_q == R_RSP);
  assign rec_rsp_o = rec_rsp_q;

  // Count record writes without a response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_out_q <= '0;
    end else begin
      rec_out_q <= rec_out_q
          + RecOutW'(dram_aw_valid_o && dram_aw_ready_i && (aw_q.id == WidRecord))
          - RecOutW'(b_fire && (dram_b_i.id == WidRecord));
    end
  end

  // Hold other record readers while a record write is on its way to DRAM, because the AXI port
  // does not order a read behind a write that has not been answered
  assign rec_write_busy_o = (rec_out_q != '0) || (wsrc_q == W_REC) || (wsrc_q == W_RET);

  // ---------------------------------------------------------------------------
  // Table image
  // ---------------------------------------------------------------------------

  assign img_ar_want = (img_mode_q == I_LOAD) && (img_burst_q != ImageBurstCount);
  assign img_aw_want = (img_mode_q == I_SAVE) && (img_burst_q != ImageBurstCount);

  logic img_written;
  logic rec_write_open;
  logic img_save_end;

  // End a save only once every record write has its response as well. A close writes its
  // record without waiting for the response and then claims the superblock, so the saved
  // image could otherwise name a closed superblock whose record is still the open one.
  assign img_written = (img_b_q == ImageBurstCount) ||
                       (b_fire && (dram_b_i.id == WidImage) &&
                        (img_b_q == ImageBurstCount - 1'b1));
  assign rec_write_open = rec_write_busy_o || (rstate_q == R_WR) || (rstate_q == R_RET_WAIT) ||
                          (rstate_q == R_RET_DATA) || (rstate_q == R_RET_WR) ||
                          (rstate_q == R_RET_RESP);
  assign img_save_end = (img_mode_q == I_SAVE) && img_written && !rec_write_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      img_mode_q <= I_IDLE;
      img_burst_q <= '0;
      img_beat_q <= '0;
      img_b_q <= '0;
      img_low_q <= '0;
      img_load_valid_q <= 1'b0;
      img_load_word_q <= '0;
      img_last_q <= 1'b0;
      img_done_q <= 1'b0;
      img_error_q <= 1'b0;
    end else begin
      img_load_valid_q <= 1'b0;
      img_last_q <= 1'b0;
      img_done_q <= img_last_q;
      if (img_load_start_i || img_save_start_i) begin
        img_mode_q <= img_load_start_i ? I_LOAD : I_SAVE;
        img_burst_q <= '0;
        img_beat_q <= '0;
        img_b_q <= '0;
        img_error_q <= 1'b0;
      end else begin
        if (ar_img || (dram_aw_valid_o && dram_aw_ready_i && (aw_q.id == WidImage))) begin
          img_burst_q <= img_burst_q + 1'b1;
        end
        if (count_r_valid) begin
          img_error_q <= img_error_q || r_error;
        end else if (r_fire && (dram_r_i.id == RidImage)) begin
          img_beat_q  <= img_beat_q + 1'b1;
          img_error_q <= img_error_q || r_error;
          if (!img_beat_q[0]) begin
            img_low_q <= dram_r_i.data;
          end else begin
            img_load_valid_q <= 1'b1;
            img_load_word_q  <= {dram_r_i.data, img_low_q};
          end
          if (img_beat_q == ImageBeatCount - 1'b1) begin
            img_last_q <= 1'b1;
            img_mode_q <= I_IDLE;
          end
        end
        if (b_fire && (dram_b_i.id == WidImage)) begin
          img_b_q <= img_b_q + 1'b1;
          img_error_q <= img_error_q || b_error;
        end
        // Fail the load for a mark that never got through, as for an image read error
        if (mark_failed) begin
          img_error_q <= 1'b1;
        end
        if (img_save_end) begin
          img_last_q <= 1'b1;
          img_mode_q <= I_IDLE;
        end
      end
    end
  end

  // Read the L2P table after the image of a load, so the counts agree with the map after a reset
  assign count_r_valid = r_fire && (dram_r_i.id == RidImage) && count_busy;

  mdn_meta_count u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .l2p_base_i(cfg_i.l2p_base),
      .capacity_i(cfg_i.capacity),
      .start_i   (count_start_i),
      .busy_o    (count_busy),
      .ar_want_o (count_ar_want),
      .ar_o      (count_ar),
      .ar_taken_i(ar_count),
      .r_ready_o (count_r_ready),
      .r_valid_i (count_r_valid),
      .r_i       (dram_r_i),
      .vc_valid_o(count_vc_valid_o),
      .vc_ready_i(count_vc_ready_i),
      .vc_sb_o   (count_vc_sb_o),
      .vc_delta_o(count_vc_delta_o)
  );

  assign count_busy_o = count_busy;

  assign img_load_valid_o = img_load_valid_q;
  assign img_load_word_o = img_load_word_q;
  assign img_done_o = img_done_q;
  assign img_error_o = img_error_q;

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------

  // Serve the image first, then records, queries and the summary copy
  assign ar_free = !ar_valid_q || dram_ar_ready_i;
  assign ar_img = active_q && ar_free && img_ar_want;
  assign ar_count = active_q && ar_free && !img_ar_want && count_ar_want;
  assign ar_rec = active_q && ar_free && !img_ar_want && !count_ar_want && rec_ar_want;
  assign ar_query = active_q && ar_free && !img_ar_want && !count_ar_want && !rec_ar_want &&
                    query_ar_want;
  assign ar_sum = active_q && ar_free && !img_ar_want && !count_ar_want && !rec_ar_want &&
                  !query_ar_want && sum_ar_valid_i;
  assign sum_ar_ready_o = ar_sum;

  // Pick the next request without the ready, which then only loads the register, to keep the
  // port's ready off the address sums
  assign ar_want = active_q && (img_ar_want || count_ar_want || rec_ar_want || query_ar_want ||
                                sum_ar_valid_i);

  always_comb begin
    if (img_ar_want) begin
      ar_next = '{
          id: RidImage,
          addr: cfg_i.table_base + AxiAddrW'({img_burst_q, 7'd0}),
          len: (img_burst_q == ImageBurstCount - 1'b1) ? ImageLastLen : ImageLen
      };
    end else if (count_ar_want) begin
      ar_next = count_ar;
    end else if (rec_ar_want && (rstate_q == R_RET_WAIT)) begin
      ar_next = '{
          id: RidRecord,
          addr: cfg_i.record_base + AxiAddrW'({retire_q.sb, retire_beat, 4'd0}),
          len: '0
      };
    end else if (rec_ar_want) begin
      ar_next = '{
          id: RidRecord,
          addr: cfg_i.record_base + AxiAddrW'({rec_req_i.sb, 7'd0}),
          len: RecordLen
      };
    end else if (query_ar_want) begin
      ar_next = '{
          id: RidP2l,
          addr:
          cfg_i.staging_base
          +
          AxiAddrW
          '(
          {query_q.stream, query_q.page_seq[StagingSeqW-1:0], 4'd0}
          ),
          len: '0
      };
    end else begin
      ar_next = '{id: RidSummary, addr: sum_ar_i.addr, len: sum_ar_i.len};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_free) begin
      ar_valid_q <= ar_want;
      if (ar_want) begin
        ar_q <= ar_next;
      end
    end
  end

  assign dram_ar_valid_o = ar_valid_q;
  assign dram_ar_o = ar_q;

  // ---------------------------------------------------------------------------
  // Read data, always accepted because every read has its room reserved
  // ---------------------------------------------------------------------------

  // Only the count reads while it runs, so its full beat buffer may hold the read data
  assign dram_r_ready_o = active_q && (!count_busy || count_r_ready);
  assign r_fire = dram_r_valid_i && dram_r_ready_o;
  assign r_error = dram_r_i.resp[1];
  assign sum_r_valid_o = r_fire && (dram_r_i.id == RidSummary);
  assign sum_r_data_o = dram_r_i.data;

  // ---------------------------------------------------------------------------
  // Write address and data channels
  // ---------------------------------------------------------------------------

  // Pick the next write: image, retired bit, record, image word, then staged P2L beat
  always_comb begin
    wsrc_pick = W_NONE;
    if (img_aw_want) begin
      wsrc_pick = W_IMG;
    end else if (rstate_q == R_RET_WR) begin
      wsrc_pick = W_RET;
    end else if ((rstate_q == R_WR) && rec_req_valid_i && (rec_out_q != RecOutMax)) begin
      wsrc_pick = W_REC;
    end else if (sync_valid_i) begin
      wsrc_pick = W_SYNC;
    end else if (p2l_held_q) begin
      wsrc_pick = W_P2L;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wsrc_q <= W_NONE;
      aw_valid_q <= 1'b0;
      aw_done_q <= 1'b0;
      aw_q <= '0;
      w_beat_q <= '0;
      w_len_q <= '0;
    end else if (wsrc_q == W_NONE) begin
      if (active_q && (wsrc_pick != W_NONE)) begin
        wsrc_q <= wsrc_pick;
        aw_valid_q <= 1'b1;
        aw_done_q <= 1'b0;
        w_beat_q <= '0;
        unique case (wsrc_pick)
          W_IMG: begin
            aw_q <= '{
                id: WidImage,
                addr: cfg_i.table_base + AxiAddrW'({img_burst_q, 7'd0}),
                len: (img_burst_q == ImageBurstCount - 1'b1) ? ImageLastLen : ImageLen
            };
            w_len_q <= (img_burst_q == ImageBurstCount - 1'b1) ? ImageLastLen : ImageLen;
          end
          W_RET: begin
            aw_q <= '{
                id: WidRecord,
                addr: cfg_i.record_base + AxiAddrW'({retire_q.sb, retire_beat, 4'd0}),
                len: '0
            };
            w_len_q <= '0;
          end
          W_REC: begin
            aw_q <= '{
                id: WidRecord,
                addr: cfg_i.record_base + AxiAddrW'({rec_req_i.sb, 7'd0}),
                len: RecordLen
            };
            w_len_q <= RecordLen;
          end
          W_SYNC: begin
            aw_q <= '{
                id: WidSync,
                addr: cfg_i.table_base + AxiAddrW'({sync_word_idx_i, 5'd0}),
                len: SyncLen
            };
            w_len_q <= SyncLen;
          end
          default: begin
            aw_q <= '{
                id: (p2l_stream_q == STREAM_GC) ? WidP2lGc : WidP2lHost,
                addr: cfg_i.staging_base + p2l_offset_q,
                len: '0
            };
            w_len_q <= '0;
          end
        endcase
      end
    end else begin
      if (dram_aw_valid_o && dram_aw_ready_i) begin
        aw_valid_q <= 1'b0;
        aw_done_q  <= 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_last) begin
          wsrc_q <= W_NONE;
        end
      end
    end
  end

  assign dram_aw_valid_o = aw_valid_q;
  assign dram_aw_o = aw_q;

  // Send the beats of the current write after its address
  assign w_last = (w_beat_q == w_len_q);

  always_comb begin
    dram_w_valid_o = 1'b0;
    dram_w_o = '{data: '0, strb: '1, last: w_last};
    if (aw_done_q) begin
      unique case (wsrc_q)
        W_P2L: begin
          dram_w_valid_o = 1'b1;
          dram_w_o.data  = p2l_data_q;
        end
        W_REC: begin
          dram_w_valid_o = rec_req_valid_i;
          dram_w_o.data  = rec_req_i.record[w_beat_q[RecordBeatW-1:0]*AxiDataW+:AxiDataW];
        end
        W_RET: begin
          dram_w_valid_o = 1'b1;
          dram_w_o.data  = retire_beat_q;
        end
        W_IMG: begin
          dram_w_valid_o = img_save_valid_i;
          dram_w_o.data = w_beat_q[0] ? img_save_word_i[SbWordW-1-:AxiDataW] :
                                         img_save_word_i[AxiDataW-1:0];
        end
        W_SYNC: begin
          dram_w_valid_o = 1'b1;
          dram_w_o.data = w_beat_q[0] ? sync_word_i[SbWordW-1-:AxiDataW] :
                                         sync_word_i[AxiDataW-1:0];
        end
        default: ;
      endcase
    end
  end

  assign w_fire = dram_w_valid_o && dram_w_ready_i;
  assign img_save_ready_o = w_fire && (wsrc_q == W_IMG) && w_beat_q[0];
  assign sync_sent_o = w_fire && w_last && (wsrc_q == W_SYNC);

  // ---------------------------------------------------------------------------
  // Write responses and errors
  // ---------------------------------------------------------------------------

  assign dram_b_ready_o = active_q;
  assign b_fire = dram_b_valid_i && dram_b_ready_o;
  assign b_error = dram_b_i.resp[1];
  assign sync_b_valid_o = b_fire && (dram_b_i.id == WidSync);
  assign sync_b_error_o = b_error;

  // Log a read error once per burst, on its last beat
  assign r_burst_error = r_error || r_err_seen_q[dram_r_i.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_err_seen_q <= '0;
    end else if (r_fire) begin
      r_err_seen_q[dram_r_i.id] <= r_burst_error && !dram_r_i.last;
    end
  end

  assign err_r_valid_o = r_fire && dram_r_i.last && r_burst_error;
  assign err_r_o = '{
          src: ERR_SRC_META,
          code: ERR_AXI,
          info: axi_err_info(1'b0, dram_r_i.id, dram_r_i.resp)
      };
  assign err_b_valid_o = b_fire && b_error;
  assign err_b_o = '{
          src: ERR_SRC_META,
          code: ERR_AXI,
          info: axi_err_info(1'b1, dram_b_i.id, dram_b_i.resp)
      };

  // Fields the engine has no use for
  assign unused_in = ^{sum_ar_i.id, p2l_i.sb, cfg_i};

  `MDN_ASSERT_HANDSHAKE(mdn_meta_dram_ar, dram_ar_valid_o, dram_ar_ready_i, dram_ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_dram_aw, dram_aw_valid_o, dram_aw_ready_i, dram_aw_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_dram_w, dram_w_valid_o, dram_w_ready_i, dram_w_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_p2l_answer, p2l_answer_valid_o, p2l_answer_ready_i, p2l_answer_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_rec_rsp, rec_rsp_valid_o, rec_rsp_ready_i, rec_rsp_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_p2l_in, p2l_valid_i, p2l_ready_o, p2l_i)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_query_in, p2l_query_valid_i, p2l_query_ready_o, p2l_query_i)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_rec_in, rec_req_valid_i, rec_req_ready_o, rec_req_i)
  `MDN_ASSERT_KNOWN(mdn_meta_dram_valid_known, {dram_ar_valid_o, dram_aw_valid_o, dram_w_valid_o})
  `MDN_ASSERT(mdn_meta_p2l_seq_range, p2l_valid_i |-> p2l_i.page_seq < PageSeqW'(1 << StagingSeqW))
  `MDN_ASSERT(mdn_meta_query_seq_range,
              p2l_query_valid_i |-> p2l_query_i.page_seq < PageSeqW'(1 << StagingSeqW))
  `MDN_ASSERT(mdn_meta_rec_range,
              rec_req_valid_i |-> {1'b0, rec_req_i.sb} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(
      mdn_meta_r_expected,
      r_fire |-> ((dram_r_i.id == RidP2l) && (qstate_q == Q_DATA)) || ((dram_r_i.id == RidRecord) && ((rstate_q == R_RD_DATA) || (rstate_q == R_RET_DATA))) || (dram_r_i.id == RidSummary) || ((dram_r_i.id == RidImage) && ((img_mode_q == I_LOAD) || count_busy)))
  `MDN_ASSERT(mdn_meta_save_after_records, img_save_end |-> rec_out_q == '0)
  `MDN_ASSERT(mdn_meta_image_b_expected,
              b_fire && (dram_b_i.id == WidImage) |-> (img_mode_q == I_SAVE) &&
              (img_b_q != ImageBurstCount))
  `MDN_COVER(mdn_meta_cover_save_waits_record,
             (img_mode_q == I_SAVE) && (img_b_q == ImageBurstCount) && rec_write_open)
  `MDN_ASSERT(mdn_meta_rec_out_range, !(b_fire && (dram_b_i.id == WidRecord)) || (rec_out_q != '0))
  `MDN_ASSERT(mdn_meta_answer_clean,
              p2l_answer_valid_o && p2l_answer_o.error |-> p2l_answer_o.lba == '0)
  `MDN_COVER(mdn_meta_cover_query_retry, (qstate_q == Q_WAIT) && (query_try_q != '0))
  `MDN_ASSERT(mdn_meta_mark_own_response, (rstate_q == R_RET_RESP) |-> (rec_out_q == RecOutW'(1)))
  `MDN_ASSERT(mdn_meta_mark_tries_left_open, (mark_try_q != '0) |-> retire_q.left_open)
  `MDN_COVER(mdn_meta_cover_mark_read_retry, (rstate_q == R_RET_WAIT) && (mark_try_q != '0))
  `MDN_COVER(mdn_meta_cover_mark_write_retry, (rstate_q == R_RET_WR) && (mark_try_q != '0))
  `MDN_COVER(mdn_meta_cover_mark_failed, mark_failed)
  `MDN_ASSERT(mdn_meta_sync_word_held, (wsrc_q == W_SYNC) && aw_done_q |-> sync_valid_i)
  `MDN_ASSERT(mdn_meta_retire_last,
              (rstate_q == R_RET_DATA) && r_fire && (dram_r_i.id == RidRecord) |-> dram_r_i.last)

endmodule
