// Parity slot entry proof harness

module mdn_fv_parity
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input cfg_t       cfg_i,
    input logic       slot_want_i,
    input logic       slot_take_i,
    input logic       xor_valid_i,
    input xor_req_t   xor_i,
    input logic       par_desc_valid_i,
    input prog_desc_t par_desc_i,
    input logic       prog_ready_i,
    input logic       unprot_ready_i,
    input logic       slot_free_valid_i,
    input slot_free_t slot_free_i,
    input logic       ar_ready_i,
    input logic       r_valid_i,
    input axi_r_t     r_i,
    input logic       aw_ready_i,
    input logic       w_ready_i,
    input logic       b_valid_i,
    input axi_b_t     b_i,
    input logic       err_ready_i
);

  localparam int unsigned CountW = 7;
  localparam int unsigned WtCountW = 3;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked slot and quarter once
  logic [SlotW-1:0] watch_slot_q;
  logic [QuarterW-1:0] watch_quarter_q;

  always_ff @(posedge clk_i) begin
    watch_slot_q <= watch_slot_q;
    watch_quarter_q <= watch_quarter_q;
  end

  always_comb begin
    assume (32'(watch_slot_q) < NumSlots);
  end

  // ---------------------------------------------------------------------------
  // Parity unit, with the reconstruction ports idle
  // ---------------------------------------------------------------------------

  logic slot_valid;
  logic [SlotW-1:0] slot;
  logic xor_ready;
  logic [1:0][XorSeqW-1:0] xor_retired;
  logic par_desc_ready;
  logic prog_valid;
  prog_desc_t prog;
  logic unprot_valid;
  logic [SlotW-1:0] unprot_slot;
  logic slot_free_ready;
  logic qtr_req_ready;
  quarter_t qtr;
  logic held_valid;
  logic [SlotW-1:0] held_slot;
  logic rx_ready;
  logic rx_done_valid;
  recon_xor_done_t rx_done;
  logic ar_valid;
  axi_req_t ar;
  logic r_ready;
  logic aw_valid;
  axi_req_t aw;
  logic aw_lock;
  logic aw_lock_end;
  logic w_valid;
  axi_w_t w;
  logic b_ready;
  logic pad_ready;
  logic idle;
  logic err_valid;
  err_entry_t err;

  mdn_parity u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .slot_want_i      (slot_want_i),
      .slot_valid_o     (slot_valid),
      .slot_o           (slot),
      .slot_take_i      (slot_take_i),
      .xor_valid_i      (xor_valid_i),
      .xor_ready_o      (xor_ready),
      .xor_i            (xor_i),
      .xor_retired_o    (xor_retired),
      .par_desc_valid_i (par_desc_valid_i),
      .par_desc_ready_o (par_desc_ready),
      .par_desc_i       (par_desc_i),
      .prog_valid_o     (prog_valid),
      .prog_ready_i     (prog_ready_i),
      .prog_o           (prog),
      .unprot_valid_o   (unprot_valid),
      .unprot_ready_i   (unprot_ready_i),
      .unprot_slot_o    (unprot_slot),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_ready_o(slot_free_ready),
      .slot_free_i      (slot_free_i),
      .qtr_req_valid_i  (1'b0),
      .qtr_req_ready_o  (qtr_req_ready),
      .qtr_o            (qtr),
      .qtr_ret_valid_i  (1'b0),
      .qtr_ret_i        ('0),
      .held_valid_o     (held_valid),
      .held_slot_o      (held_slot),
      .rx_valid_i       (1'b0),
      .rx_ready_o       (rx_ready),
      .rx_i             ('0),
      .rx_done_valid_o  (rx_done_valid),
      .rx_done_ready_i  (1'b1),
      .rx_done_o        (rx_done),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready_i),
      .ar_o             (ar),
      .r_valid_i        (r_valid_i),
      .r_ready_o        (r_ready),
      .r_i              (r_i),
      .aw_valid_o       (aw_valid),
      .aw_ready_i       (aw_ready_i),
      .aw_o             (aw),
      .aw_lock_o        (aw_lock),
      .aw_lock_end_o    (aw_lock_end),
      .w_valid_o        (w_valid),
      .w_ready_i        (w_ready_i),
      .w_o              (w),
      .b_valid_i        (b_valid_i),
      .b_ready_o        (b_ready),
      .b_i              (b_i),
      .pad_ready_o      (pad_ready),
      .idle_o           (idle),
      .err_valid_o      (err_valid),
      .err_ready_i      (err_ready_i),
      .err_o            (err)
  );

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------

  // Parity programs sent and not yet freed, per slot
  logic [NumSlots-1:0] prog_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_out_q <= '0;
    end else begin
      if (prog_valid && prog_ready_i) begin
        prog_out_q[prog.slot] <= 1'b1;
      end
      if (slot_free_valid_i && slot_free_ready) begin
        prog_out_q[slot_free_i.slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      // Streams take only an offered slot, send work only for their own open quarters, and one
      // descriptor per stripe
      assume (!slot_take_i || slot_valid);
      if (xor_valid_i) begin
        assume (32'(xor_i.slot) < NumSlots && u_dut.taken[xor_i.slot]
                && !u_dut.closed_q[xor_i.slot][xor_i.sector]);
      end
      if (par_desc_valid_i) begin
        assume (32'(par_desc_i.slot) < NumSlots && u_dut.taken[par_desc_i.slot]
                && !u_dut.u_desc.desc_valid_q[par_desc_i.slot] && !prog_out_q[par_desc_i.slot]
                && !(u_dut.u_desc.prog_valid_q && u_dut.u_desc.prog_q.slot == par_desc_i.slot));
      end

      // The scheduler frees a slot only after its parity program, and holds none
      if (slot_free_valid_i) begin
        assume (32'(slot_free_i.slot) < NumSlots && prog_out_q[slot_free_i.slot]
                && !slot_free_i.hold);
      end

      // The buffer answers only the reads and writes it was sent, a read burst ending on its
      // sixteenth beat or at the end of the unit
      if (r_valid_i) begin
        assume ((r_i.id == MemberId || r_i.id == FinalId)
                && u_dut.u_xor.ctx_valid[u_dut.u_xor.r_class]
                && r_i.last == (u_dut.u_xor.r_beat[3:0] == 4'hF
                                && (!u_dut.u_xor.r_class || u_dut.u_xor.r_beat == '1)));
      end
      if (b_valid_i) begin
        assume (u_dut.u_write.bp_valid && b_i.id == WriteId);
      end
    end
  end

  // The buffer answers a write only after its last beat
  logic [CountW-1:0] wlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wlast_q <= '0;
    end else begin
      wlast_q <= wlast_q + CountW'(w_valid && w_ready_i && w.last) - CountW'(b_valid_i && b_ready);
    end
  end

  always_comb begin
    if (!first_q && b_valid_i) begin
      assume (wlast_q != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Units of the tracked slot's quarters and its parity program
  // ---------------------------------------------------------------------------

  logic take_hit;
  logic desc_hit;
  logic prog_hit;
  logic [QuartersPerSlot-1:0] xor_hit;
  logic [QuartersPerSlot-1:0] again_hit;
  logic [QuartersPerSlot-1:0] done_hit;
  logic [QuartersPerSlot-1:0] pop_hit;
  logic [QuartersPerSlot-1:0] answer_hit;
  logic [QuartersPerSlot-1:0][CountW-1:0] open_q;
  logic [QuartersPerSlot-1:0][CountW-1:0] open_d;
  logic [QuartersPerSlot-1:0] popped_q;
  logic [QuartersPerSlot-1:0] answered_q;
  logic desc_seen_q;

  assign take_hit = u_dut.take && u_dut.take_slot == watch_slot_q;
  assign desc_hit = par_desc_valid_i && par_desc_ready && par_desc_i.slot == watch_slot_q;
  assign prog_hit = prog_valid && prog_ready_i && prog.slot == watch_slot_q;

  always_comb begin
    for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
      xor_hit[q] = u_dut.xor_take && !xor_i.pad && xor_i.slot == watch_slot_q
                   && xor_i.sector == QuarterW'(q);
      again_hit[q] = u_dut.again_valid && u_dut.again_slot == watch_slot_q
                     && u_dut.again_quarter == QuarterW'(q);
      done_hit[q] = u_dut.done_valid && u_dut.done_slot == watch_slot_q
                    && u_dut.done_quarter == QuarterW'(q);
      pop_hit[q] = u_dut.job_pop && !u_dut.job_head.fill && u_dut.job_head.slot == watch_slot_q
                   && u_dut.job_head.quarter == QuarterW'(q);
      answer_hit[q] = u_dut.wt_done && u_dut.wt_slot == watch_slot_q
                      && u_dut.u_write.bp_head.quarter == QuarterW'(q);

      // Count the units and retry passes of the quarter still to be summed
      open_d[q] = open_q[q] + CountW'(xor_hit[q]) + CountW'(again_hit[q]) - CountW'(done_hit[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= '0;
      popped_q    <= '0;
      answered_q  <= '0;
      desc_seen_q <= 1'b0;
    end else begin
      open_q <= open_d;
      if (take_hit) begin
        popped_q   <= '0;
        answered_q <= '0;
      end else begin
        popped_q   <= popped_q | pop_hit;
        answered_q <= answered_q | answer_hit;
      end
      if (take_hit || prog_hit) begin
        desc_seen_q <= 1'b0;
      end else if (desc_hit) begin
        desc_seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
        // A unit is summed only while one is outstanding, so never twice
        if (done_hit[q]) begin
          assert (open_q[q] != '0);
        end

        // A quarter's write-through ends only once every accepted unit has been summed
        if (pop_hit[q]) begin
          assert (open_d[q] == '0);
        end

        // A slot is taken with nothing left of the stripe before
        if (take_hit) begin
          assert (open_q[q] == '0);
        end
      end

      // The parity program leaves after its descriptor and the four write-throughs, each
      // answered after its quarter was summed whole
      if (prog_hit) begin
        assert (desc_seen_q && answered_q == '1 && popped_q == '1);
        for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
          assert (open_q[q] == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants
  // ---------------------------------------------------------------------------

  // Queue entries of the tracked slot, per quarter
  logic [QuartersPerSlot-1:0][CountW-1:0] queued;
  logic [QuartersPerSlot-1:0][CountW-1:0] midchunk;
  logic [QuartersPerSlot-1:0][CountW-1:0] retries;
  logic [QuartersPerSlot-1:0][CountW-1:0] owed;
  logic [QuartersPerSlot-1:0][CountW-1:0] to_sum;
  logic [QuartersPerSlot-1:0][CountW-1:0] jobs;
  logic [QuartersPerSlot-1:0] answer_due;
  logic [CountW-1:0] retry_finals;
  logic [CountW-1:0] word_ends;
  logic [CountW-1:0] started;
  logic member_class_ok;
  logic no_recon_job;
  wr_job_t youngest;

  // Age of a queue entry behind the read pointer
  function automatic int unsigned age(int unsigned entry, int unsigned rd_ptr, int unsigned depth);
    return (entry >= rd_ptr) ? entry - rd_ptr : entry + depth - rd_ptr;
  endfunction

  always_comb begin
    burst_ctx_t ctx;
    xor_req_t req;
    wr_job_t job;

    member_class_ok = 1'b1;
    queued = '0;
    midchunk = '0;
    retries = '0;
    owed = '0;
    to_sum = '0;
    jobs = '0;
    answer_due = '0;
    retry_finals = '0;
    word_ends = '0;
    for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
      // Units waiting in the stream queues, less a member unit already started
      for (int unsigned e = 0; e < StreamDepth; e++) begin
        req = xor_req_t'(u_dut.u_dispatch.gen_stream[0].u_queue.storage_q[e]);
        if (age(e, 32'(u_dut.u_dispatch.gen_stream[0].u_queue.rd_ptr_q), StreamDepth)
            < 32'(u_dut.u_dispatch.gen_stream[0].u_queue.count_q)
            && req.slot == watch_slot_q && req.sector == QuarterW'(q)) begin
          queued[q] = queued[q] + 1'b1;
        end
        req = xor_req_t'(u_dut.u_dispatch.gen_stream[1].u_queue.storage_q[e]);
        if (age(e, 32'(u_dut.u_dispatch.gen_stream[1].u_queue.rd_ptr_q), StreamDepth)
            < 32'(u_dut.u_dispatch.gen_stream[1].u_queue.count_q)
            && req.slot == watch_slot_q && req.sector == QuarterW'(q)) begin
          queued[q] = queued[q] + 1'b1;
        end
      end
      for (int unsigned i = 0; i < NumStreams; i++) begin
        if (u_dut.u_dispatch.chunk_q[i] != '0 && u_dut.sq_head[i].slot == watch_slot_q
            && u_dut.sq_head[i].sector == QuarterW'(q)) begin
          midchunk[q] = midchunk[q] + 1'b1;
        end
      end

      // Retries waiting to be read, and those that a failing burst still owes
      for (int unsigned e = 0; e < RetryDepth; e++) begin
        ctx = burst_ctx_t'(u_dut.u_dispatch.u_retries.storage_q[e]);
        if (age(e, 32'(u_dut.u_dispatch.u_retries.rd_ptr_q), RetryDepth)
            < 32'(u_dut.u_dispatch.u_retries.count_q)) begin
          if (ctx.slot == watch_slot_q && ctx.quarter == QuarterW'(q)) begin
            retries[q] = retries[q] + 1'b1;
          end
          if (q == 0 && ctx.final_class) begin
            retry_finals = retry_finals + 1'b1;
          end
          if (ctx.tries == '0) begin
            member_class_ok = 1'b0;
          end
        end
      end
      for (int unsigned c = 0; c < 2; c++) begin
        if (u_dut.u_xor.error_q[c] && u_dut.u_xor.ctx_head[c].tries != TriesW'(MaxRetries)
            && u_dut.u_xor.ctx_head[c].slot == watch_slot_q
            && u_dut.u_xor.ctx_head[c].quarter == QuarterW'(q)) begin
          owed[q] = owed[q] + 1'b1;
        end
      end

      // Bursts that will finish a pass, and the words on their way to the slot
      for (int unsigned e = 0; e < MemberBursts; e++) begin
        ctx = burst_ctx_t'(u_dut.u_xor.u_member_ctx.storage_q[e]);
        if (age(e, 32'(u_dut.u_xor.u_member_ctx.rd_ptr_q), MemberBursts)
            < 32'(u_dut.u_xor.u_member_ctx.count_q) && ctx.slot == watch_slot_q
            && ctx.quarter == QuarterW'(q) && (ctx.tries != '0 || ctx.beat[7:4] == 4'hF)) begin
          to_sum[q] = to_sum[q] + 1'b1;
        end
      end
      for (int unsigned e = 0; e < FinalBursts; e++) begin
        ctx = burst_ctx_t'(u_dut.u_xor.u_final_ctx.storage_q[e]);
        if (age(e, 32'(u_dut.u_xor.u_final_ctx.rd_ptr_q), FinalBursts)
            < 32'(u_dut.u_xor.u_final_ctx.count_q) && ctx.slot == watch_slot_q
            && ctx.quarter == QuarterW'(q)) begin
          to_sum[q] = to_sum[q] + 1'b1;
        end
      end
      if (u_dut.u_xor.a_valid_q && u_dut.u_xor.a_q.done && u_dut.u_xor.a_q.slot == watch_slot_q
          && u_dut.u_xor.a_q.quarter == QuarterW'(q)) begin
        to_sum[q] = to_sum[q] + 1'b1;
      end
      if (u_dut.u_xor.b_valid_q && u_dut.u_xor.b_q.done && u_dut.u_xor.b_q.slot == watch_slot_q
          && u_dut.u_xor.b_q.quarter == QuarterW'(q)) begin
        to_sum[q] = to_sum[q] + 1'b1;
      end

      // Write-through jobs queued, in progress or waiting to be sent again
      for (int unsigned e = 0; e < JobDepth; e++) begin
        job = wr_job_t'(u_dut.u_write.u_jobs.storage_q[e]);
        if (age(e, 32'(u_dut.u_write.u_jobs.rd_ptr_q), JobDepth)
            < 32'(u_dut.u_write.u_jobs.count_q) && !job.fill && job.slot == watch_slot_q
            && job.quarter == QuarterW'(q)) begin
          jobs[q] = jobs[q] + 1'b1;
        end
      end
      for (int unsigned e = 0; e < ResponseDepth; e++) begin
        job = wr_job_t'(u_dut.u_write.u_write_retries.storage_q[e]);
        if (age(e, 32'(u_dut.u_write.u_write_retries.rd_ptr_q), ResponseDepth)
            < 32'(u_dut.u_write.u_write_retries.count_q) && !job.fill
            && job.slot == watch_slot_q && job.quarter == QuarterW'(q)) begin
          jobs[q] = jobs[q] + 1'b1;
        end
      end

      // Responses awaited for jobs whose words are all made, the one in progress left out
      for (int unsigned e = 0; e < ResponseDepth; e++) begin
        job = wr_job_t'(u_dut.u_write.u_responses.storage_q[e]);
        if (age(e, 32'(u_dut.u_write.u_responses.rd_ptr_q), ResponseDepth)
            < 32'(u_dut.u_write.u_responses.count_q) - 32'(u_dut.u_write.in_job_q)
            && !job.fill && job.slot == watch_slot_q && job.quarter == QuarterW'(q)) begin
          jobs[q] = jobs[q] + 1'b1;
          answer_due[q] = 1'b1;
        end
      end
    end

    // No write job is a reconstruction write-out
    no_recon_job = 1'b1;
    for (int unsigned e = 0; e < ResponseDepth; e++) begin
      job = wr_job_t'(u_dut.u_write.u_responses.storage_q[e]);
      if (age(e, 32'(u_dut.u_write.u_responses.rd_ptr_q), ResponseDepth)
          < 32'(u_dut.u_write.u_responses.count_q) && job.recon) begin
        no_recon_job = 1'b0;
      end
      job = wr_job_t'(u_dut.u_write.u_write_retries.storage_q[e]);
      if (age(e, 32'(u_dut.u_write.u_write_retries.rd_ptr_q), ResponseDepth)
          < 32'(u_dut.u_write.u_write_retries.count_q) && job.recon) begin
        no_recon_job = 1'b0;
      end
    end
    for (int unsigned e = 0; e < JobDepth; e++) begin
      job = wr_job_t'(u_dut.u_write.u_jobs.storage_q[e]);
      if (age(e, 32'(u_dut.u_write.u_jobs.rd_ptr_q), JobDepth)
          < 32'(u_dut.u_write.u_jobs.count_q) && job.recon) begin
        no_recon_job = 1'b0;
      end
    end

    // A member burst that does not finish its unit has the burst that does behind it, or its
    // unit is still being split at a stream head
    for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
      for (int unsigned e = 0; e < MemberBursts; e++) begin
        burst_ctx_t later;
        logic found;
        int unsigned age_e;
        ctx = burst_ctx_t'(u_dut.u_xor.u_member_ctx.storage_q[e]);
        age_e = age(e, 32'(u_dut.u_xor.u_member_ctx.rd_ptr_q), MemberBursts);
        found = (midchunk[q] != '0);
        for (int unsigned f = 0; f < MemberBursts; f++) begin
          later = burst_ctx_t'(u_dut.u_xor.u_member_ctx.storage_q[f]);
          if (age(f, 32'(u_dut.u_xor.u_member_ctx.rd_ptr_q), MemberBursts) > age_e
              && age(f, 32'(u_dut.u_xor.u_member_ctx.rd_ptr_q), MemberBursts)
                 < 32'(u_dut.u_xor.u_member_ctx.count_q)
              && later.slot == watch_slot_q && later.quarter == QuarterW'(q)
              && (later.tries != '0 || later.beat[7:4] == 4'hF)) begin
            found = 1'b1;
          end
        end
        if (age_e < 32'(u_dut.u_xor.u_member_ctx.count_q) && ctx.slot == watch_slot_q
            && ctx.quarter == QuarterW'(q) && ctx.tries == '0 && ctx.beat[7:4] != 4'hF
            && !found) begin
          member_class_ok = 1'b0;
        end
      end
    end

    // Each context queue holds its own class of burst
    for (int unsigned e = 0; e < MemberBursts; e++) begin
      ctx = burst_ctx_t'(u_dut.u_xor.u_member_ctx.storage_q[e]);
      if (age(e, 32'(u_dut.u_xor.u_member_ctx.rd_ptr_q), MemberBursts)
          < 32'(u_dut.u_xor.u_member_ctx.count_q) && ctx.final_class) begin
        member_class_ok = 1'b0;
      end
    end
    for (int unsigned e = 0; e < FinalBursts; e++) begin
      ctx = burst_ctx_t'(u_dut.u_xor.u_final_ctx.storage_q[e]);
      if (age(e, 32'(u_dut.u_xor.u_final_ctx.rd_ptr_q), FinalBursts)
          < 32'(u_dut.u_xor.u_final_ctx.count_q) && !ctx.final_class) begin
        member_class_ok = 1'b0;
      end
    end

    // Burst ends on their way to the write channel
    for (int unsigned e = 0; e < WordDepth; e++) begin
      if (age(e, 32'(u_dut.u_xor.u_word_ends.rd_ptr_q), WordDepth)
          < 32'(u_dut.u_xor.u_word_ends.count_q) && u_dut.u_xor.u_word_ends.storage_q[e][0]) begin
        word_ends = word_ends + 1'b1;
      end
    end
    started = CountW'(u_dut.u_write.u_responses.count_q) - CountW'(u_dut.u_write.in_job_q);
    youngest = wr_job_t'(u_dut.u_write.u_responses.storage_q[3'(u_dut.u_write.u_responses.rd_ptr_q
        + 3'(u_dut.u_write.u_responses.count_q) - 3'd1)]);
  end

  // Check the invariants as assertions, so that k-induction may assume them in earlier steps
  always_comb begin
    if (!first_q) begin
      // Queue shapes
      assert (u_dut.u_dispatch.gen_stream[0].u_queue.count_q <= 4'(StreamDepth));
      assert (u_dut.u_dispatch.gen_stream[1].u_queue.count_q <= 4'(StreamDepth));
      assert (u_dut.u_dispatch.gen_stream[0].u_queue.wr_ptr_q
              == 3'(u_dut.u_dispatch.gen_stream[0].u_queue.rd_ptr_q
                    + 3'(u_dut.u_dispatch.gen_stream[0].u_queue.count_q)));
      assert (u_dut.u_dispatch.gen_stream[1].u_queue.wr_ptr_q
              == 3'(u_dut.u_dispatch.gen_stream[1].u_queue.rd_ptr_q
                    + 3'(u_dut.u_dispatch.gen_stream[1].u_queue.count_q)));
      assert (32'(u_dut.u_dispatch.u_retries.count_q) <= RetryDepth);
      assert (32'(u_dut.u_dispatch.u_retries.rd_ptr_q) < RetryDepth);
      assert (32'(u_dut.u_dispatch.u_retries.wr_ptr_q)
              == (32'(u_dut.u_dispatch.u_retries.rd_ptr_q)
                  + 32'(u_dut.u_dispatch.u_retries.count_q)) % RetryDepth);
      assert (32'(u_dut.u_xor.u_member_ctx.count_q) <= MemberBursts);
      assert (32'(u_dut.u_xor.u_member_ctx.rd_ptr_q) < MemberBursts);
      assert (32'(u_dut.u_xor.u_member_ctx.wr_ptr_q)
              == (32'(u_dut.u_xor.u_member_ctx.rd_ptr_q)
                  + 32'(u_dut.u_xor.u_member_ctx.count_q)) % MemberBursts);
      assert (32'(u_dut.u_xor.u_final_ctx.count_q) <= FinalBursts);
      assert (32'(u_dut.u_xor.u_final_ctx.wr_ptr_q)
              == (32'(u_dut.u_xor.u_final_ctx.rd_ptr_q)
                  + 32'(u_dut.u_xor.u_final_ctx.count_q)) % FinalBursts);
      assert (32'(u_dut.u_write.u_jobs.count_q) <= JobDepth);
      assert (32'(u_dut.u_write.u_jobs.wr_ptr_q)
              == (32'(u_dut.u_write.u_jobs.rd_ptr_q) + 32'(u_dut.u_write.u_jobs.count_q))
              % JobDepth);
      assert (32'(u_dut.u_write.u_write_retries.count_q) <= ResponseDepth);
      assert (32'(u_dut.u_write.u_write_retries.wr_ptr_q)
              == (32'(u_dut.u_write.u_write_retries.rd_ptr_q)
                  + 32'(u_dut.u_write.u_write_retries.count_q)) % ResponseDepth);
      assert (32'(u_dut.u_write.u_responses.count_q) <= ResponseDepth);
      assert (32'(u_dut.u_write.u_responses.wr_ptr_q)
              == (32'(u_dut.u_write.u_responses.rd_ptr_q)
                  + 32'(u_dut.u_write.u_responses.count_q)) % ResponseDepth);
      assert (32'(u_dut.u_xor.u_word_ends.count_q) <= WordDepth);
      assert (32'(u_dut.u_xor.u_word_ends.wr_ptr_q)
              == (32'(u_dut.u_xor.u_word_ends.rd_ptr_q) + 32'(u_dut.u_xor.u_word_ends.count_q))
              % WordDepth);

      // Reconstruction idle
      assert (u_dut.u_dispatch.u_recon_queue.count_q == '0);
      assert (u_dut.u_dispatch.chunk_q[ReconSource] == '0);
      assert (u_dut.u_write.u_recon_jobs.count_q == '0 && !u_dut.u_write.rjob_again_q);
      assert (!u_dut.u_xor.rx_mode_q);
      assert (no_recon_job);

      // Burst contexts and the retries that take their place
      assert (retry_finals == CountW'(u_dut.u_dispatch.retry_final_q));
      assert (member_class_ok);
      assert (u_dut.u_dispatch.retry_final_q <= u_dut.u_dispatch.u_retries.count_q);
      assert (32'(u_dut.u_xor.u_member_ctx.count_q) + 32'(u_dut.u_dispatch.u_retries.count_q)
              - 32'(u_dut.u_dispatch.retry_final_q) <= MemberBursts);
      assert (32'(u_dut.u_xor.u_final_ctx.count_q) + 32'(u_dut.u_dispatch.retry_final_q)
              <= FinalBursts);
      for (int unsigned c = 0; c < 2; c++) begin
        assert (!u_dut.u_xor.error_q[c] || !u_dut.u_xor.start_q[c]);
        assert (u_dut.u_xor.start_q[c] || u_dut.u_xor.ctx_valid[c]);
      end
      assert (u_dut.u_xor.start_q[0]
              || u_dut.u_xor.beat_q[0][7:4] == u_dut.u_xor.ctx_head[0].beat[7:4]);
      for (int unsigned i = 0; i < NumStreams; i++) begin
        assert (u_dut.u_dispatch.chunk_q[i] == '0
                || (u_dut.sq_valid[i] && !u_dut.sq_head[i].final_member));
      end

      // The word that ends a quarter always ends its pass
      assert (!u_dut.u_xor.a_valid_q || u_dut.u_xor.a_q.word != '1 || u_dut.u_xor.a_q.done);
      assert (!u_dut.u_xor.b_valid_q || u_dut.u_xor.b_q.word != '1 || u_dut.u_xor.b_q.done);

      // Jobs started and the burst ends and responses behind them
      assert (wlast_q <= CountW'(ResponseDepth));
      assert (32'(u_dut.u_write.u_write_retries.count_q) + 32'(u_dut.u_write.u_responses.count_q)
              - 32'(u_dut.u_write.in_job_q && u_dut.u_write.from_retry_q) <= ResponseDepth);
      assert (u_dut.u_xor.u_word_ends.count_q == u_dut.u_xor.u_words.count_q
              && u_dut.u_xor.u_word_ends.rd_ptr_q == u_dut.u_xor.u_words.rd_ptr_q);
      assert (!u_dut.u_write.in_job_q || u_dut.u_write.u_responses.count_q != '0);
      assert (u_dut.u_write.in_job_q == (u_dut.u_xor.prod_word_q != '0));
      assert (!(u_dut.u_xor.ro_valid_q && u_dut.u_xor.ro_end_q) || !u_dut.u_write.in_job_q);
      if (u_dut.u_write.in_job_q) begin
        assert (youngest.fill == u_dut.job_head.fill && youngest.recon == u_dut.job_head.recon
                && youngest.slot == u_dut.job_head.slot
                && youngest.quarter == u_dut.job_head.quarter);
        assert (u_dut.u_write.from_retry_q ? u_dut.u_write.u_write_retries.count_q != '0
                                              : u_dut.u_write.u_jobs.count_q != '0);
      end
      assert (started == word_ends + CountW'(u_dut.u_xor.ro_valid_q && u_dut.u_xor.ro_end_q)
                         + wlast_q);

      for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
        // Counts of the quarter
        assert (open_q[q] == CountW'(u_dut.pending_q[watch_slot_q][q]));
        assert (open_q[q] == queued[q] - midchunk[q] + retries[q] + owed[q]
                             + CountW'(u_dut.busy_q[watch_slot_q][q]));
        assert (CountW'(u_dut.busy_q[watch_slot_q][q]) == midchunk[q] + to_sum[q]);
        assert (!u_dut.u_xor.open_q[watch_slot_q][q]
                || u_dut.u_xor.last_word_q[watch_slot_q][q] != '1);

        // One write-through job per closed quarter, whose response comes after its words
        assert (jobs[q] + CountW'(answered_q[q]) == CountW'(u_dut.closed_q[watch_slot_q][q]));
        assert (u_dut.taken[watch_slot_q] || jobs[q] == '0);
        assert (!answer_due[q] || popped_q[q]);
        assert (!answered_q[q] || popped_q[q]);
        assert (!popped_q[q] || (open_q[q] == '0 && u_dut.closed_q[watch_slot_q][q]));
      end

      // Descriptor and write-through counts of the tracked slot
      if (u_dut.u_desc.prog_valid_q && u_dut.u_desc.prog_q.slot == watch_slot_q) begin
        assert (desc_seen_q && answered_q == '1 && popped_q == '1);
        assert (!u_dut.u_desc.desc_valid_q[watch_slot_q]
                && u_dut.u_desc.wt_count_q[watch_slot_q] == '0);
      end else if (prog_out_q[watch_slot_q]) begin
        assert (!desc_seen_q && !u_dut.u_desc.desc_valid_q[watch_slot_q]
                && u_dut.u_desc.wt_count_q[watch_slot_q] == '0);
      end else if (u_dut.taken[watch_slot_q]) begin
        assert (desc_seen_q == u_dut.u_desc.desc_valid_q[watch_slot_q]);
        assert (u_dut.u_desc.wt_count_q[watch_slot_q]
                == 3'(answered_q[0]) + 3'(answered_q[1]) + 3'(answered_q[2])
                   + 3'(answered_q[3]));
      end
      if (prog_out_q[watch_slot_q]) begin
        assert (answered_q == '1 && popped_q == '1);
      end

      // A slot is offered only while free, and held from its take until it is freed
      if (slot_valid && slot == watch_slot_q) begin
        assert (!u_dut.taken[watch_slot_q]);
      end
      if (prog_out_q[watch_slot_q]
          || (u_dut.u_desc.prog_valid_q && u_dut.u_desc.prog_q.slot == watch_slot_q)) begin
        assert (u_dut.taken[watch_slot_q]);
      end
      assert (!(prog_out_q[watch_slot_q] && u_dut.u_desc.prog_valid_q
                && u_dut.u_desc.prog_q.slot == watch_slot_q));
      if (!u_dut.taken[watch_slot_q]) begin
        assert (!desc_seen_q && !u_dut.u_desc.desc_valid_q[watch_slot_q]
                && u_dut.u_desc.wt_count_q[watch_slot_q] == '0);
        for (int unsigned q = 0; q < QuartersPerSlot; q++) begin
          assert (open_q[q] == '0);
        end
      end
    end
  end

endmodule
