// Parity write-through jobs and reconstruction write-outs

`include "mdn_assert.svh"

module mdn_parity_write
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Accepted XOR requests and reconstruction XORs
    input  logic       xor_take_i,
    input  xor_req_t   xor_i,
    input  logic       xor_slot_end_i,
    output logic       job_accept_ready_o,
    input  logic       rx_take_i,
    input  recon_xor_t rx_i,
    output logic       rjob_push_ready_o,

    // Job heads for the datapath
    output logic                job_valid_o,
    output wr_job_t             job_head_o,
    input  logic                job_start_i,
    input  logic                job_pop_i,
    output logic                start_ok_o,
    output logic                rjob_valid_o,
    output wr_job_t             rjob_head_o,
    input  logic                rjob_start_i,
    input  logic    [WordW-1:0] rjob_word_i,
    input  logic                rjob_pop_i,
    output logic                rstart_ok_o,

    // Recon reads given up
    input logic                rerr_valid_i,
    input logic                rerr_final_i,
    input logic                rerr_recon_i,
    input logic [   SlotW-1:0] rerr_slot_i,
    input logic [QuarterW-1:0] rerr_quarter_i,

    // Buffer write address and response
    output logic     aw_valid_o,
    input  logic     aw_ready_i,
    output axi_req_t aw_o,
    output logic     aw_end_o,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    input  axi_b_t   b_i,

    // Reconstruction answers
    output logic            rx_done_valid_o,
    input  logic            rx_done_ready_i,
    output recon_xor_done_t rx_done_o,

    // Write-through responses for the descriptors and the error log
    output logic               wt_done_o,
    output logic [  SlotW-1:0] wt_slot_o,
    output logic               b_error_o,
    output logic [HandleW-1:0] b_handle_o,
    output logic               wt_unprot_o,

    output logic pad_ready_o,
    output logic idle_o
);

  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned ResponseCountW = $clog2(ResponseDepth + 1);
  localparam int unsigned ReconCountW = $clog2(ReconResponses + 1);
  localparam logic [WordW-1:0] RjobLastChunk = WordW'((1 << WordW) - ChunkBeats / 2);

  logic active_q;

  // Write-through jobs, write addresses and responses
  logic job_fifo_valid;
  wr_job_t job_fifo_head;
  logic job_fifo_pop;
  logic in_job_q;
  logic from_retry_q;
  logic use_retry;
  logic wretry_push;
  wr_job_t wretry_push_data;
  logic wretry_push_ready;
  logic wretry_valid;
  wr_job_t wretry_head;
  logic wretry_pop;
  logic [ResponseCountW-1:0] wretry_count;
  logic b_retry;
  logic b_give_up;
  logic rjob_again;
  logic rjob_again_q;
  wr_job_t rjob_again_data_q;
  logic rx_werr_all;
  logic rjob_push;
  wr_job_t rjob_push_entry;
  logic job_push;
  wr_job_t job_push_data;
  logic job_push_ready;
  logic job_valid;
  wr_job_t job_head;
  logic job_pop;
  logic job_start;
  logic [JobCountW-1:0] job_count;
  logic start_ok;
  logic aw_valid_q;
  axi_req_t aw_q;
  logic aw_end_q;
  wr_job_t bp_push_data;
  logic bp_push_ready;
  logic bp_valid;
  wr_job_t bp_head;
  logic bp_pop;
  logic [ResponseCountW-1:0] bp_count;
  logic b_take;
  logic b_error;

  // Reconstruction write-outs and answers
  logic rjob_push_ready;
  wr_job_t rjob_push_data;
  logic rjob_valid;
  wr_job_t rjob_head;
  logic rjob_pop;
  logic rjob_start;
  logic [WordW-1:0] rjob_word;
  logic rstart_ok;
  logic [$clog2(ReconJobDepth+1)-1:0] rjob_count;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_error_q;
  logic bp_rx_error;
  logic [ReconCountW-1:0] rx_resp_q;
  logic rx_werr_q;
  logic rx_done_push;
  recon_xor_done_t rx_done_push_data;
  logic rx_done_push_ready;
  logic [$clog2(ReconJobDepth+1)-1:0] rx_done_count;

  // Fill of the pad handle
  logic enable_q;
  logic fill_req_q;
  logic fill_go;
  logic pad_ready_q;

  logic xor_take;
  logic rx_take;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign xor_take = xor_take_i;
  assign rx_take = rx_take_i;
  assign job_pop = job_pop_i;
  assign job_start = job_start_i;
  assign rjob_pop = rjob_pop_i;
  assign rjob_start = rjob_start_i;
  assign rjob_word = rjob_word_i;

  // Give the pad-handle fill the job queue ahead of a final member
  assign job_accept_ready_o = job_push_ready && !fill_req_q;
  assign rjob_push_ready_o = rjob_push_ready && !rjob_again_q;
  assign job_valid_o = job_valid;
  assign job_head_o = job_head;
  assign start_ok_o = start_ok;
  assign rjob_valid_o = rjob_valid;
  assign rjob_head_o = rjob_head;
  assign rstart_ok_o = rstart_ok;

  // Queue a job as each final member arrives, and the pad-handle fill at enable. A stream job
  // is marked last when its member closes the last open quarter of its slot.
  assign fill_go  = active_q && fill_req_q && job_push_ready;
  assign job_push = fill_go || (xor_take && xor_i.final_member);

  always_comb begin
    job_push_data.tries = '0;
    job_push_data.fill  = fill_go;
    job_push_data.recon = 1'b0;
    job_push_data.last  = !fill_go && xor_slot_end_i;
    if (fill_go) begin
      job_push_data.stream = STREAM_HOST;
      job_push_data.slot = '0;
      job_push_data.quarter = '0;
      job_push_data.handle = cfg_i.pad_handle;
    end else begin
      job_push_data.stream = xor_i.stream;
      job_push_data.slot = xor_i.slot;
      job_push_data.quarter = xor_i.sector;
      job_push_data.handle = cfg_i.parity_handle_base + HandleW'({xor_i.slot, xor_i.sector});
    end
  end

  mdn_fifo #(
      .Width($bits(wr_job_t)),
      .Depth(JobDepth),
      .CheckPushHold(1'b0)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_push),
      .push_ready_o(job_push_ready),
      .push_data_i (job_push_data),
      .pop_valid_o (job_fifo_valid),
      .pop_ready_i (job_fifo_pop),
      .pop_data_o  (job_fifo_head),
      .count_o     (job_count)
  );

  // Send a failed write-through again ahead of the queued jobs, once the job in progress has
  // made its last word. The quarter is still in the slot, because its descriptor waits for
  // the write.
  mdn_fifo #(
      .Width($bits(wr_job_t)),
      .Depth(ResponseDepth),
      .CheckPushHold(1'b0)
  ) u_write_retries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wretry_push),
      .push_ready_o(wretry_push_ready),
      .push_data_i (wretry_push_data),
      .pop_valid_o (wretry_valid),
      .pop_ready_i (wretry_pop),
      .pop_data_o  (wretry_head),
      .count_o     (wretry_count)
  );

  assign use_retry = in_job_q ? from_retry_q : wretry_valid;
  assign job_valid = use_retry || job_fifo_valid;
  assign job_head = use_retry ? wretry_head : job_fifo_head;
  assign wretry_pop = job_pop && use_retry;
  assign job_fifo_pop = job_pop && !use_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      from_retry_q <= 1'b0;
    end else if (job_pop) begin
      in_job_q <= 1'b0;
    end else if (job_start) begin
      in_job_q <= 1'b1;
      from_retry_q <= use_retry;
    end
  end

  // Queue a recon write-out as its last XOR arrives
  always_comb begin
    rjob_push_data = '0;
    rjob_push_data.recon = 1'b1;
    rjob_push_data.slot = rx_i.qtr.slot;
    rjob_push_data.quarter = rx_i.qtr.quarter;
    rjob_push_data.handle = rx_i.dest_handle;
  end

  mdn_fifo #(
      .Width($bits(wr_job_t)),
      .Depth(ReconJobDepth)
  ) u_recon_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rjob_push),
      .push_ready_o(rjob_push_ready),
      .push_data_i (rjob_push_entry),
      .pop_valid_o (rjob_valid),
      .pop_ready_i (rjob_pop),
      .pop_data_o  (rjob_head),
      .count_o     (rjob_count)
  );

  // Send the write address as the first word of a job or recon chunk is made. Recon chunks keep
  // their own share of the response queue, so a stream job always finds room.
  assign start_ok  = !aw_valid_q && bp_push_ready;
  assign rstart_ok = !aw_valid_q && bp_push_ready && (rx_resp_q != ReconCountW'(ReconResponses));

  always_comb begin
    bp_push_data = job_head;
    if (rjob_start) begin
      bp_push_data = rjob_head;
      bp_push_data.last = (rjob_word == RjobLastChunk);
    end
  end

  // Mark the first attempt of a slot's last write-through as the end of the slot's bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_end_q <= 1'b0;
    end else if (job_start) begin
      aw_valid_q <= 1'b1;
      aw_q.id <= WriteId;
      aw_q.addr <= cfg_i.buffer_base + AxiAddrW'({job_head.handle, 12'h000});
      aw_q.len <= UnitLen;
      aw_end_q <= job_head.last && (job_head.tries == '0);
    end else if (rjob_start) begin
      aw_valid_q <= 1'b1;
      aw_q.id <= WriteId;
      aw_q.addr <= cfg_i.buffer_base + AxiAddrW'({rjob_head.handle, rjob_word, 5'h00});
      aw_q.len <= ReconWriteLen;
      aw_end_q <= 1'b0;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_end_o = aw_end_q;
  assign aw_o = aw_q;

  // Wait for the response of each job started
  mdn_fifo #(
      .Width($bits(wr_job_t)),
      .Depth(ResponseDepth),
      .CheckPushHold(1'b0)
  ) u_responses (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(job_start || rjob_start),
      .push_ready_o(bp_push_ready),
      .push_data_i (bp_push_data),
      .pop_valid_o (bp_valid),
      .pop_ready_i (bp_pop),
      .pop_data_o  (bp_head),
      .count_o     (bp_count)
  );

  assign b_ready_o = active_q && rx_done_push_ready;
  assign b_take = b_valid_i && b_ready_o;
  assign bp_pop = b_take;
  assign b_error = b_take && (b_i.resp != AxiRespOkay);
  assign b_retry = (bp_head.tries != TriesW'(MaxRetries));
  assign b_give_up = b_error && !b_retry;

  // Queue a failed write-through or pad-handle fill again
  assign wretry_push = b_error && b_retry && !bp_head.recon;
  always_comb begin
    wretry_push_data = bp_head;
    wretry_push_data.tries = bp_head.tries + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Reconstruction answers
  // ---------------------------------------------------------------------------

  // Mark a lent quarter whose reads were given up, from its first XOR on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_error_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int q = 0; q < QuartersPerSlot; q++) begin
          if (rx_take && rx_i.first && rx_i.qtr.slot == SlotW'(s) && rx_i.qtr.quarter == QuarterW'(q)) begin
            rx_error_q[s][q] <= 1'b0;
          end else if (rerr_valid_i && rerr_final_i && rerr_recon_i && rerr_slot_i == SlotW'(s)
                       && rerr_quarter_i == QuarterW'(q)) begin
            rx_error_q[s][q] <= 1'b1;
          end
        end
      end
    end
  end

  // Count the recon chunks waiting for responses and gather their errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_resp_q <= '0;
      rx_werr_q <= 1'b0;
    end else begin
      rx_resp_q <= rx_resp_q + ReconCountW'(rjob_start) - ReconCountW'(b_take && bp_head.recon);
      if (b_take && bp_head.recon) begin
        rx_werr_q <= !bp_head.last && (rx_werr_q || b_error);
      end
    end
  end

  // Write the whole quarter out again when a chunk failed, else answer after the last chunk
  assign rx_werr_all = rx_werr_q || b_error;
  assign rjob_again = b_take && bp_head.recon && bp_head.last && rx_werr_all && b_retry;
  assign rx_done_push = b_take && bp_head.recon && bp_head.last && !rjob_again;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rjob_again_q <= 1'b0;
      rjob_again_data_q <= '0;
    end else begin
      rjob_again_q <= rjob_again;
      if (rjob_again) begin
        rjob_again_data_q <= bp_head;
        rjob_again_data_q.last <= 1'b0;
        rjob_again_data_q.tries <= bp_head.tries + 1'b1;
      end
    end
  end

  // The quarter's write-out left the queue, so a repeat always finds room. Recon requests are
  // held off in that cycle to free the push.
  assign rjob_push = rjob_again_q || (rx_take && rx_i.last);
  assign rjob_push_entry = rjob_again_q ? rjob_again_data_q : rjob_push_data;
  assign rx_done_push_data.qtr.slot = bp_head.slot;
  assign rx_done_push_data.qtr.quarter = bp_head.quarter;
  always_comb begin
    bp_rx_error = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (bp_head.slot == SlotW'(slot)) begin
        bp_rx_error = rx_error_q[slot][bp_head.quarter];
      end
    end
  end

  assign rx_done_push_data.error = rx_werr_all || bp_rx_error;

  mdn_fifo #(
      .Width($bits(recon_xor_done_t)),
      .Depth(ReconJobDepth)
  ) u_recon_done (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rx_done_push),
      .push_ready_o(rx_done_push_ready),
      .push_data_i (rx_done_push_data),
      .pop_valid_o (rx_done_valid_o),
      .pop_ready_i (rx_done_ready_i),
      .pop_data_o  (rx_done_o),
      .count_o     (rx_done_count)
  );



  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      fill_req_q <= 1'b0;
      pad_ready_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
      if (!cfg_i.enable) begin
        fill_req_q  <= 1'b0;
        pad_ready_q <= 1'b0;
      end else if (!enable_q) begin
        fill_req_q <= 1'b1;
      end else begin
        if (fill_go) begin
          fill_req_q <= 1'b0;
        end
        if (b_take && bp_head.fill && !(b_error && b_retry)) begin
          pad_ready_q <= 1'b1;
        end
      end
    end
  end

  assign pad_ready_o = pad_ready_q;


  // Count write-through responses toward the slot's descriptor
  assign wt_done_o = b_take && !bp_head.fill && !bp_head.recon && !(b_error && b_retry);
  assign wt_unprot_o = b_give_up && !bp_head.fill && !bp_head.recon;
  assign wt_slot_o = bp_head.slot;
  assign b_error_o = b_error;
  assign b_handle_o = bp_head.handle;

  assign idle_o = !job_valid && !bp_valid && !aw_valid_q && !fill_req_q && !rjob_valid
                  && !rx_done_valid_o && !rjob_again_q;

  // Fields this module does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, xor_i, job_count, bp_count, rjob_count, rx_done_count,
                           bp_head.stream, rx_i.handle, wretry_count};

  `MDN_ASSERT_HANDSHAKE(mdn_parity_aw, aw_valid_o, aw_ready_i, {aw_o, aw_end_o})
  `MDN_ASSERT(mdn_parity_job_push_room, job_push |-> job_push_ready)
  `MDN_ASSERT(mdn_parity_job_start_room, job_start |-> start_ok)
  `MDN_ASSERT(mdn_parity_response_expected, b_valid_i |-> bp_valid && b_i.id == WriteId)
  `MDN_ASSERT(mdn_parity_one_job_source, !(fill_go && xor_take && xor_i.final_member))
  `MDN_ASSERT(mdn_parity_rx_done_room, rx_done_push |-> rx_done_push_ready)
  `MDN_ASSERT(mdn_parity_rx_responses, rx_resp_q <= ReconCountW'(ReconResponses))
  `MDN_ASSERT(mdn_parity_rx_start_room, rjob_start |-> rstart_ok)
  `MDN_ASSERT(mdn_parity_write_retry_room, wretry_push |-> wretry_push_ready)
  `MDN_ASSERT(mdn_parity_write_retries_bounded,
              (ResponseCountW + 1)'(bp_count) + (ResponseCountW + 1)'(wretry_count)
              <= (ResponseCountW + 1)'(ResponseDepth))
  `MDN_ASSERT(mdn_parity_rx_again_room, rjob_again_q |-> rjob_push_ready && !(rx_take && rx_i.last))
  `MDN_COVER(mdn_parity_cover_write_retry, wretry_push)
  `MDN_COVER(mdn_parity_cover_recon_write_again, rjob_again)
  `MDN_ASSERT_KNOWN(mdn_parity_aw_ready_known, aw_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_b_valid_known, b_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_rx_done_ready_known, rx_done_ready_i)

`ifdef MDN_ASSERTIONS_ON
  // Count the first attempts of each slot's write-through jobs
  logic wt_first;
  logic wt_fourth;
  logic [NumSlots-1:0][QuarterW-1:0] wt_starts_q;

  assign wt_first  = job_start && !job_head.fill && (job_head.tries == '0);
  assign wt_fourth = (wt_starts_q[job_head.slot] == QuarterW'(QuartersPerSlot - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_starts_q <= '0;
    end else if (wt_first) begin
      wt_starts_q[job_head.slot] <= wt_starts_q[job_head.slot] + 1'b1;
    end
  end

  // The fourth first attempt of a slot, and only that one, is marked as its last
  `MDN_ASSERT(mdn_parity_slot_end_fourth, wt_first |-> job_head.last == wt_fourth)
`endif

endmodule
