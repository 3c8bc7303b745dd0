// Parity slot pool

`include "mdn_assert.svh"

module mdn_parity
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Slot offer to the streams
    input  logic             slot_want_i,
    output logic             slot_valid_o,
    output logic [SlotW-1:0] slot_o,
    input  logic             slot_take_i,

    // XOR work and parity descriptors from the allocator
    input  logic                          xor_valid_i,
    output logic                          xor_ready_o,
    input  xor_req_t                      xor_i,
    output logic       [1:0][XorSeqW-1:0] xor_retired_o,
    input  logic                          par_desc_valid_i,
    output logic                          par_desc_ready_o,
    input  prog_desc_t                    par_desc_i,

    // Parity programs to the scheduler
    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    output prog_desc_t prog_o,

    // Slot release after the parity program reports
    input  logic       slot_free_valid_i,
    output logic       slot_free_ready_o,
    input  slot_free_t slot_free_i,

    // Quarters lent to degraded reads
    input  logic     qtr_req_valid_i,
    output logic     qtr_req_ready_o,
    output quarter_t qtr_o,
    input  logic     qtr_ret_valid_i,
    input  quarter_t qtr_ret_i,

    // Slot held as the parity of a failed stripe
    output logic             held_valid_o,
    output logic [SlotW-1:0] held_slot_o,

    // Reconstruction XORs into lent quarters and their write-outs
    input  logic            rx_valid_i,
    output logic            rx_ready_o,
    input  recon_xor_t      rx_i,
    output logic            rx_done_valid_o,
    input  logic            rx_done_ready_i,
    output recon_xor_done_t rx_done_o,

    // Buffer port
    output logic     ar_valid_o,
    input  logic     ar_ready_i,
    output axi_req_t ar_o,
    input  logic     r_valid_i,
    output logic     r_ready_o,
    input  axi_r_t   r_i,
    output logic     aw_valid_o,
    input  logic     aw_ready_i,
    output axi_req_t aw_o,
    output logic     w_valid_o,
    input  logic     w_ready_i,
    output axi_w_t   w_o,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    input  axi_b_t   b_i,

    // Status and error log
    output logic       pad_ready_o,
    output logic       idle_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam logic [ChunkW-1:0] LastChunk = '1;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned ResponseCountW = $clog2(ResponseDepth + 1);
  localparam int unsigned WtCountW = 3;
  localparam int unsigned ReconCountW = $clog2(ReconResponses + 1);
  localparam logic [WordW-1:0] RjobLastChunk = WordW'((1 << WordW) - ChunkBeats / 2);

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

  // Stream queues and retire rings
  logic [NumStreams-1:0] sq_push_ready;
  logic [NumSources-1:0] sq_valid;
  logic [NumSources-1:0] sq_pop;
  xor_req_t [NumSources-1:0] sq_head;
  logic [ChunkW-1:0] chunk_q[NumSources];
  logic [ChunkW-1:0] chunk_d[NumSources];
  logic [NumStreams-1:0] ring_room;
  logic [NumStreams-1:0] ring_empty;
  logic xor_take;
  logic job_accept_ready;

  // Reconstruction XORs
  logic rx_take;
  logic rx_push_ready;
  recon_xor_t rx_head;
  logic [$clog2(ReconDepth+1)-1:0] rx_count;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_error_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_rx;
  logic rjob_push_ready;
  logic rjob_valid;
  wr_job_t rjob_head;
  logic rjob_pop;
  logic rjob_start;
  logic [WordW-1:0] rjob_word;
  logic rjob_ready;
  logic rstart_ok;
  logic [$clog2(ReconJobDepth+1)-1:0] rjob_count;
  logic [ReconCountW-1:0] rx_resp_q;
  logic rx_werr_q;
  logic rx_done_push;
  recon_xor_done_t rx_done_push_data;
  logic rx_done_push_ready;
  logic [$clog2(ReconJobDepth+1)-1:0] rx_done_count;

  // Slot quarter state
  logic [NumSlots-1:0][QuartersPerSlot-1:0][BusyW-1:0] busy_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][BusyW-1:0] busy_d;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][PendingW-1:0] pending_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0][PendingW-1:0] pending_d;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] zero_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] zero_d;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] closed_q;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] closed_d;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_sel;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_in;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_done;
  logic unit_start;
  logic unit_issued;
  logic sel_zero;

  // Dispatch
  level_e [NumSources-1:0] level;
  logic [NumSources-1:0] head_member;
  logic [NumSources-1:0] head_fdata;
  logic [NumSources-1:0] head_busy;
  logic [NumSources-1:0] head_closed;
  logic [NumSources-1:0] head_urgent;
  logic final_first;
  logic urgent_first;
  logic ar_free;
  level_e top_level;
  logic [NumSources-1:0] candidate;
  logic [SourceW-1:0] pick;
  logic [SourceW-1:0] rr_q;
  logic [SourceW-1:0] rr_next;
  logic go;
  xor_req_t sel;
  logic sel_first;
  logic member_room;
  logic final_room;
  logic member_push;
  logic final_push;
  logic [BeatW-1:0] ctx_beat;
  burst_ctx_t ctx_push;
  logic [CreditW-1:0] credit_q;
  logic [CreditW-1:0] credit_up;
  logic credit_ok;
  logic credit_earn;

  // Read address
  logic ar_valid_q;
  axi_req_t ar_q;
  logic ar_load;
  axi_req_t ar_d;

  // Write-through jobs, write addresses and responses
  logic job_push;
  wr_job_t job_push_data;
  logic job_push_ready;
  wr_job_t rjob_push_data;
  wr_job_t bp_push_data;
  logic job_valid;
  wr_job_t job_head;
  logic job_pop;
  logic job_start;
  logic [JobCountW-1:0] job_count;
  logic job_none;
  logic job_last;
  logic job_zero;
  logic start_ok;
  logic aw_valid_q;
  axi_req_t aw_q;
  logic bp_push_ready;
  logic bp_valid;
  wr_job_t bp_head;
  logic bp_pop;
  logic [ResponseCountW-1:0] bp_count;
  logic b_take;
  logic b_error;

  // Fill of the pad handle
  logic enable_q;
  logic fill_req_q;
  logic fill_go;
  logic pad_ready_q;

  // Write-through completion and descriptors
  logic [WtCountW-1:0] wt_count_q[NumSlots];
  logic [NumSlots-1:0] desc_valid_q;
  prog_desc_t desc_q[NumSlots];
  logic [NumSlots-1:0] slot_ready;
  prog_desc_t send_desc;
  logic send_found;
  logic [SlotW-1:0] send_slot;
  logic [NumStreams-1:0] order_valid;
  logic [NumStreams-1:0] order_pop;
  logic [NumStreams-1:0] order_push_ready;
  logic [SlotW-1:0] order_slot[NumStreams];
  logic [NumStreams-1:0] order_ready;
  logic send_stream;
  logic prog_valid_q;
  prog_desc_t prog_q;
  logic prog_load;

  // Pool and datapath links
  logic take;
  logic [SlotW-1:0] take_slot;
  logic [NumSlots-1:0] taken;
  logic done_valid;
  logic [SlotW-1:0] done_slot;
  logic [QuarterW-1:0] done_quarter;
  logic retire_valid;
  stream_e retire_stream;
  logic [XorSeqW-1:0] retire_seq;
  logic rerr_valid;
  logic [HandleW-1:0] rerr_handle;
  logic rerr_recon;
  logic [SlotW-1:0] rerr_slot;
  logic [QuarterW-1:0] rerr_quarter;
  logic datapath_idle;

  // Error log
  logic err_valid_q;
  err_entry_t err_q;
  logic err_dropped_q;
  logic err_event;
  logic err_second;
  logic [31:0] err_info;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot pool
  // ---------------------------------------------------------------------------

  mdn_parity_pool u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_want_i      (slot_want_i),
      .slot_valid_o     (slot_valid_o),
      .slot_o           (slot_o),
      .slot_take_i      (slot_take_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_ready_o(slot_free_ready_o),
      .slot_free_i      (slot_free_i),
      .qtr_req_valid_i  (qtr_req_valid_i),
      .qtr_req_ready_o  (qtr_req_ready_o),
      .qtr_o            (qtr_o),
      .qtr_ret_valid_i  (qtr_ret_valid_i),
      .qtr_ret_i        (qtr_ret_i),
      .held_valid_o     (held_valid_o),
      .held_slot_o      (held_slot_o),
      .take_o           (take),
      .take_slot_o      (take_slot),
      .taken_o          (taken)
  );

  // ---------------------------------------------------------------------------
  // Stream queues and retire rings
  // ---------------------------------------------------------------------------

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
        .mark_valid_i(retire_valid && retire_stream == stream_e'(i)),
        .mark_seq_i  (retire_seq),
        .retired_o   (xor_retired_o[i]),
        .empty_o     (ring_empty[i])
    );
  end

  // Take a request when its ring, queue and job entry have room
  assign job_accept_ready = job_push_ready && !fill_req_q;
  assign xor_ready_o = active_q && ring_room[xor_i.stream]
                       && (xor_i.pad || sq_push_ready[xor_i.stream])
                       && (!xor_i.final_member || job_accept_ready);
  assign xor_take = xor_valid_i && xor_ready_o;

  // ---------------------------------------------------------------------------
  // Reconstruction XOR queue
  // ---------------------------------------------------------------------------

  // A last XOR also needs room for its write-out job
  assign rx_ready_o = active_q && rx_push_ready && (!rx_i.last || rjob_push_ready);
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

  // ---------------------------------------------------------------------------
  // Slot quarter state
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        hit_sel[s][q]  = (sel.slot == SlotW'(s)) && (sel.sector == QuarterW'(q));
        hit_in[s][q]   = xor_take && (xor_i.slot == SlotW'(s)) && (xor_i.sector == QuarterW'(q));
        hit_done[s][q] = done_valid && (done_slot == SlotW'(s)) && (done_quarter == QuarterW'(q));
        hit_rx[s][q]   = rx_take && (rx_i.qtr.slot == SlotW'(s)) && (rx_i.qtr.quarter == QuarterW'(q));
      end
    end
  end

  // Count units and mark zero and closed quarters
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        busy_d[s][q] = busy_q[s][q] + BusyW'(unit_start && hit_sel[s][q]) - BusyW'(hit_done[s][q]);
        pending_d[s][q] = pending_q[s][q] + PendingW'(hit_in[s][q] && !xor_i.pad)
                          + PendingW'(hit_rx[s][q]) - PendingW'(hit_done[s][q]);
        zero_d[s][q] = zero_q[s][q];
        closed_d[s][q] = closed_q[s][q];
        if (hit_in[s][q] && xor_i.pad && xor_i.first) begin
          zero_d[s][q] = 1'b1;
        end
        if (hit_in[s][q] && xor_i.final_member) begin
          closed_d[s][q] = 1'b1;
        end
        if ((unit_issued && hit_sel[s][q]) || (take && take_slot == SlotW'(s))) begin
          zero_d[s][q] = 1'b0;
        end
        if (take && take_slot == SlotW'(s)) begin
          closed_d[s][q] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      pending_q <= '0;
      zero_q <= '0;
      closed_q <= '0;
    end else begin
      busy_q <= busy_d;
      pending_q <= pending_d;
      zero_q <= zero_d;
      closed_q <= closed_d;
    end
  end

  // Look up the quarters of the queue heads, the selected unit and the job head
  always_comb begin
    head_busy = '0;
    head_closed = '0;
    sel_zero = 1'b0;
    job_none = 1'b0;
    job_last = 1'b0;
    job_zero = 1'b0;
    rjob_ready = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        for (int i = 0; i < NumSources; i++) begin
          if (sq_head[i].slot == SlotW'(s) && sq_head[i].sector == QuarterW'(q)) begin
            head_busy[i]   = (busy_q[s][q] != '0);
            head_closed[i] = closed_q[s][q];
          end
        end
        if (hit_sel[s][q] && zero_q[s][q]) begin
          sel_zero = 1'b1;
        end
        if (job_head.slot == SlotW'(s) && job_head.quarter == QuarterW'(q)) begin
          job_none = (pending_q[s][q] == '0);
          job_last = (pending_q[s][q] == PendingW'(1));
          job_zero = zero_q[s][q];
        end
        if (rjob_head.slot == SlotW'(s) && rjob_head.quarter == QuarterW'(q)) begin
          rjob_ready = (pending_q[s][q] == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  // A member of a closed quarter keeps its read id, so it cannot overtake the units before it,
  // and goes ahead of the other members because a write-through waits for it.
  for (genvar i = 0; i < NumStreams; i++) begin : gen_head
    assign head_fdata[i]  = sq_valid[i] && sq_head[i].final_member;
    assign head_member[i] = sq_valid[i] && !sq_head[i].final_member;
    assign head_urgent[i] = head_member[i] && head_closed[i];
  end

  // Reconstruction XORs rank with the ordinary members
  assign head_fdata[ReconSource]  = 1'b0;
  assign head_member[ReconSource] = sq_valid[ReconSource];
  assign head_urgent[ReconSource] = 1'b0;

  // Hold member bursts while a final-page unit waits or both final bursts are out, and other
  // members while a member of a closed quarter waits
  assign final_first = (head_fdata != '0) || !final_room;
  assign urgent_first = (head_urgent != '0);
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign credit_ok = (credit_q >= CreditW'(ChunkBeats));

  always_comb begin
    for (int i = 0; i < NumSources; i++) begin
      level[i] = LevelNone;
      if (active_q) begin
        if (head_fdata[i] && !head_busy[i] && final_room && ar_free) begin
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
      if (candidate[rotate(rr_q, SourceW'(k))]) begin
        pick = rotate(rr_q, SourceW'(k));
      end
    end
    if (top_level == LevelFinal && candidate[0] && candidate[1] && job_valid && !job_head.fill) begin
      pick = SourceW'(job_head.stream);
    end
  end

  assign go = (top_level != LevelNone);
  assign sel = sq_head[pick];
  assign sel_first = sel.first || (sel_zero && pick != SourceW'(ReconSource));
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
      if (head_member[pick]) begin
        chunk_d[pick] = chunk_q[pick] + 1'b1;
        sq_pop[pick]  = (chunk_q[pick] == LastChunk);
      end else begin
        sq_pop[pick] = 1'b1;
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
  assign credit_earn = !r_valid_i || (r_ready_o && r_i.id != FinalId);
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
  assign member_push = go && head_member[pick];
  assign final_push = go && head_fdata[pick];
  assign ctx_beat = member_push ? {chunk_q[pick], 4'h0} : '0;
  assign ar_load = member_push || final_push;

  always_comb begin
    ctx_push.handle = sel.handle;
    ctx_push.slot = sel.slot;
    ctx_push.quarter = sel.sector;
    ctx_push.beat = ctx_beat;
    ctx_push.first = sel_first;
    ctx_push.recon = (pick == SourceW'(ReconSource));
    ctx_push.stream = sel.stream;
    ctx_push.seq = sel.seq;
    ctx_push.unit_last = final_push || (chunk_q[pick] == LastChunk);
  end

  always_comb begin
    ar_d.id   = member_push ? MemberId : FinalId;
    ar_d.addr = cfg_i.buffer_base + AxiAddrW'({sel.handle, ctx_beat, 4'h0});
    ar_d.len  = member_push ? ChunkLen : UnitLen;
  end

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

  assign unit_start = (member_push && chunk_q[pick] == '0) || final_push;
  assign unit_issued = (member_push && chunk_q[pick] == LastChunk) || final_push;

  // ---------------------------------------------------------------------------
  // XOR datapath
  // ---------------------------------------------------------------------------

  mdn_parity_xor u_xor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .member_push_i  (member_push),
      .member_room_o  (member_room),
      .final_push_i   (final_push),
      .final_room_o   (final_room),
      .ctx_i          (ctx_push),
      .r_valid_i      (r_valid_i),
      .r_ready_o      (r_ready_o),
      .r_i            (r_i),
      .job_valid_i    (job_valid),
      .job_fill_i     (job_head.fill),
      .job_slot_i     (job_head.slot),
      .job_quarter_i  (job_head.quarter),
      .job_none_i     (job_none),
      .job_last_i     (job_last),
      .job_zero_i     (job_zero),
      .start_ok_i     (start_ok),
      .job_start_o    (job_start),
      .job_pop_o      (job_pop),
      .rjob_valid_i   (rjob_valid),
      .rjob_slot_i    (rjob_head.slot),
      .rjob_quarter_i (rjob_head.quarter),
      .rjob_ready_i   (rjob_ready),
      .rstart_ok_i    (rstart_ok),
      .rjob_start_o   (rjob_start),
      .rjob_word_o    (rjob_word),
      .rjob_pop_o     (rjob_pop),
      .w_valid_o      (w_valid_o),
      .w_ready_i      (w_ready_i),
      .w_o            (w_o),
      .done_valid_o   (done_valid),
      .done_slot_o    (done_slot),
      .done_quarter_o (done_quarter),
      .retire_valid_o (retire_valid),
      .retire_stream_o(retire_stream),
      .retire_seq_o   (retire_seq),
      .rerr_valid_o   (rerr_valid),
      .rerr_handle_o  (rerr_handle),
      .rerr_recon_o   (rerr_recon),
      .rerr_slot_o    (rerr_slot),
      .rerr_quarter_o (rerr_quarter),
      .idle_o         (datapath_idle)
  );

  // ---------------------------------------------------------------------------
  // Write-through jobs, write addresses and responses
  // ---------------------------------------------------------------------------

  // Queue a job as each final member arrives, and the pad-handle fill at enable
  assign fill_go  = active_q && fill_req_q && job_push_ready;
  assign job_push = fill_go || (xor_take && xor_i.final_member);

  always_comb begin
    job_push_data.fill = fill_go;
    job_push_data.recon = 1'b0;
    job_push_data.last = 1'b1;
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
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_count)
  );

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
      .push_valid_i(rx_take && rx_i.last),
      .push_ready_o(rjob_push_ready),
      .push_data_i (rjob_push_data),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
    end else if (job_start) begin
      aw_valid_q <= 1'b1;
      aw_q.id <= WriteId;
      aw_q.addr <= cfg_i.buffer_base + AxiAddrW'({job_head.handle, 12'h000});
      aw_q.len <= UnitLen;
    end else if (rjob_start) begin
      aw_valid_q <= 1'b1;
      aw_q.id <= WriteId;
      aw_q.addr <= cfg_i.buffer_base + AxiAddrW'({rjob_head.handle, rjob_word, 5'h00});
      aw_q.len <= ReconWriteLen;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_valid_o = aw_valid_q;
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

  // ---------------------------------------------------------------------------
  // Reconstruction answers
  // ---------------------------------------------------------------------------

  // Mark a lent quarter whose reads failed, from its first XOR on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_error_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int q = 0; q < QuartersPerSlot; q++) begin
          if (hit_rx[s][q] && rx_i.first) begin
            rx_error_q[s][q] <= 1'b0;
          end else if (rerr_valid && rerr_recon && rerr_slot == SlotW'(s)
                       && rerr_quarter == QuarterW'(q)) begin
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

  // Answer after the response of the last chunk
  assign rx_done_push = b_take && bp_head.recon && bp_head.last;
  assign rx_done_push_data.qtr.slot = bp_head.slot;
  assign rx_done_push_data.qtr.quarter = bp_head.quarter;
  assign rx_done_push_data.error = rx_werr_q || b_error || rx_error_q[bp_head.slot][bp_head.quarter];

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

  // ---------------------------------------------------------------------------
  // Pad handle fill at enable
  // ---------------------------------------------------------------------------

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
        if (b_take && bp_head.fill) begin
          pad_ready_q <= 1'b1;
        end
      end
    end
  end

  assign pad_ready_o = pad_ready_q;

  // ---------------------------------------------------------------------------
  // Parity descriptors
  // ---------------------------------------------------------------------------

  assign par_desc_ready_o = order_push_ready[par_desc_i.stream];

  // Send a slot once its four write-throughs are answered and its descriptor is here
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_ready[s] = desc_valid_q[s] && (wt_count_q[s] == WtCountW'(QuartersPerSlot));
    end
  end

  // Keep each stream's parity programs in the order of its descriptors
  for (genvar i = 0; i < NumStreams; i++) begin : gen_order
    logic [$clog2(NumSlots+1)-1:0] count;

    mdn_fifo #(
        .Width(SlotW),
        .Depth(NumSlots)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(par_desc_valid_i && par_desc_i.stream == stream_e'(i)),
        .push_ready_o(order_push_ready[i]),
        .push_data_i (par_desc_i.slot),
        .pop_valid_o (order_valid[i]),
        .pop_ready_i (order_pop[i]),
        .pop_data_o  (order_slot[i]),
        .count_o     (count)
    );

    logic unused_count;
    assign unused_count = ^count;

    always_comb begin
      order_ready[i] = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (order_valid[i] && order_slot[i] == SlotW'(s) && slot_ready[s]) begin
          order_ready[i] = 1'b1;
        end
      end
    end
    assign order_pop[i] = prog_load && (send_stream == 1'(i));
  end

  // Take the host stream first when both are ready
  assign send_found  = (order_ready != '0);
  assign send_stream = !order_ready[0];
  assign send_slot   = order_slot[send_stream];

  always_comb begin
    send_desc = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (send_slot == SlotW'(s)) begin
        send_desc = desc_q[s];
      end
    end
  end

  assign prog_load = send_found && (!prog_valid_q || prog_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        wt_count_q[s] <= '0;
      end
      desc_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if ((take && take_slot == SlotW'(s)) || (prog_load && send_slot == SlotW'(s))) begin
          wt_count_q[s]   <= '0;
          desc_valid_q[s] <= 1'b0;
        end else begin
          if (b_take && !bp_head.fill && !bp_head.recon && bp_head.slot == SlotW'(s)) begin
            wt_count_q[s] <= wt_count_q[s] + 1'b1;
          end
          if (par_desc_valid_i && par_desc_ready_o && par_desc_i.slot == SlotW'(s)) begin
            desc_valid_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_desc_valid_i && par_desc_ready_o) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (par_desc_i.slot == SlotW'(s)) begin
          desc_q[s] <= par_desc_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
      prog_q <= '0;
    end else if (prog_load) begin
      prog_valid_q <= 1'b1;
      prog_q <= send_desc;
      prog_q.kind <= PK_PARITY;
      prog_q.slot <= send_slot;
      for (int q = 0; q < QuartersPerSlot; q++) begin
        prog_q.handle[q] <= cfg_i.parity_handle_base + HandleW'({send_slot, QuarterW'(q)});
      end
    end else if (prog_ready_i) begin
      prog_valid_q <= 1'b0;
    end
  end

  assign prog_valid_o = prog_valid_q;
  assign prog_o = prog_q;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  // Keep one entry and flag in the next one that an entry was lost
  assign err_event = b_error || rerr_valid;
  assign err_second = b_error && rerr_valid;
  assign err_info = b_error ? {1'b1, (31 - HandleW)'(0), bp_head.handle}
                            : {1'b0, (31 - HandleW)'(0), rerr_handle};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_dropped_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (err_event && (!err_valid_q || err_ready_i)) begin
        err_valid_q <= 1'b1;
        err_q.src <= ERR_SRC_PARITY;
        err_q.code <= ERR_AXI;
        err_q.info <= err_info;
        err_q.info[30] <= err_dropped_q || err_second;
        err_dropped_q <= 1'b0;
      end else if (err_event) begin
        err_dropped_q <= 1'b1;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = active_q && (sq_valid == '0) && datapath_idle && !job_valid && !bp_valid
                  && !ar_valid_q && !aw_valid_q && !prog_valid_q && !fill_req_q
                  && (desc_valid_q == '0) && (ring_empty == '1) && !rjob_valid
                  && !rx_done_valid_o;

  // Fields this unit does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, sel.final_member, sel.pad, sel.first, bp_head.stream,
                           job_count, bp_count, rx_count, rjob_count, rx_done_count,
                           rjob_head.fill, rjob_head.recon, rjob_head.last, rjob_head.stream,
                           job_head.recon, job_head.last, rx_head.qtr, rx_head.last,
                           rx_head.dest_handle, head_closed[ReconSource]};

  `MDN_ASSERT_HANDSHAKE(mdn_parity_ar, ar_valid_o, ar_ready_i, ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_parity_aw, aw_valid_o, aw_ready_i, aw_o)
  `MDN_ASSERT_HANDSHAKE(mdn_parity_prog, prog_valid_o, prog_ready_i, prog_o)
  `MDN_ASSERT_HANDSHAKE(mdn_parity_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT(mdn_parity_ar_load_free, ar_load |-> ar_free)
  `MDN_ASSERT(mdn_parity_job_push_room, job_push |-> job_push_ready)
  `MDN_ASSERT(mdn_parity_job_start_room, job_start |-> start_ok)
  `MDN_ASSERT(mdn_parity_job_slot_taken, job_valid && !job_head.fill |-> taken[job_head.slot])
  `MDN_ASSERT(mdn_parity_response_expected, b_valid_i |-> bp_valid && b_i.id == WriteId)
  `MDN_ASSERT(mdn_parity_xor_slot_taken,
              xor_valid_i |-> {1'b0, xor_i.slot} < (SlotW + 1)'(NumSlots) && taken[xor_i.slot])
  `MDN_ASSERT(mdn_parity_xor_quarter_open, xor_valid_i |-> !closed_q[xor_i.slot][xor_i.sector])
  `MDN_ASSERT(mdn_parity_desc_slot_taken,
              par_desc_valid_i |-> taken[par_desc_i.slot] && !desc_valid_q[par_desc_i.slot])
  `MDN_ASSERT(mdn_parity_busy_no_wrap, unit_start |-> busy_q[sel.slot][sel.sector] != '1)
  `MDN_ASSERT(mdn_parity_pending_no_wrap,
              xor_take && !xor_i.pad |-> pending_q[xor_i.slot][xor_i.sector] != '1)
  `MDN_ASSERT(mdn_parity_one_job_source, !(fill_go && xor_take && xor_i.final_member))
  `MDN_ASSERT(
      mdn_parity_done_counted,
      done_valid |-> busy_q[done_slot][done_quarter] != '0 && pending_q[done_slot][done_quarter] != '0)
  `MDN_ASSERT(mdn_parity_four_write_throughs,
              b_take && !bp_head.fill |-> wt_count_q[bp_head.slot] < WtCountW'(QuartersPerSlot))
  `MDN_ASSERT(
      mdn_parity_free_after_send,
      slot_free_valid_i |-> !desc_valid_q[slot_free_i.slot] && wt_count_q[slot_free_i.slot] == '0)
  `MDN_ASSERT(mdn_parity_credit_range, credit_q <= CreditW'(CreditMax))
  `MDN_ASSERT(mdn_parity_rx_quarter_free, rx_valid_i |-> !taken[rx_i.qtr.slot])
  `MDN_ASSERT(mdn_parity_rx_done_room, rx_done_push |-> rx_done_push_ready)
  `MDN_ASSERT(mdn_parity_rx_responses, rx_resp_q <= ReconCountW'(ReconResponses))
  `MDN_ASSERT(mdn_parity_rx_write_waits, rjob_start |-> rjob_ready)
  `MDN_ASSERT_KNOWN(mdn_parity_rx_valid_known, rx_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_rx_done_ready_known, rx_done_ready_i)
  `MDN_COVER(mdn_parity_cover_recon_member, member_push && pick == SourceW'(ReconSource)
             && head_member[0])
  `MDN_ASSERT_KNOWN(mdn_parity_xor_valid_known, xor_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_desc_valid_known, par_desc_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_ar_ready_known, ar_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_aw_ready_known, aw_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_b_valid_known, b_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_prog_ready_known, prog_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_err_ready_known, err_ready_i)
  `MDN_COVER(mdn_parity_cover_final_waits_member, final_first && head_member != '0)
  `MDN_COVER(mdn_parity_cover_urgent, member_push && head_urgent[pick])
  `MDN_COVER(mdn_parity_cover_both_final, level[0] == LevelFinal && level[1] == LevelFinal)
  `MDN_COVER(mdn_parity_cover_dropped_error, err_event && err_valid_q && !err_ready_i)

  // Check that units in flight are also pending
  for (genvar s = 0; s < NumSlots; s++) begin : gen_check_slot
    for (genvar q = 0; q < QuartersPerSlot; q++) begin : gen_check_quarter
      `MDN_ASSERT(mdn_parity_busy_within_pending, PendingW'(busy_q[s][q]) <= pending_q[s][q])
    end
  end

endmodule
