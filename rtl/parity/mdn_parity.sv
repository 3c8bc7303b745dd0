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

    // Stripes left unprotected, each reported before its parity program
    output logic             unprot_valid_o,
    input  logic             unprot_ready_i,
    output logic [SlotW-1:0] unprot_slot_o,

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
    output logic     aw_lock_o,
    output logic     aw_lock_end_o,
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

  logic active_q;

  // Queue heads from the dispatcher
  logic [NumSources-1:0] sq_valid;
  xor_req_t [NumSources-1:0] sq_head;
  xor_req_t sel;
  logic xor_take;
  logic rx_take;
  logic job_accept_ready;
  logic rjob_push_ready;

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
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_rx;
  logic [NumSources-1:0] head_busy;
  logic [NumSources-1:0] head_closed;
  logic unit_start;
  logic unit_issued;
  logic sel_zero;
  logic [NumSlots-1:0] summing;
  logic [NumSlots-1:0] summing_gc;
  stream_e [NumSlots-1:0] final_stream_q;
  logic final_hold;
  logic xor_slot_end;

  // Datapath links
  logic member_room;
  logic final_room;
  logic [$clog2(MemberBursts+1)-1:0] member_count;
  logic [$clog2(FinalBursts+1)-1:0] final_count;
  logic retry_valid;
  burst_ctx_t retry;
  logic again_valid;
  logic [SlotW-1:0] again_slot;
  logic [QuarterW-1:0] again_quarter;
  logic hold_valid;
  stream_e hold_stream;
  logic [XorSeqW-1:0] hold_seq;
  logic rerr_final;
  logic wt_unprot;
  logic [NumSlots-1:0][QuartersPerSlot-1:0] hit_again;
  logic member_push;
  logic final_push;
  burst_ctx_t ctx_push;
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

  // Write-through jobs and recon write-outs
  logic job_valid;
  wr_job_t job_head;
  logic job_pop;
  logic job_start;
  logic job_none;
  logic job_last;
  logic job_zero;
  logic start_ok;
  logic rjob_valid;
  wr_job_t rjob_head;
  logic rjob_pop;
  logic rjob_start;
  logic [WordW-1:0] rjob_word;
  logic rjob_ready;
  logic rstart_ok;
  logic wt_done;
  logic [SlotW-1:0] wt_slot;
  logic b_error;
  logic [HandleW-1:0] b_handle;

  // Lock of the buffer's write address
  logic aw_lock_d;
  logic aw_lock_q;

  // Pool links and idle parts
  logic take;
  logic [SlotW-1:0] take_slot;
  logic [NumSlots-1:0] taken;
  logic dispatch_idle;
  logic datapath_idle;
  logic write_idle;
  logic desc_idle;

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
  // Slot quarter state
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        hit_sel[s][q] = (sel.slot == SlotW'(s)) && (sel.sector == QuarterW'(q));
        hit_in[s][q] = xor_take && (xor_i.slot == SlotW'(s)) && (xor_i.sector == QuarterW'(q));
        hit_done[s][q] = done_valid && (done_slot == SlotW'(s)) && (done_quarter == QuarterW'(q));
        hit_rx[s][q]   = rx_take && (rx_i.qtr.slot == SlotW'(s)) && (rx_i.qtr.quarter == QuarterW'(q));
        hit_again[s][q] = again_valid && (again_slot == SlotW'(s))
                          && (again_quarter == QuarterW'(q));
      end
    end
  end

  // Count units and mark zero and closed quarters
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        busy_d[s][q] = busy_q[s][q] + BusyW'(unit_start && hit_sel[s][q]) - BusyW'(hit_done[s][q]);
        pending_d[s][q] = pending_q[s][q] + PendingW'(hit_in[s][q] && !xor_i.pad)
                          + PendingW'(hit_rx[s][q]) + PendingW'(hit_again[s][q])
                          - PendingW'(hit_done[s][q]);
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

  // Find the final page being summed
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      summing[s] = 1'b0;
      for (int q = 0; q < QuartersPerSlot; q++) begin
        if (pending_q[s][q] != '0) begin
          summing[s] = taken[s] && (closed_q[s] == '1);
        end
      end
    end
  end

  // Note the stream of each slot's final page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_stream_q <= '0;
    end else if (xor_take && xor_i.final_member) begin
      final_stream_q[xor_i.slot] <= xor_i.stream;
    end
  end

  // Hold a final page at the port while the other stream's is summed, and hold its data units
  // while earlier units of its own stripe are. Only a final page whose four quarters are all
  // closed holds the port, because its work is then all accepted and it is summed whatever the
  // port does. A pad closes its quarter at once, so the write-through still goes with the last
  // member.
  always_comb begin
    final_hold = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      summing_gc[s] = summing[s] && (final_stream_q[s] == STREAM_GC);
      if (summing[s] && final_stream_q[s] != xor_i.stream) begin
        final_hold = final_hold || xor_i.final_member;
      end
      for (int q = 0; q < QuartersPerSlot; q++) begin
        if (xor_i.slot == SlotW'(s) && !closed_q[s][q] && pending_q[s][q] != '0) begin
          final_hold = final_hold || (xor_i.final_member && !xor_i.pad);
        end
      end
    end
  end

  // Find the final member that closes the last open quarter of its slot
  always_comb begin
    xor_slot_end = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < QuartersPerSlot; q++) begin
        if (xor_i.slot == SlotW'(s) && xor_i.sector != QuarterW'(q) && !closed_q[s][q]) begin
          xor_slot_end = 1'b0;
        end
      end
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
  // Read dispatch
  // ---------------------------------------------------------------------------

  mdn_parity_dispatch u_dispatch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .xor_valid_i       (xor_valid_i),
      .xor_ready_o       (xor_ready_o),
      .xor_i             (xor_i),
      .xor_take_o        (xor_take),
      .xor_retired_o     (xor_retired_o),
      .rx_valid_i        (rx_valid_i),
      .rx_ready_o        (rx_ready_o),
      .rx_i              (rx_i),
      .rx_take_o         (rx_take),
      .job_accept_ready_i(job_accept_ready),
      .rjob_push_ready_i (rjob_push_ready),
      .final_hold_i      (final_hold),
      .head_valid_o      (sq_valid),
      .head_o            (sq_head),
      .head_busy_i       (head_busy),
      .head_closed_i     (head_closed),
      .sel_o             (sel),
      .sel_zero_i        (sel_zero),
      .unit_start_o      (unit_start),
      .unit_issued_o     (unit_issued),
      .job_valid_i       (job_valid),
      .job_fill_i        (job_head.fill),
      .job_stream_i      (job_head.stream),
      .member_count_i    (member_count),
      .final_count_i     (final_count),
      .member_push_o     (member_push),
      .final_push_o      (final_push),
      .ctx_o             (ctx_push),
      .retry_valid_i     (retry_valid),
      .retry_i           (retry),
      .r_valid_i         (r_valid_i),
      .r_ready_i         (r_ready_o),
      .r_id_i            (r_i.id),
      .retire_valid_i    (retire_valid),
      .retire_stream_i   (retire_stream),
      .retire_seq_i      (retire_seq),
      .hold_valid_i      (hold_valid),
      .hold_stream_i     (hold_stream),
      .hold_seq_i        (hold_seq),
      .ar_valid_o        (ar_valid_o),
      .ar_ready_i        (ar_ready_i),
      .ar_o              (ar_o),
      .idle_o            (dispatch_idle)
  );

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
      .member_count_o (member_count),
      .final_count_o  (final_count),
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
      .rerr_final_o   (rerr_final),
      .rerr_handle_o  (rerr_handle),
      .rerr_recon_o   (rerr_recon),
      .rerr_slot_o    (rerr_slot),
      .rerr_quarter_o (rerr_quarter),
      .retry_valid_o  (retry_valid),
      .retry_o        (retry),
      .again_valid_o  (again_valid),
      .again_slot_o   (again_slot),
      .again_quarter_o(again_quarter),
      .hold_valid_o   (hold_valid),
      .hold_stream_o  (hold_stream),
      .hold_seq_o     (hold_seq),
      .idle_o         (datapath_idle)
  );


  // ---------------------------------------------------------------------------
  // Write-through jobs, recon write-outs and responses
  // ---------------------------------------------------------------------------

  mdn_parity_write u_write (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .xor_take_i        (xor_take),
      .xor_i             (xor_i),
      .xor_slot_end_i    (xor_slot_end),
      .job_accept_ready_o(job_accept_ready),
      .rx_take_i         (rx_take),
      .rx_i              (rx_i),
      .rjob_push_ready_o (rjob_push_ready),
      .job_valid_o       (job_valid),
      .job_head_o        (job_head),
      .job_start_i       (job_start),
      .job_pop_i         (job_pop),
      .start_ok_o        (start_ok),
      .rjob_valid_o      (rjob_valid),
      .rjob_head_o       (rjob_head),
      .rjob_start_i      (rjob_start),
      .rjob_word_i       (rjob_word),
      .rjob_pop_i        (rjob_pop),
      .rstart_ok_o       (rstart_ok),
      .rerr_valid_i      (rerr_valid),
      .rerr_final_i      (rerr_final),
      .rerr_recon_i      (rerr_recon),
      .rerr_slot_i       (rerr_slot),
      .rerr_quarter_i    (rerr_quarter),
      .aw_valid_o        (aw_valid_o),
      .aw_ready_i        (aw_ready_i),
      .aw_o              (aw_o),
      .aw_end_o          (aw_lock_end_o),
      .b_valid_i         (b_valid_i),
      .b_ready_o         (b_ready_o),
      .b_i               (b_i),
      .rx_done_valid_o   (rx_done_valid_o),
      .rx_done_ready_i   (rx_done_ready_i),
      .rx_done_o         (rx_done_o),
      .wt_done_o         (wt_done),
      .wt_slot_o         (wt_slot),
      .b_error_o         (b_error),
      .b_handle_o        (b_handle),
      .wt_unprot_o       (wt_unprot),
      .pad_ready_o       (pad_ready_o),
      .idle_o            (write_idle)
  );

  // Lock the buffer's write address while a write-through job can start or is under way. A
  // summary burst granted between two quarters would send its beats ahead of the next quarter,
  // and the write-through would fall behind stage B. A repeat and the pad-handle fill take no
  // lock. The address of a slot's last quarter is marked, and a unit that waits is let in after
  // it, so it waits for at most one slot's four bursts and never splits a slot.
  assign aw_lock_d = job_valid && (job_head.tries == '0) && !job_head.fill && (job_none || job_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lock_q <= 1'b0;
    end else begin
      aw_lock_q <= aw_lock_d;
    end
  end

  assign aw_lock_o = aw_lock_q;

  // ---------------------------------------------------------------------------
  // Parity descriptors and error log
  // ---------------------------------------------------------------------------

  mdn_parity_desc u_desc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .par_desc_valid_i (par_desc_valid_i),
      .par_desc_ready_o (par_desc_ready_o),
      .par_desc_i       (par_desc_i),
      .prog_valid_o     (prog_valid_o),
      .prog_ready_i     (prog_ready_i),
      .prog_o           (prog_o),
      .unprot_valid_o   (unprot_valid_o),
      .unprot_ready_i   (unprot_ready_i),
      .unprot_slot_o    (unprot_slot_o),
      .take_i           (take),
      .take_slot_i      (take_slot),
      .taken_i          (taken),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .wt_done_i        (wt_done),
      .wt_slot_i        (wt_slot),
      .b_error_i        (b_error),
      .b_handle_i       (b_handle),
      .rerr_valid_i     (rerr_valid),
      .rerr_final_i     (rerr_final),
      .rerr_recon_i     (rerr_recon),
      .rerr_slot_i      (rerr_slot),
      .rerr_handle_i    (rerr_handle),
      .wt_unprot_i      (wt_unprot),
      .err_valid_o      (err_valid_o),
      .err_ready_i      (err_ready_i),
      .err_o            (err_o),
      .idle_o           (desc_idle)
  );

  assign idle_o = active_q && dispatch_idle && datapath_idle && write_idle && desc_idle;

  // Fields this module does not read
  logic unused_fields;
  assign unused_fields = ^{sq_valid, member_room, final_room, sel.final_member, sel.pad, sel.first, sel.handle, sel.stream, sel.seq,
                           rjob_head.fill, rjob_head.recon, rjob_head.tries, rjob_head.last, rjob_head.stream,
                           rjob_head.handle, job_head.recon, job_head.last, job_head.handle};

  `MDN_ASSERT(mdn_parity_job_slot_taken, job_valid && !job_head.fill |-> taken[job_head.slot])
  `MDN_ASSERT(mdn_parity_xor_slot_taken,
              xor_valid_i |-> {1'b0, xor_i.slot} < (SlotW + 1)'(NumSlots) && taken[xor_i.slot])
  `MDN_ASSERT(mdn_parity_xor_quarter_open, xor_valid_i |-> !closed_q[xor_i.slot][xor_i.sector])
  `MDN_ASSERT(mdn_parity_one_stream_summing, summing_gc == '0 || summing_gc == summing)
  `MDN_COVER(mdn_parity_cover_final_held, xor_valid_i && final_hold)
  `MDN_ASSERT(mdn_parity_busy_no_wrap, unit_start |-> busy_q[sel.slot][sel.sector] != '1)
  `MDN_ASSERT(mdn_parity_pending_no_wrap,
              xor_take && !xor_i.pad |-> pending_q[xor_i.slot][xor_i.sector] != '1)
  `MDN_ASSERT(mdn_parity_again_no_wrap,
              again_valid |-> pending_q[again_slot][again_quarter] < PendingW'((1 << PendingW) - 2))
  `MDN_ASSERT(
      mdn_parity_done_counted,
      done_valid |-> busy_q[done_slot][done_quarter] != '0 && pending_q[done_slot][done_quarter] != '0)
  `MDN_ASSERT(mdn_parity_rx_quarter_free, rx_valid_i |-> !taken[rx_i.qtr.slot])
  `MDN_ASSERT(mdn_parity_rx_slot_range, rx_valid_i |-> {1'b0, rx_i.qtr.slot} < (SlotW + 1)'(NumSlots))
  `MDN_ASSERT(mdn_parity_rx_write_waits, rjob_start |-> rjob_ready)
  `MDN_ASSERT(mdn_parity_job_start_queued, job_start |-> job_valid)
  `MDN_ASSERT(mdn_parity_aw_end_locked, aw_valid_o && aw_lock_end_o |-> aw_lock_o)
  `MDN_ASSERT(mdn_parity_rjob_start_queued, rjob_start |-> rjob_valid)

`ifdef MDN_ASSERTIONS_ON
  // Track the lent quarters between their first and last reconstruction XOR
  logic [NumSlots-1:0][QuartersPerSlot-1:0] rx_begun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_begun_q <= '0;
    end else if (rx_take) begin
      rx_begun_q[rx_i.qtr.slot][rx_i.qtr.quarter] <= !rx_i.last;
    end
  end

  // The XORs of a reconstruction quarter begin with a first one
  `MDN_ASSERT(mdn_parity_rx_first_begins,
              rx_valid_i && !rx_i.first |-> rx_begun_q[rx_i.qtr.slot][rx_i.qtr.quarter])
`endif


  // Check that units in flight are also pending
  for (genvar s = 0; s < NumSlots; s++) begin : gen_check_slot
    for (genvar q = 0; q < QuartersPerSlot; q++) begin : gen_check_quarter
      `MDN_ASSERT(mdn_parity_busy_within_pending, PendingW'(busy_q[s][q]) <= pending_q[s][q])
    end
  end

endmodule
