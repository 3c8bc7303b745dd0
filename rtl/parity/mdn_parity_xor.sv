// Parity XOR datapath and slot macros

`include "mdn_assert.svh"

module mdn_parity_xor
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Burst contexts in read address order
    input  logic       member_push_i,
    output logic       member_room_o,
    input  logic       final_push_i,
    output logic       final_room_o,
    input  burst_ctx_t ctx_i,
    output logic [$clog2(MemberBursts+1)-1:0] member_count_o,
    output logic [ $clog2(FinalBursts+1)-1:0] final_count_o,

    // Buffer read data
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  axi_r_t r_i,

    // Write-through job at the head of the queue and its quarter
    input  logic                job_valid_i,
    input  logic                job_fill_i,
    input  logic [   SlotW-1:0] job_slot_i,
    input  logic [QuarterW-1:0] job_quarter_i,
    input  logic                job_none_i,
    input  logic                job_last_i,
    input  logic                job_zero_i,
    input  logic                start_ok_i,
    output logic                job_start_o,
    output logic                job_pop_o,

    // Reconstruction write-out at the head of its queue, made in 16-beat chunks
    input  logic                rjob_valid_i,
    input  logic [   SlotW-1:0] rjob_slot_i,
    input  logic [QuarterW-1:0] rjob_quarter_i,
    input  logic                rjob_ready_i,
    input  logic                rstart_ok_i,
    output logic                rjob_start_o,
    output logic [   WordW-1:0] rjob_word_o,
    output logic                rjob_pop_o,

    // Buffer write data
    output logic   w_valid_o,
    input  logic   w_ready_i,
    output axi_w_t w_o,

    // Unit finished in its slot quarter
    output logic                done_valid_o,
    output logic [   SlotW-1:0] done_slot_o,
    output logic [QuarterW-1:0] done_quarter_o,

    // Request whose buffer read has finished
    output logic                  retire_valid_o,
    output stream_e               retire_stream_o,
    output logic    [XorSeqW-1:0] retire_seq_o,

    // Read burst that returned an error, and whether it is given up
    output logic                rerr_valid_o,
    output logic                rerr_final_o,
    output logic [ HandleW-1:0] rerr_handle_o,
    output logic                rerr_recon_o,
    output logic [   SlotW-1:0] rerr_slot_o,
    output logic [QuarterW-1:0] rerr_quarter_o,

    // Retry of the failed words of a burst, and the pass it adds to its quarter and request
    output logic                  retry_valid_o,
    output burst_ctx_t            retry_o,
    output logic                  again_valid_o,
    output logic [   SlotW-1:0]   again_slot_o,
    output logic [QuarterW-1:0]   again_quarter_o,
    output logic                  hold_valid_o,
    output stream_e               hold_stream_o,
    output logic    [XorSeqW-1:0] hold_seq_o,

    output logic idle_o
);

  localparam int unsigned MacroIdxW = $clog2(NumMacros);
  localparam int unsigned WordCountW = $clog2(WordDepth + 1);
  localparam int unsigned NumClasses = 2;
  localparam logic [BeatW-1:0] LastBeat = '1;
  localparam logic [WordW-1:0] LastWord = '1;
  localparam int unsigned ChunkWordW = 3;
  localparam logic [ChunkWordW-1:0] ChunkLastWord = '1;

  logic active_q;
  burst_ctx_t [NumClasses-1:0] ctx_head;
  logic [NumClasses-1:0] ctx_valid;
  logic [NumClasses-1:0] ctx_pop;
  logic [$clog2(MemberBursts+1)-1:0] member_count;
  logic [$clog2(FinalBursts+1)-1:0] final_count;

  // Read beats
  logic r_take;
  logic r_class;
  logic r_error;
  logic r_bad;
  logic r_first_bad;
  logic r_retry;
  logic [BeatW-1:0] r_word_beat;
  logic [NumClasses-1:0][BeatW-1:0] bad_beat_q;
  burst_ctx_t r_ctx;
  logic [BeatW-1:0] r_beat;
  logic [NumClasses-1:0][BeatW-1:0] beat_q;
  logic [NumClasses-1:0] start_q;
  logic [NumClasses-1:0] error_q;
  logic [NumClasses-1:0][AxiDataW-1:0] half_q;
  logic [NumClasses-1:0] half_full_q;
  logic pair_stall;
  logic [1:0] starve_q;

  // Read-modify-write stages
  logic a_valid_q;
  word_op_t a_q;
  logic b_valid_q;
  word_op_t b_q;
  logic [RamWidth-1:0] b_result;
  logic [RamWidth-1:0] rdata_sel;
  logic [RamWidth-1:0] rdata[NumMacros];
  logic [MacroIdxW-1:0] rd_sel_q;
  logic a_reads;

  // Progress of the unit now passing through each quarter
  logic [NumSlots-1:0][QuartersPerSlot-1:0] open_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][WordW-1:0] last_word_q;
  logic job_open;
  logic [WordW-1:0] job_last_word;

  // Write-through words
  logic [WordW-1:0] prod_word_q;
  logic [WordW-1:0] rprod_word_q;
  logic rx_mode_q;
  logic rx_sel;
  logic cur_valid;
  logic [SlotW-1:0] cur_slot;
  logic [QuarterW-1:0] cur_quarter;
  logic [WordW-1:0] cur_word;
  logic cur_burst_first;
  logic cur_burst_end;
  logic cur_start_ok;
  logic ro_end_q;
  logic zero_mode;
  logic slot_word_ready;
  logic tap_hit;
  logic job_macro_busy;
  logic gate;
  logic zero_go;
  logic tap_go;
  logic ro_want;
  logic ro_go;
  logic ro_valid_q;
  logic produce;
  logic [WordCountW:0] pending;

  logic wf_push;
  logic [RamWidth-1:0] wf_push_data;
  logic wf_push_end;
  logic wf_push_ready;
  logic wf_valid;
  logic wf_pop;
  logic [RamWidth-1:0] wf_data;
  logic [WordCountW-1:0] wf_count;
  logic wf_end_ready;
  logic wf_end_valid;
  logic wf_end;
  logic [WordCountW-1:0] wf_end_count;
  logic half_sel_q;
  logic w_take;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst contexts, one queue per read id
  // ---------------------------------------------------------------------------

  mdn_fifo #(
      .Width($bits(burst_ctx_t)),
      .Depth(MemberBursts),
      .CheckPushHold(1'b0)
  ) u_member_ctx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(member_push_i),
      .push_ready_o(member_room_o),
      .push_data_i (ctx_i),
      .pop_valid_o (ctx_valid[0]),
      .pop_ready_i (ctx_pop[0]),
      .pop_data_o  (ctx_head[0]),
      .count_o     (member_count)
  );

  mdn_fifo #(
      .Width($bits(burst_ctx_t)),
      .Depth(FinalBursts),
      .CheckPushHold(1'b0)
  ) u_final_ctx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(final_push_i),
      .push_ready_o(final_room_o),
      .push_data_i (ctx_i),
      .pop_valid_o (ctx_valid[1]),
      .pop_ready_i (ctx_pop[1]),
      .pop_data_o  (ctx_head[1]),
      .count_o     (final_count)
  );

  // ---------------------------------------------------------------------------
  // Read beats
  // ---------------------------------------------------------------------------

  // Hold off a beat that could finish a word while the previous word still writes back
  assign pair_stall = a_valid_q && (half_full_q != '0);

  // A read-back starved of its macro for two cycles stops the read beats until it gets one
  assign r_ready_o = active_q && !pair_stall && (starve_q != 2'b11);
  assign r_take = r_valid_i && r_ready_o;

  // Place each beat by its burst context
  assign r_class = (r_i.id == FinalId);
  assign r_ctx = ctx_head[r_class];
  assign r_beat = start_q[r_class] ? r_ctx.beat : beat_q[r_class];
  assign r_bad = (r_i.resp != AxiRespOkay);
  assign r_error = r_bad || error_q[r_class];
  assign r_first_bad = r_take && r_bad && !error_q[r_class];
  assign r_word_beat = {r_beat[BeatW-1:1], 1'b0};
  assign r_retry = (r_ctx.tries != TriesW'(MaxRetries));

  always_comb begin
    ctx_pop = '0;
    ctx_pop[r_class] = r_take && r_i.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      start_q <= '1;
      error_q <= '0;
      half_full_q <= '0;
      bad_beat_q <= '0;
    end else if (r_take) begin
      if (r_first_bad) begin
        bad_beat_q[r_class] <= r_word_beat;
      end
      beat_q[r_class] <= r_beat + 1'b1;
      start_q[r_class] <= r_i.last;
      error_q[r_class] <= r_error && !r_i.last;
      half_full_q[r_class] <= !r_beat[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && !r_beat[0]) begin
      half_q[r_class] <= r_i.data;
    end
  end

  assign rerr_valid_o = r_take && r_i.last && r_error;
  assign rerr_final_o = !r_retry;
  assign rerr_handle_o = r_ctx.handle;
  assign rerr_recon_o = r_ctx.recon;
  assign rerr_slot_o = r_ctx.slot;
  assign rerr_quarter_o = r_ctx.quarter;

  // Read the words of a failed burst again, from its first failed word to its end. Every word
  // from there on adds zeros to the slot in this pass, so the retry adds each word exactly once
  // and needs no undo. A retry is never first, because a later unit may already have XORed the
  // zeros that the first pass wrote.
  assign retry_valid_o = rerr_valid_o && r_retry;
  always_comb begin
    retry_o = r_ctx;
    retry_o.tries = r_ctx.tries + 1'b1;
    retry_o.beat = error_q[r_class] ? bad_beat_q[r_class] : r_word_beat;
    retry_o.first = 1'b0;
    retry_o.unit_last = 1'b1;
  end

  // Count the retry as one more pass through its quarter from the first failed beat on, so
  // that no write-through reads the words it still owes
  assign again_valid_o = r_first_bad && r_retry;
  assign again_slot_o = r_ctx.slot;
  assign again_quarter_o = r_ctx.quarter;

  // Keep the request of a failed burst unretired until its retry has finished
  assign hold_valid_o = retry_valid_o && !r_ctx.recon && !r_ctx.unit_last;
  assign hold_stream_o = r_ctx.stream;
  assign hold_seq_o = r_ctx.seq;

  // Retire a stream request once the last pass of its unit is in
  assign retire_valid_o = r_take && r_i.last && r_ctx.unit_last && !r_ctx.recon
                          && !retry_valid_o;
  assign retire_stream_o = r_ctx.stream;
  assign retire_seq_o = r_ctx.seq;
  assign member_count_o = member_count;
  assign final_count_o = final_count;

  // ---------------------------------------------------------------------------
  // Read-modify-write of the slot
  // ---------------------------------------------------------------------------

  // Build a word op from the second beat of each word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= r_take && r_beat[0];
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take && r_beat[0]) begin
      a_q.slot <= r_ctx.slot;
      a_q.quarter <= r_ctx.quarter;
      a_q.word <= r_beat[BeatW-1:1];
      a_q.data <= r_error ? '0 : {r_i.data, half_q[r_class]};
      a_q.first <= r_ctx.first;
      a_q.done <= (r_ctx.tries != '0) ? r_i.last : (r_beat == LastBeat);
    end
    if (a_valid_q) begin
      b_q <= a_q;
    end
  end

  // Read the old word in stage A, write the new one in stage B
  assign a_reads  = a_valid_q && !a_q.first;
  assign b_result = b_q.first ? b_q.data : (b_q.data ^ rdata_sel);

  // Slot macros, two per slot, quarters 0 and 1 in the first
  for (genvar m = 0; m < NumMacros; m++) begin : gen_macro
    logic rd_a;
    logic wr_b;
    logic rd_out;
    logic req;
    logic [RamAddrW-1:0] addr;

    assign rd_a = a_reads && ({a_q.slot, a_q.quarter[1]} == (SlotW + 1)'(m));
    assign wr_b = b_valid_q && ({b_q.slot, b_q.quarter[1]} == (SlotW + 1)'(m));
    assign rd_out = ro_go && ({cur_slot, cur_quarter[1]} == (SlotW + 1)'(m));
    assign req = rd_a || wr_b || rd_out;

    always_comb begin
      if (wr_b) begin
        addr = {b_q.quarter[0], b_q.word};
      end else if (rd_a) begin
        addr = {a_q.quarter[0], a_q.word};
      end else begin
        addr = {cur_quarter[0], cur_word};
      end
    end

    mdn_ram_sp #(
        .Words(RamWords),
        .Width(RamWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (wr_b),
        .addr_i (addr),
        .wdata_i(b_result),
        .rdata_o(rdata[m])
    );

    `MDN_ASSERT(mdn_parity_xor_one_access, $onehot0({rd_a, wr_b, rd_out}))
  end

  // Remember which macro was read for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sel_q <= '0;
    end else if (a_reads) begin
      rd_sel_q <= MacroIdxW'({a_q.slot, a_q.quarter[1]});
    end else if (ro_go) begin
      rd_sel_q <= MacroIdxW'({cur_slot, cur_quarter[1]});
    end
  end

  always_comb begin
    rdata_sel = '0;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      if (rd_sel_q == MacroIdxW'(m)) begin
        rdata_sel = rdata[m];
      end
    end
  end

  assign done_valid_o = b_valid_q && b_q.done;
  assign done_slot_o = b_q.slot;
  assign done_quarter_o = b_q.quarter;

  // Track the last word written by the unit in each quarter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      last_word_q <= '0;
    end else if (b_valid_q) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int q = 0; q < QuartersPerSlot; q++) begin
          if (b_q.slot == SlotW'(s) && b_q.quarter == QuarterW'(q)) begin
            open_q[s][q] <= !b_q.done;
            last_word_q[s][q] <= b_q.word;
          end
        end
      end
    end
  end

  always_comb begin
    job_open = 1'b0;
    job_last_word = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        if (job_slot_i == SlotW'(s) && job_quarter_i == QuarterW'(q)) begin
          job_open = open_q[s][q];
          job_last_word = last_word_q[s][q];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-through words
  // ---------------------------------------------------------------------------

  // Work a stream job burst whole. Recon chunks go only between stream jobs and start only while
  // no stream job waits, so a final page's write-through waits for at most one 16-beat chunk.
  assign rx_sel = rx_mode_q || (prod_word_q == '0 && !job_valid_i && rjob_valid_i);
  assign cur_valid = rx_sel ? rjob_valid_i : job_valid_i;
  assign cur_slot = rx_sel ? rjob_slot_i : job_slot_i;
  assign cur_quarter = rx_sel ? rjob_quarter_i : job_quarter_i;
  assign cur_word = rx_sel ? rprod_word_q : prod_word_q;
  assign cur_start_ok = rx_sel ? rstart_ok_i : start_ok_i;
  assign cur_burst_first = rx_sel ? (rprod_word_q[ChunkWordW-1:0] == '0) : (prod_word_q == '0);
  assign cur_burst_end = rx_sel ? (rprod_word_q[ChunkWordW-1:0] == ChunkLastWord)
                                : (prod_word_q == LastWord);

  // Take each word of the quarter in order: from stage B as the last unit writes it,
  // else from the macro once written, or zeros for a quarter that only had pads
  assign zero_mode = !rx_sel && (job_fill_i || (job_zero_i && job_none_i));
  assign slot_word_ready = rx_sel ? rjob_ready_i
                         : (job_none_i || (job_last_i && job_open && prod_word_q <= job_last_word));
  assign tap_hit = !rx_sel && b_valid_q && job_last_i && b_q.slot == job_slot_i
                   && b_q.quarter == job_quarter_i && b_q.word == prod_word_q;
  assign job_macro_busy = a_reads
                          || (b_valid_q && b_q.slot == cur_slot && b_q.quarter[1] == cur_quarter[1]);

  assign pending = (WordCountW + 1)'(wf_count) + (WordCountW + 1)'(ro_valid_q);
  assign gate = active_q && cur_valid && (pending < (WordCountW + 1)'(WordDepth))
                && (!cur_burst_first || cur_start_ok);
  assign zero_go = gate && zero_mode && !ro_valid_q;
  assign tap_go = gate && !zero_mode && tap_hit && !ro_valid_q;
  assign ro_want = gate && !zero_mode && slot_word_ready;
  assign ro_go = ro_want && !job_macro_busy;
  assign produce = zero_go || tap_go || ro_go;
  assign job_start_o = produce && !rx_sel && (prod_word_q == '0);
  assign job_pop_o = produce && !rx_sel && (prod_word_q == LastWord);
  assign rjob_start_o = produce && rx_sel && cur_burst_first;
  assign rjob_word_o = rprod_word_q;
  assign rjob_pop_o = produce && rx_sel && (rprod_word_q == LastWord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_word_q <= '0;
      rprod_word_q <= '0;
      rx_mode_q <= 1'b0;
      ro_valid_q <= 1'b0;
      ro_end_q <= 1'b0;
      starve_q <= '0;
    end else begin
      ro_valid_q <= ro_go;
      ro_end_q   <= ro_go && cur_burst_end;
      starve_q   <= {starve_q[0], ro_want && !ro_go};
      if (produce && !rx_sel) begin
        prod_word_q <= prod_word_q + 1'b1;
      end
      if (produce && rx_sel) begin
        rprod_word_q <= rprod_word_q + 1'b1;
        rx_mode_q <= !cur_burst_end;
      end
    end
  end

  // Mark the last word of each burst for the write channel
  assign wf_push = tap_go || ro_valid_q || zero_go;
  assign wf_push_end = ro_valid_q ? ro_end_q : cur_burst_end;

  always_comb begin
    if (ro_valid_q) begin
      wf_push_data = rdata_sel;
    end else if (zero_go) begin
      wf_push_data = '0;
    end else begin
      wf_push_data = b_result;
    end
  end

  mdn_fifo #(
      .Width(RamWidth),
      .Depth(WordDepth),
      .CheckPushHold(1'b0)
  ) u_words (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wf_push),
      .push_ready_o(wf_push_ready),
      .push_data_i (wf_push_data),
      .pop_valid_o (wf_valid),
      .pop_ready_i (wf_pop),
      .pop_data_o  (wf_data),
      .count_o     (wf_count)
  );

  // Keep the burst ends beside the words, apart to stay within the flop array limit
  mdn_fifo #(
      .Width(1),
      .Depth(WordDepth),
      .CheckPushHold(1'b0)
  ) u_word_ends (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wf_push),
      .push_ready_o(wf_end_ready),
      .push_data_i (wf_push_end),
      .pop_valid_o (wf_end_valid),
      .pop_ready_i (wf_pop),
      .pop_data_o  (wf_end),
      .count_o     (wf_end_count)
  );

  // Send each word as two beats
  assign w_valid_o = wf_valid;
  assign w_o.data = half_sel_q ? wf_data[RamWidth-1:AxiDataW] : wf_data[AxiDataW-1:0];
  assign w_o.strb = '1;
  assign w_o.last = half_sel_q && wf_end;
  assign w_take = w_valid_o && w_ready_i;
  assign wf_pop = w_take && half_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_sel_q <= 1'b0;
    end else if (w_take) begin
      half_sel_q <= !half_sel_q;
    end
  end

  assign idle_o = !a_valid_q && !b_valid_q && !ro_valid_q && !wf_valid && (half_full_q == '0)
                  && !ctx_valid[0] && !ctx_valid[1] && !rx_mode_q;

  `MDN_ASSERT_HANDSHAKE(mdn_parity_xor_w, w_valid_o, w_ready_i, w_o)
  `MDN_ASSERT(mdn_parity_xor_ctx_class, ctx_valid[1] |-> ctx_head[1].final_class)
  `MDN_ASSERT(mdn_parity_xor_retry_after_again, retry_valid_o |-> error_q[r_class] || again_valid_o)
  `MDN_COVER(mdn_parity_xor_cover_retry_final, retry_valid_o && r_class)
  `MDN_COVER(mdn_parity_xor_cover_give_up, rerr_valid_o && !r_retry)
  `MDN_ASSERT(mdn_parity_xor_r_id, r_valid_i |-> r_i.id == MemberId || r_i.id == FinalId)
  `MDN_ASSERT(mdn_parity_xor_r_expected, r_valid_i |-> ctx_valid[r_class])
  `MDN_ASSERT(
      mdn_parity_xor_r_last,
      r_take |-> r_i.last == (r_beat[3:0] == 4'hF && (r_class == 1'b0 || r_beat == LastBeat)))
  `MDN_ASSERT(mdn_parity_xor_words_room, wf_push |-> wf_push_ready)
  `MDN_ASSERT(mdn_parity_xor_one_producer, $onehot0({tap_go, ro_valid_q, zero_go}))
  `MDN_ASSERT(mdn_parity_xor_one_source, $onehot0({tap_go, ro_go, zero_go}))
  `MDN_ASSERT(mdn_parity_xor_member_push, member_push_i |-> member_room_o)
  `MDN_ASSERT(mdn_parity_xor_final_push, final_push_i |-> final_room_o)
  `MDN_ASSERT(mdn_parity_xor_counts, member_count <= ($clog2(MemberBursts + 1)
              )'(MemberBursts) && final_count <= ($clog2(FinalBursts + 1))'(FinalBursts))
  `MDN_ASSERT_KNOWN(mdn_parity_xor_r_valid_known, r_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_xor_w_ready_known, w_ready_i)
  `MDN_COVER(mdn_parity_xor_cover_pair_stall, r_valid_i && pair_stall)
  `MDN_COVER(mdn_parity_xor_cover_tap, tap_go)
  `MDN_COVER(mdn_parity_xor_cover_readout_chase, ro_go && !job_none_i)
  `MDN_COVER(mdn_parity_xor_cover_starve_stall, r_valid_i && starve_q == 2'b11)
  `MDN_COVER(mdn_parity_xor_cover_recon_chunk, rjob_start_o && rprod_word_q != '0)
  `MDN_ASSERT(mdn_parity_xor_word_ends,
              wf_end_valid == wf_valid && wf_end_ready == wf_push_ready && wf_end_count == wf_count)
  `MDN_ASSERT(mdn_parity_xor_stream_burst_whole, prod_word_q != '0 |-> !rx_mode_q)
  `MDN_ASSERT(mdn_parity_xor_recon_no_zero, rx_sel |-> !zero_go && !tap_go)

endmodule
