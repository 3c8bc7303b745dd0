// Summary page copy

`include "mdn_assert.svh"

module mdn_meta_copy
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Copy requests
    input  logic         sum_req_valid_i,
    output logic         sum_req_ready_o,
    input  summary_req_t sum_req_i,
    output logic         sum_done_valid_o,
    input  logic         sum_done_ready_i,

    // Staging reads through the DRAM engine
    output logic                    rd_ar_valid_o,
    input  logic                    rd_ar_ready_i,
    output axi_req_t                rd_ar_o,
    input  logic                    rd_valid_i,
    input  logic     [AxiDataW-1:0] rd_data_i,
    input  logic     [         1:0] staged_idle_i,
    input  logic                    p2l_waiting_i,
    output logic                    active_o,
    output stream_e                 stream_o,

    // Buffer port
    output logic     buf_aw_valid_o,
    input  logic     buf_aw_ready_i,
    output axi_req_t buf_aw_o,
    output logic     buf_w_valid_o,
    input  logic     buf_w_ready_i,
    output axi_w_t   buf_w_o,
    input  logic     buf_b_valid_i,
    output logic     buf_b_ready_o,
    input  axi_b_t   buf_b_i,

    // Buffer write errors
    output logic       err_valid_o,
    output err_entry_t err_o
);

  localparam int unsigned FifoCountW = $clog2(ChunkBeats + 1);
  localparam int unsigned RemainW = PageSeqW + 1;
  localparam int unsigned BOutW = ChunkIdxW + 1;
  localparam logic [ChunkIdxW-1:0] LastChunk = ChunkIdxW'(Chunks - 1);
  localparam logic [AxiLenW-1:0] ChunkLen = AxiLenW'(ChunkBeats - 1);
  localparam int unsigned HandleChunkW = $clog2(ChunksPerHandle);
  localparam int unsigned ChunkOffsetW = UnitShift - HandleChunkW;

  logic active_q;
  logic unused_in;
  copy_state_e cstate_q;
  summary_req_t req_q;
  logic signed [RemainW-1:0] remain_q;
  logic [SummaryBeatW-1:0] valid_beats;

  // Read side
  logic [SummaryBeatW-1:0] rd_left_q;
  logic [SummaryBeatW-1:0] rd_beat_q;
  logic [ChunkBeatW-1:0] rd_len;
  logic [FifoCountW-1:0] inflight_q;
  logic rd_issue;

  // Staged beats
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic fifo_pop;
  logic [AxiDataW-1:0] fifo_data;
  logic [FifoCountW-1:0] fifo_count;

  // Write side
  logic [SummaryBeatW-1:0] wr_left_q;
  logic [ChunkIdxW-1:0] chunk_q;
  logic [HandleW-1:0] handle_q;
  logic [ChunkBeatW-1:0] wr_data_beats;
  logic [ChunkBeatW-1:0] w_data_beats_q;
  logic aw_valid_q;
  axi_req_t aw_q;
  logic w_active_q;
  logic [ChunkBeatW-1:0] w_beat_q;
  logic w_fire;
  logic w_last;
  logic w_from_fifo;
  logic aw_issue;
  logic chunks_done_q;
  logic [BOutW-1:0] b_out_q;
  logic b_fire;

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Beats of the page that hold data: data_pages - page * 1024, clamped to 0..1024
  always_comb begin
    if (remain_q <= 0) begin
      valid_beats = '0;
    end else if (remain_q >= $signed(RemainW'(SummaryBeats))) begin
      valid_beats = SummaryBeatW'(SummaryBeats);
    end else begin
      valid_beats = SummaryBeatW'(remain_q);
    end
  end

  // Size of the next read and the data beats of the next chunk
  assign rd_len = (rd_left_q >= SummaryBeatW'(ChunkBeats)) ? ChunkBeatW'(ChunkBeats) :
                                                              ChunkBeatW'(rd_left_q);
  assign wr_data_beats = (wr_left_q >= SummaryBeatW'(ChunkBeats)) ? ChunkBeatW'(ChunkBeats) :
                                                                     ChunkBeatW'(wr_left_q);

  // Hold a request back while a P2L beat waits. The copy blocks the beats of its
  // stream, so a beat left waiting would be staged only after the copy read it.
  assign sum_req_ready_o = active_q && (cstate_q == C_IDLE) && !p2l_waiting_i;

  // Sequence one copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cstate_q <= C_IDLE;
      req_q <= '0;
      remain_q <= '0;
      rd_left_q <= '0;
      wr_left_q <= '0;
    end else begin
      unique case (cstate_q)
        C_IDLE: begin
          if (sum_req_valid_i && sum_req_ready_o) begin
            req_q <= sum_req_i;
            remain_q <= $signed(
                {1'b0, sum_req_i.data_pages}
            ) - $signed(
                RemainW'({sum_req_i.summary_page, 10'd0})
            );
            cstate_q <= C_SIZE;
          end
        end
        C_SIZE: begin
          rd_left_q <= valid_beats;
          wr_left_q <= valid_beats;
          cstate_q  <= C_WAIT;
        end
        C_WAIT: begin
          if (staged_idle_i[req_q.stream]) begin
            cstate_q <= C_RUN;
          end
        end
        C_RUN: begin
          if (rd_issue) begin
            rd_left_q <= rd_left_q - SummaryBeatW'(rd_len);
          end
          if (aw_issue) begin
            wr_left_q <= wr_left_q - SummaryBeatW'(wr_data_beats);
          end
          if (chunks_done_q && !w_active_q && !aw_valid_q) begin
            cstate_q <= C_DRAIN;
          end
        end
        C_DRAIN: begin
          if (b_out_q == '0) begin
            cstate_q <= C_DONE;
          end
        end
        C_DONE: begin
          if (sum_done_ready_i) begin
            cstate_q <= C_IDLE;
          end
        end
        default: cstate_q <= C_IDLE;
      endcase
    end
  end

  assign sum_done_valid_o = (cstate_q == C_DONE);
  assign active_o = (cstate_q != C_IDLE);
  assign stream_o = req_q.stream;

  // Read staging while the eight-beat buffer has room for the whole burst
  assign rd_ar_valid_o = (cstate_q == C_RUN) && (rd_left_q != '0) &&
      ((FifoCountW + 1)'(fifo_count) + (FifoCountW + 1)'(inflight_q) + (FifoCountW + 1)'(rd_len)
       <= (FifoCountW + 1)'(ChunkBeats));
  assign rd_ar_o = '{
          id: RidSummary,
          addr:
          cfg_i.staging_base
          +
          AxiAddrW
          '(
          {
          req_q.stream
          ,
          req_q.summary_page[StagingSeqW-SummaryBeatW:0]
          ,
          rd_beat_q[SummaryBeatW-2:0]
          ,
          4'd0
          }
          ),
          len: AxiLenW'(rd_len - 1'b1)
      };
  assign rd_issue = rd_ar_valid_o && rd_ar_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q  <= '0;
      inflight_q <= '0;
    end else begin
      if (cstate_q == C_SIZE) begin
        rd_beat_q <= '0;
      end else if (rd_issue) begin
        rd_beat_q <= rd_beat_q + SummaryBeatW'(rd_len);
      end
      inflight_q <= inflight_q + (rd_issue ? FifoCountW'(rd_len) : '0) - FifoCountW'(rd_valid_i);
    end
  end

  mdn_fifo #(
      .Width(AxiDataW),
      .Depth(ChunkBeats)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rd_valid_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i (rd_data_i),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_data),
      .count_o     (fifo_count)
  );

  // Write one eight-beat chunk once its data beats are buffered. A chunk of all ones has no
  // data beats, so its address goes with the last beat of the chunk before it.
  assign aw_issue = (cstate_q == C_RUN) && !chunks_done_q && !aw_valid_q &&
                    (w_active_q ? (w_fire && w_last && wr_data_beats == '0) :
                                  (fifo_count >= FifoCountW'(wr_data_beats)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_active_q <= 1'b0;
      w_beat_q <= '0;
      w_data_beats_q <= '0;
      chunk_q <= '0;
      handle_q <= '0;
      chunks_done_q <= 1'b0;
    end else begin
      if (cstate_q == C_SIZE) begin
        chunk_q <= '0;
        handle_q <= req_q.handle_base;
        chunks_done_q <= 1'b0;
      end
      if (aw_issue) begin
        aw_valid_q <= 1'b1;
        aw_q <= '{
            id: WidSummary,
            addr:
            cfg_i.buffer_base
            +
            AxiAddrW
            '(
            {handle_q, chunk_q[HandleChunkW-1:0], ChunkOffsetW'(0)}
            ),
            len: ChunkLen
        };
        w_data_beats_q <= wr_data_beats;
        w_beat_q <= '0;
        w_active_q <= 1'b1;
        chunk_q <= chunk_q + 1'b1;
        chunks_done_q <= (chunk_q == LastChunk);
        if (chunk_q[HandleChunkW-1:0] == '1) begin
          handle_q <= handle_q + 1'b1;
        end
      end else if (buf_aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (w_fire && !aw_issue) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_last) begin
          w_active_q <= 1'b0;
        end
      end
    end
  end

  assign buf_aw_valid_o = aw_valid_q;
  assign buf_aw_o = aw_q;

  // Data beats come from the buffer, the rest of the chunk is all ones
  assign w_from_fifo = (w_beat_q < w_data_beats_q);
  assign w_last = (w_beat_q == ChunkBeatW'(ChunkBeats - 1));
  assign buf_w_valid_o = w_active_q && !aw_valid_q;
  assign buf_w_o = '{data: w_from_fifo ? fifo_data : '1, strb: '1, last: w_last};
  assign w_fire = buf_w_valid_o && buf_w_ready_i;
  assign fifo_pop = w_fire && w_from_fifo;

  // Count write responses
  assign buf_b_ready_o = active_q;
  assign b_fire = buf_b_valid_i && buf_b_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_out_q <= '0;
    end else begin
      b_out_q <= b_out_q + BOutW'(buf_aw_valid_o && buf_aw_ready_i) - BOutW'(b_fire);
    end
  end

  assign err_valid_o = b_fire && buf_b_i.resp[1];
  assign err_o = '{
          src: ERR_SRC_META,
          code: ERR_AXI,
          info: axi_err_info(1'b1, buf_b_i.id, buf_b_i.resp) | 32'h100
      };

  // Fields the copy has no use for
  assign unused_in = ^{cfg_i, req_q.sb, req_q.data_pages, fifo_pop_valid, fifo_push_ready};

  `MDN_ASSERT_INIT(mdn_meta_copy_chunks, Chunks == ChunksPerHandle * SectorsPerPage)

  `MDN_ASSERT_HANDSHAKE(mdn_meta_sum_in, sum_req_valid_i, sum_req_ready_o, sum_req_i)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_buf_aw, buf_aw_valid_o, buf_aw_ready_i, buf_aw_o)
  `MDN_ASSERT_HANDSHAKE(mdn_meta_buf_w, buf_w_valid_o, buf_w_ready_i, buf_w_o)
  `MDN_ASSERT(mdn_meta_sum_done_hold, sum_done_valid_o && !sum_done_ready_i |=> sum_done_valid_o)
  `MDN_ASSERT(mdn_meta_copy_room, rd_valid_i |-> fifo_push_ready)
  `MDN_ASSERT(mdn_meta_copy_fifo_data, fifo_pop |-> fifo_pop_valid)
  `MDN_ASSERT(mdn_meta_copy_page_range,
              sum_req_valid_i |-> sum_req_i.summary_page < PageW'(SummaryPagesMax))
  `MDN_ASSERT(mdn_meta_copy_b_expected, b_fire |-> (b_out_q != '0))
  `MDN_COVER(mdn_meta_copy_cover_overlap, aw_issue && w_active_q)

endmodule
