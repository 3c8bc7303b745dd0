// Parity read dispatch

`include "mdn_assert.svh"

module mdn_parity_dispatch
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // XOR requests and reconstruction XORs
    input  logic                          xor_valid_i,
    output logic                          xor_ready_o,
    input  xor_req_t                      xor_i,
    output logic                          xor_take_o,
    output logic       [1:0][XorSeqW-1:0] xor_retired_o,
    input  logic                          rx_valid_i,
    output logic                          rx_ready_o,
    input  recon_xor_t                    rx_i,
    output logic                          rx_take_o,
    input  logic                          job_accept_ready_i,
    input  logic                          rjob_push_ready_i,
    input  logic                          final_hold_i,

    // Queue heads and the quarters they land in
    output logic     [NumSources-1:0] head_valid_o,
    output xor_req_t [NumSources-1:0] head_o,
    input  logic     [NumSources-1:0] head_busy_i,
    input  logic     [NumSources-1:0] head_closed_i,
    output xor_req_t                  sel_o,
    input  logic                      sel_zero_i,
    output logic                      unit_start_o,
    output logic                      unit_issued_o,

    // Oldest write-through job, which orders two final units
    input logic    job_valid_i,
    input logic    job_fill_i,
    input stream_e job_stream_i,

    // Burst contexts and read beats of the datapath
    input  logic [$clog2(MemberBursts+1)-1:0] member_count_i,
    input  logic [ $clog2(FinalBursts+1)-1:0] final_count_i,
    output logic                              member_push_o,
    output logic                              final_push_o,
    output burst_ctx_t                        ctx_o,

    // Failed bursts to read again
    input logic       retry_valid_i,
    input burst_ctx_t retry_i,
    input  logic                     r_valid_i,
    input  logic                     r_ready_i,
    input  logic       [AxiUidW-1:0] r_id_i,
    input  logic                     retire_valid_i,
    input  stream_e                  retire_stream_i,
    input  logic       [XorSeqW-1:0] retire_seq_i,
    input  logic                     hold_valid_i,
    input  stream_e                  hold_stream_i,
    input  logic       [XorSeqW-1:0] hold_seq_i,

    // Buffer read address
    output logic     ar_valid_o,
    input  logic     ar_ready_i,
    output axi_req_t ar_o,

    output logic idle_o
);

  localparam logic [ChunkW-1:0] LastChunk = '1;

  // Source index a given number of places after another, wrapping
  function automatic logic [SourceW-1:0] rotate(logic [SourceW-1:0] base,
                                                logic [SourceW-1:0] offset);
    logic [SourceW:0] sum;
    sum = (SourceW + 1)'(base) + (SourceW + 1)'(offset);
    if (sum >= (SourceW + 1)'(NumSources)) begin
      sum = sum - (SourceW + 1)'(NumSources);
    end
    return sum[SourceW-1:0];
  endfunction

  logic active_q;

  // Stream queues, recon queue and retire rings
  logic [NumStreams-1:0] sq_push_ready;
  logic [NumSources-1:0] sq_valid;
  logic [NumSources-1:0] sq_pop;
  xor_req_t [NumSources-1:0] sq_head;
  logic [ChunkW-1:0] chunk_q[NumSources];
  logic [ChunkW-1:0] chunk_d[NumSources];
  logic [NumStreams-1:0] ring_room;
  logic [NumStreams-1:0] ring_empty;
  logic xor_take;
  logic rx_take;
  logic rx_push_ready;
  recon_xor_t rx_head;
  logic [$clog2(ReconDepth+1)-1:0] rx_count;

  // Dispatch
  level_e [NumSources-1:0] level;
  logic [NumSources-1:0] head_member;
  logic [NumSources-1:0] head_fdata;
  logic [NumSources-1:0] head_urgent;
  logic final_first;
  logic urgent_first;
  logic ar_free;
  level_e top_level;
  logic [NumSources-1:0] candidate;
  logic pick_member;
  logic pick_fdata;
  logic [ChunkW-1:0] pick_chunk;
  logic [SourceW-1:0] pick;
  logic [SourceW-1:0] rr_q;
  logic [SourceW-1:0] rr_next;
  logic go;
  xor_req_t sel;
  logic sel_first;
  logic member_push;
  logic final_push;
  logic [BeatW-1:0] ctx_beat;
  burst_ctx_t ctx_push;
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_up;
  logic credit_ok;
  logic credit_earn;
  logic unit_start;
  logic unit_issued;

  // Retries, each with a burst context kept free for it
  logic retry_push_ready;
  logic retry_valid;
  burst_ctx_t retry_head;
  logic retry_go;
  logic [$clog2(RetryDepth+1)-1:0] retry_count;
  logic [$clog2(RetryDepth+1)-1:0] retry_final_q;
  logic [$clog2(MemberBursts+1):0] member_used;
  logic [$clog2(FinalBursts+1):0] final_used;
  logic member_room;
  logic final_room;
  burst_ctx_t ctx_normal;
  axi_req_t ar_normal;
  axi_req_t ar_retry;

  // Read address
  logic ar_valid_q;
  axi_req_t ar_q;
  logic ar_load;
  axi_req_t ar_d;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  for (genvar i = 0; i < NumStreams; i++) begin : gen_stream
    logic [$clog2(StreamDepth+1)-1:0] count;
    logic accept;

    assign accept = xor_take && xor_i.stream == stream_e'(i);

    mdn_fifo #(
        .Width($bits(xor_req_t)),
        .Depth(StreamDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(accept && !xor_i.pad),
        .push_ready_o(sq_push_ready[i]),
        .push_data_i (xor_i),
        .pop_valid_o (sq_valid[i]),
        .pop_ready_i (sq_pop[i]),
        .pop_data_o  (sq_head[i]),
        .count_o     (count)
    );

    logic unused_count;
    assign unused_count = ^count;

    // Pads need no buffer read, so they retire as they arrive
    mdn_parity_retire u_retire (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(accept),
        .push_done_i (xor_i.pad),
        .push_seq_i  (xor_i.seq),
        .room_o      (ring_room[i]),
        .mark_valid_i(retire_valid_i && retire_stream_i == stream_e'(i)),
        .mark_seq_i  (retire_seq_i),
        .hold_valid_i(hold_valid_i && hold_stream_i == stream_e'(i)),
        .hold_seq_i  (hold_seq_i),
        .retired_o   (xor_retired_o[i]),
        .empty_o     (ring_empty[i])
    );
  end

  // Take a request when its ring, queue and job entry have room and no final-page hold is raised
  assign xor_ready_o = active_q && ring_room[xor_i.stream]
                       && (xor_i.pad || sq_push_ready[xor_i.stream])
                       && (!xor_i.final_member || job_accept_ready_i) && !final_hold_i;
  assign xor_take = xor_valid_i && xor_ready_o;

  // ---------------------------------------------------------------------------
  // Reconstruction XOR queue
  // ---------------------------------------------------------------------------

  // A last XOR also needs room for its write-out job
  assign rx_ready_o = active_q && rx_push_ready && (!rx_i.last || rjob_push_ready_i);
  assign rx_take = rx_valid_i && rx_ready_o;

  mdn_fifo #(
      .Width($bits(recon_xor_t)),
      .Depth(ReconDepth)
  ) u_recon_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rx_take),
      .push_ready_o(rx_push_ready),
      .push_data_i (rx_i),
      .pop_valid_o (sq_valid[ReconSource]),
      .pop_ready_i (sq_pop[ReconSource]),
      .pop_data_o  (rx_head),
      .count_o     (rx_count)
  );

  // Present the recon head as a member unit of the third source
  always_comb begin
    sq_head[ReconSource] = '0;
    sq_head[ReconSource].handle = rx_head.handle;
    sq_head[ReconSource].slot = rx_head.qtr.slot;
    sq_head[ReconSource].sector = rx_head.qtr.quarter;
    sq_head[ReconSource].first = rx_head.first;
  end


  // A member of a closed quarter keeps its read id, so it cannot overtake the units before it,
  // and goes ahead of the other members because a write-through waits for it.
  for (genvar i = 0; i < NumStreams; i++) begin : gen_head
    assign head_fdata[i]  = sq_valid[i] && sq_head[i].final_member;
    assign head_member[i] = sq_valid[i] && !sq_head[i].final_member;
    assign head_urgent[i] = head_member[i] && head_closed_i[i];
  end

  // Reconstruction XORs rank with the ordinary members
  assign head_fdata[ReconSource] = 1'b0;
  assign head_member[ReconSource] = sq_valid[ReconSource];
  assign head_urgent[ReconSource] = 1'b0;

  // ---------------------------------------------------------------------------
  // Retries
  // ---------------------------------------------------------------------------

  mdn_fifo #(
      .Width($bits(burst_ctx_t)),
      .Depth(RetryDepth),
      .CheckPushHold(1'b0)
  ) u_retries (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retry_valid_i),
      .push_ready_o(retry_push_ready),
      .push_data_i (retry_i),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_go),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  // A retry takes the context that its failed burst gave up, so new bursts count the waiting
  // retries as used. A retry then never waits for a context, and the read data never stalls for
  // lack of one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_final_q <= '0;
    end else begin
      retry_final_q <= retry_final_q + $bits(retry_final_q)'(retry_valid_i && retry_i.final_class)
                       - $bits(retry_final_q)'(retry_go && retry_head.final_class);
    end
  end

  assign final_used = $bits(final_used)'(final_count_i) + $bits(final_used)'(retry_final_q);
  assign member_used = $bits(member_used)'(member_count_i)
                       + $bits(member_used)'(retry_count - retry_final_q);
  assign final_room = (final_used < $bits(final_used)'(FinalBursts));
  assign member_room = (member_used < $bits(member_used)'(MemberBursts));

  // Send a waiting retry ahead of every other burst
  assign retry_go = active_q && retry_valid && ar_free;

  // Hold member bursts while a final-page unit waits or both final bursts are out, and other
  // members while a member of a closed quarter waits
  assign final_first = (head_fdata != '0) || !final_room;
  assign urgent_first = (head_urgent != '0);
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign credit_ok = (credit_q >= CreditW'(ChunkBeats));

  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      level[i] = LevelNone;
      if (active_q && !retry_valid) begin
        if (head_fdata[i] && !head_busy_i[i] && final_room && ar_free) begin
          level[i] = LevelFinal;
        end else if (head_member[i] && member_room && ar_free && !final_first && credit_ok) begin
          if (head_urgent[i]) begin
            level[i] = LevelUrgent;
          end else if (!urgent_first) begin
            level[i] = LevelMember;
          end
        end
      end
    end
  end

  // Find the sources at the highest level
  always_comb begin
    top_level = LevelNone;
    for (int i = 0; i < NumSources; i++) begin
      if (level[i] > top_level) begin
        top_level = level[i];
      end
    end
    for (int i = 0; i < NumSources; i++) begin
      candidate[i] = (top_level != LevelNone) && (level[i] == top_level);
    end
  end

  // Between two final units follow the oldest write-through, else rotate from rr_q
  always_comb begin
    pick = rr_q;
    for (int k = NumSources - 1; k >= 0; k--) begin
      for (int i = 0; i < NumSources; i++) begin
        if (rotate(rr_q, SourceW'(k)) == SourceW'(i) && candidate[i]) begin
          pick = SourceW'(i);
        end
      end
    end
    if (top_level == LevelFinal && candidate[0] && candidate[1] && job_valid_i && !job_fill_i) begin
      pick = SourceW'(job_stream_i);
    end
  end

  assign go = (top_level != LevelNone);
  // Select the picked source's head without indexing past the sources
  always_comb begin
    sel = '0;
    pick_member = 1'b0;
    pick_fdata = 1'b0;
    pick_chunk = '0;
    for (int i = 0; i < NumSources; i++) begin
      if (pick == SourceW'(i)) begin
        sel = sq_head[i];
        pick_member = head_member[i];
        pick_fdata = head_fdata[i];
        pick_chunk = chunk_q[i];
      end
    end
  end
  assign sel_first = sel.first || (sel_zero_i && pick != SourceW'(ReconSource));
  assign rr_next = rotate(pick, SourceW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (go) begin
      rr_q <= rr_next;
    end
  end

  // Advance the chunk of a member unit and pop finished heads
  always_comb begin
    sq_pop = '0;
    for (int i = 0; i < NumSources; i++) begin
      chunk_d[i] = chunk_q[i];
    end
    if (go) begin
      for (int i = 0; i < NumSources; i++) begin
        if (pick == SourceW'(i)) begin
          if (pick_member) begin
            chunk_d[i] = pick_chunk + 1'b1;
            sq_pop[i]  = (pick_chunk == LastChunk);
          end else begin
            sq_pop[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumSources; i++) begin
        chunk_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumSources; i++) begin
        chunk_q[i] <= chunk_d[i];
      end
    end
  end

  // Pace member bursts at one beat for each cycle that the read channel idles or takes a member
  // beat, so that no more are queued than the latency needs. Final-page beats earn nothing, since
  // member bursts issued behind them would only wait and delay the next final page.
  assign credit_earn = !r_valid_i || (r_ready_i && r_id_i != FinalId);
  assign credit_up   = credit_q + CreditW'(credit_earn);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(CreditMax);
    end else if (member_push) begin
      credit_q <= credit_up - CreditW'(ChunkBeats);
    end else if (credit_q != CreditW'(CreditMax)) begin
      credit_q <= credit_up;
    end
  end

  // Push burst contexts and read addresses
  assign member_push = go && pick_member;
  assign final_push = go && pick_fdata;
  assign ctx_beat = member_push ? {pick_chunk, 4'h0} : '0;
  assign ar_load = member_push || final_push || retry_go;

  always_comb begin
    ctx_push.tries = '0;
    ctx_push.final_class = final_push;
    ctx_push.handle = sel.handle;
    ctx_push.slot = sel.slot;
    ctx_push.quarter = sel.sector;
    ctx_push.beat = ctx_beat;
    ctx_push.first = sel_first;
    ctx_push.recon = (pick == SourceW'(ReconSource));
    ctx_push.stream = sel.stream;
    ctx_push.seq = sel.seq;
    ctx_push.unit_last = final_push || (pick_chunk == LastChunk);
  end

  always_comb begin
    ar_normal.id   = member_push ? MemberId : FinalId;
    ar_normal.addr = cfg_i.buffer_base + AxiAddrW'({sel.handle, ctx_beat, 4'h0});
    ar_normal.len  = member_push ? ChunkLen : UnitLen;
  end

  // Read a retry from its first failed word to the end of the burst it repeats
  always_comb begin
    ar_retry.id = retry_head.final_class ? FinalId : MemberId;
    ar_retry.addr = cfg_i.buffer_base + AxiAddrW'({retry_head.handle, retry_head.beat, 4'h0});
    if (retry_head.final_class) begin
      ar_retry.len = UnitLen - AxiLenW'(retry_head.beat);
    end else begin
      ar_retry.len = ChunkLen - AxiLenW'(retry_head.beat[ChunkW-1:0]);
    end
  end

  assign ar_d = retry_go ? ar_retry : ar_normal;
  assign ctx_normal = ctx_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q <= ar_d;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  assign unit_start = (member_push && pick_chunk == '0) || final_push || retry_go;
  assign unit_issued = (member_push && pick_chunk == LastChunk) || final_push;


  assign xor_take_o = xor_take;
  assign rx_take_o = rx_take;
  assign head_valid_o = sq_valid;
  assign head_o = sq_head;
  // Show the quarter of a retry as the selected unit, so that it counts as in flight
  always_comb begin
    sel_o = sel;
    if (retry_go) begin
      sel_o.slot = retry_head.slot;
      sel_o.sector = retry_head.quarter;
    end
  end

  assign unit_start_o = unit_start;
  assign unit_issued_o = unit_issued;
  assign member_push_o = member_push || (retry_go && !retry_head.final_class);
  assign final_push_o = final_push || (retry_go && retry_head.final_class);
  assign ctx_o = retry_go ? retry_head : ctx_normal;
  assign idle_o = (sq_valid == '0) && !ar_valid_q && (ring_empty == '1) && !retry_valid;

  // Fields this module does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, rx_count, rx_head.qtr, rx_head.last, rx_head.dest_handle,
                           head_closed_i[ReconSource], head_busy_i[ReconSource]};

  `MDN_ASSERT_HANDSHAKE(mdn_parity_ar, ar_valid_o, ar_ready_i, ar_o)
  `MDN_ASSERT(mdn_parity_ar_load_free, ar_load |-> ar_free)
  `MDN_ASSERT(mdn_parity_retry_room, retry_valid_i |-> retry_push_ready)
  `MDN_ASSERT(mdn_parity_retry_alone, retry_go |-> !go)
  `MDN_ASSERT(mdn_parity_contexts_reserved,
              member_used <= $bits(member_used)'(MemberBursts)
              && final_used <= $bits(final_used)'(FinalBursts))
  `MDN_COVER(mdn_parity_cover_retry, retry_go)
  `MDN_ASSERT(mdn_parity_credit_range, credit_q <= CreditW'(CreditMax))
  `MDN_ASSERT_KNOWN(mdn_parity_xor_valid_known, xor_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_rx_valid_known, rx_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_ar_ready_known, ar_ready_i)
  `MDN_COVER(mdn_parity_cover_final_waits_member, final_first && head_member != '0)
  `MDN_COVER(mdn_parity_cover_urgent, member_push && head_urgent[pick])
  `MDN_COVER(mdn_parity_cover_both_final, level[0] == LevelFinal && level[1] == LevelFinal)
  `MDN_COVER(mdn_parity_cover_recon_member,
             member_push && pick == SourceW'(ReconSource) && head_member[0])

endmodule
