// Parity unit test

`include "mdn_assert.svh"

module tb;
  import mdn_pkg::*;

  localparam int unsigned UnitBeats = 256;
  localparam int unsigned Quarters = 4;
  localparam logic [HandleW-1:0] ParityBase = 20'h00100;
  localparam logic [HandleW-1:0] PadHandle = 20'h00200;
  localparam logic [HandleW-1:0] DataFirst = 20'h01000;
  localparam int unsigned DataSpan = 20'h08000;
  // Reconstruction sources and destinations, apart from the stream handles
  localparam logic [HandleW-1:0] ReconFirst = 20'h20000;
  localparam int unsigned ReconSpan = 20'h04000;
  localparam logic [HandleW-1:0] ReconDestFirst = 20'h30000;
  localparam int unsigned ReconDestSpan = 20'h01000;
  localparam logic [AxiAddrW-1:0] BufferBase = 40'h12_3450_0100;
  localparam int unsigned TargetCycles = 1200;
  // Full XOR rate less the cost of starting up and of each stripe's final page
  localparam real RateTarget = 15.5;

  // ---------------------------------------------------------------------------
  // Clock, reset and run settings
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cyc = 0;
  int unsigned errors = 0;
  int unsigned seed = 1;
  string mode = "random";

  // Random knobs, all in percent
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;
  int unsigned prog_ready_pct = 100;
  int unsigned err_ready_pct = 100;
  int unsigned r_err_per10k = 0;
  int unsigned b_err_pct = 0;
  int unsigned rd_lat_min = 64;
  int unsigned rd_lat_max = 64;
  int unsigned wr_lat_min = 64;
  int unsigned wr_lat_max = 64;
  bit interleave = 1'b0;
  int unsigned slow_permille = 0;
  bit lending_on = 1'b0;
  bit recon_on = 1'b0;
  bit lend_pause = 1'b0;
  int unsigned rx_gap_pct = 0;
  int unsigned rx_done_ready_pct = 100;
  int unsigned qtr_req_pct = 3;
  int unsigned free_delay_min = 0;
  int unsigned free_delay_max = 40;
  bit hold_on = 1'b0;
  bit flush_target = 1'b0;
  int unsigned member_extra_lat = 0;
  bit whole_pages = 1'b0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic slot_want;
  logic slot_valid;
  logic [SlotW-1:0] slot_out;
  logic slot_take;
  logic xor_valid;
  logic xor_ready;
  logic [1:0][XorSeqW-1:0] xor_retired;
  xor_req_t xor_req;
  logic par_desc_valid;
  logic par_desc_ready;
  prog_desc_t par_desc;
  logic prog_valid;
  logic prog_ready;
  prog_desc_t prog;
  logic slot_free_valid;
  logic slot_free_ready;
  slot_free_t slot_free;
  logic qtr_req_valid;
  logic qtr_req_ready;
  quarter_t qtr;
  logic qtr_ret_valid;
  quarter_t qtr_ret;
  logic held_valid;
  logic [SlotW-1:0] held_slot;
  logic rx_valid;
  logic rx_ready;
  recon_xor_t rx_req;
  logic rx_done_valid;
  logic rx_done_ready;
  recon_xor_done_t rx_done;
  logic ar_valid;
  logic ar_ready;
  axi_req_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic aw_valid;
  logic aw_ready;
  axi_req_t aw;
  logic aw_lock;
  logic aw_lock_end;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic pad_ready;
  logic idle;
  logic err_valid;
  logic err_ready;
  err_entry_t err;

  mdn_parity u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .slot_want_i      (slot_want),
    .slot_valid_o     (slot_valid),
    .slot_o           (slot_out),
    .slot_take_i      (slot_take),
    .xor_valid_i      (xor_valid),
    .xor_ready_o      (xor_ready),
    .xor_i            (xor_req),
    .xor_retired_o    (xor_retired),
    .par_desc_valid_i (par_desc_valid),
    .par_desc_ready_o (par_desc_ready),
    .par_desc_i       (par_desc),
    .prog_valid_o     (prog_valid),
    .prog_ready_i     (prog_ready),
    .prog_o           (prog),
    .unprot_valid_o   (unprot_valid),
    .unprot_ready_i   (unprot_ready),
    .unprot_slot_o    (unprot_slot),
    .slot_free_valid_i(slot_free_valid),
    .slot_free_ready_o(slot_free_ready),
    .slot_free_i      (slot_free),
    .qtr_req_valid_i  (qtr_req_valid),
    .qtr_req_ready_o  (qtr_req_ready),
    .qtr_o            (qtr),
    .qtr_ret_valid_i  (qtr_ret_valid),
    .qtr_ret_i        (qtr_ret),
    .held_valid_o     (held_valid),
    .held_slot_o      (held_slot),
    .rx_valid_i       (rx_valid),
    .rx_ready_o       (rx_ready),
    .rx_i             (rx_req),
    .rx_done_valid_o  (rx_done_valid),
    .rx_done_ready_i  (rx_done_ready),
    .rx_done_o        (rx_done),
    .ar_valid_o       (ar_valid),
    .ar_ready_i       (ar_ready),
    .ar_o             (ar),
    .r_valid_i        (r_valid),
    .r_ready_o        (r_ready),
    .r_i              (r),
    .aw_valid_o       (aw_valid),
    .aw_ready_i       (aw_ready),
    .aw_o             (aw),
    .aw_lock_o        (aw_lock),
    .aw_lock_end_o    (aw_lock_end),
    .w_valid_o        (w_valid),
    .w_ready_i        (w_ready),
    .w_o              (w),
    .b_valid_i        (b_valid),
    .b_ready_o        (b_ready),
    .b_i              (b),
    .pad_ready_o      (pad_ready),
    .idle_o           (idle),
    .err_valid_o      (err_valid),
    .err_ready_i      (err_ready),
    .err_o            (err)
  );

  // Outputs the bench holds the unit to while it is in reset
  `MDN_ASSERT(tb_no_ready_in_reset,
              !rst_n && cyc > 2 |-> !xor_ready && !par_desc_ready && !slot_free_ready && !qtr_req_ready
              && !r_ready && !b_ready && !slot_valid, clk, 1'b1)
  `MDN_ASSERT_HANDSHAKE(tb_xor_in, xor_valid, xor_ready, xor_req, clk, rst_n)
  `MDN_ASSERT_HANDSHAKE(tb_desc_in, par_desc_valid, par_desc_ready, par_desc, clk, rst_n)
  `MDN_ASSERT_HANDSHAKE(tb_rx_in, rx_valid, rx_ready, rx_req, clk, rst_n)
  `MDN_ASSERT(tb_no_rx_ready_in_reset, !rst_n && cyc > 2 |-> !rx_ready && !rx_done_valid, clk, 1'b1)

  function automatic bit is_recon_handle(logic [HandleW-1:0] handle);
    return handle >= ReconFirst && handle < ReconFirst + ReconSpan;
  endfunction

  function automatic bit is_recon_dest(logic [HandleW-1:0] handle);
    return handle >= ReconDestFirst && handle < ReconDestFirst + ReconDestSpan;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer model: sparse beats, random latency, ids out of order
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AxiUidW-1:0]  id;
    logic [AxiAddrW-1:0] addr;
    int unsigned         len;
    int unsigned         beat;
    longint unsigned     ready_at;
    bit                  error;
    int                  first_bad;
  } burst_t;

  typedef struct {
    logic [AxiUidW-1:0]  id;
    logic [1:0]          resp;
    longint unsigned     ready_at;
    logic [HandleW-1:0]  handle;
  } resp_t;

  logic [AxiDataW-1:0] mem[logic [AxiAddrW-5:0]];
  burst_t rd_q[$];
  burst_t wr_q[$];
  resp_t b_q[$];
  int rd_cur = -1;
  int unsigned aw_pending = 0;
  int unsigned w_beat = 0;
  int unsigned r_err_bursts = 0;
  int unsigned b_errs = 0;
  bit err_handle[logic [HandleW-1:0]];
  bit err_handle_ever[logic [HandleW-1:0]];

  // A transfer is sent at most four times, so the fourth failure in a row gives it up
  localparam int unsigned Attempts = 4;
  int unsigned fail_run[string];
  bit gave_up[logic [HandleW-1:0]];
  int unsigned give_ups = 0;
  int unsigned retried_ok = 0;
  int unsigned dest_chunks[logic [HandleW-1:0]];
  bit dest_pass_error[logic [HandleW-1:0]];

  // Count one attempt of a transfer and report whether it was the last one
  function automatic bit attempt(string key, logic [HandleW-1:0] handle, bit failed);
    if (!failed) begin
      if (fail_run.exists(key)) begin
        retried_ok++;
        fail_run.delete(key);
      end
      return 1'b1;
    end
    if (!fail_run.exists(key)) begin
      fail_run[key] = 0;
    end
    fail_run[key]++;
    if (fail_run[key] == Attempts) begin
      fail_run.delete(key);
      gave_up[handle] = 1'b1;
      give_ups++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void forget_handle(logic [HandleW-1:0] handle);
    if (err_handle.exists(handle)) begin
      err_handle.delete(handle);
    end
    if (gave_up.exists(handle)) begin
      gave_up.delete(handle);
    end
  endfunction
  logic unprot_valid;
  logic unprot_ready;
  logic [SlotW-1:0] unprot_slot;
  int unsigned unprot_seen = 0;
  bit pad_response_seen = 1'b0;

  // Requests of each stream from the retired pointer on, in acceptance order
  typedef struct {
    bit                 data;
    bit                 read_done;
    logic [HandleW-1:0] handle;
  } ret_entry_t;

  ret_entry_t ret_q[2][$];
  longint unsigned ret_abs[2] = '{0, 0};
  int unsigned read_beats[logic [HandleW-1:0]];

  // Data units of each slot quarter taken at the port and not yet read, the quarters closed by
  // a final unit, and the quarter each unread handle lands in
  int unsigned unread_model[NumSlots][Quarters];
  bit closed_model[NumSlots][Quarters];
  int unsigned handle_quarter[logic [HandleW-1:0]];
  int unsigned out_of_order_done = 0;
  int unsigned out_of_order_reads = 0;
  longint unsigned rate_units = 0;
  longint unsigned rate_first = 0;
  longint unsigned rate_last = 0;

  // Count the data requests of a stream still waiting for their reads
  function automatic int unsigned unread(int unsigned stream);
    int unsigned count = 0;
    for (int k = 0; k < ret_q[stream].size(); k++) begin
      if (!ret_q[stream][k].read_done) begin
        count++;
      end
    end
    return count;
  endfunction

  // Mark a data request read once all beats of its handle have been returned
  function automatic void count_read_beat(logic [HandleW-1:0] handle);
    if (!read_beats.exists(handle)) begin
      read_beats[handle] = 0;
    end
    read_beats[handle]++;
    if (read_beats[handle] == UnitBeats) begin
      automatic bit found = 1'b0;
      read_beats.delete(handle);
      rate_last = cyc;
      if (handle_quarter.exists(handle)) begin
        unread_model[handle_quarter[handle] / Quarters][handle_quarter[handle] % Quarters]--;
        handle_quarter.delete(handle);
      end
      for (int s = 0; s < 2; s++) begin
        automatic bit older_unread = 1'b0;
        for (int k = 0; k < ret_q[s].size(); k++) begin
          if (!found && ret_q[s][k].data && !ret_q[s][k].read_done && ret_q[s][k].handle == handle) begin
            ret_q[s][k].read_done = 1'b1;
            found = 1'b1;
            if (older_unread) begin
              out_of_order_done++;
              out_of_order_reads++;
            end
          end
          if (ret_q[s][k].data && !ret_q[s][k].read_done) begin
            older_unread = 1'b1;
          end
        end
      end
      if (!found) begin
        fail($sformatf("handle %h read with no request waiting for it", handle));
      end
    end
  endfunction

  function automatic logic [AxiAddrW-5:0] beat_key(logic [AxiAddrW-1:0] addr, int unsigned beat);
    return addr[AxiAddrW-1:4] + (AxiAddrW - 4)'(beat);
  endfunction

  function automatic logic [AxiAddrW-1:0] handle_addr(logic [HandleW-1:0] handle);
    return BufferBase + {handle, 12'h000};
  endfunction

  function automatic logic [AxiDataW-1:0] read_beat(logic [AxiAddrW-1:0] addr, int unsigned beat);
    logic [AxiAddrW-5:0] key = beat_key(addr, beat);
    if (mem.exists(key)) begin
      return mem[key];
    end
    return {4{$urandom}};
  endfunction

  function automatic logic [HandleW-1:0] addr_handle(logic [AxiAddrW-1:0] addr);
    logic [AxiAddrW-1:0] offset = addr - BufferBase;
    return offset[HandleW+11:12];
  endfunction

  // Pick the next read burst to return: the oldest of one id, any id when shuffling
  function automatic int pick_burst();
    int candidates[$];
    bit seen[int];
    for (int i = 0; i < rd_q.size(); i++) begin
      if (!seen.exists(int'(rd_q[i].id))) begin
        seen[int'(rd_q[i].id)] = 1'b1;
        if (rd_q[i].ready_at <= cyc) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    if (!interleave) begin
      return candidates[0];
    end
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // Read side
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_q.delete();
      rd_cur <= -1;
      r_valid <= 1'b0;
      r <= '0;
      ar_ready <= 1'b0;
    end else begin
      automatic int cur = rd_cur;
      automatic bit presenting = r_valid;
      if (ar_valid && ar_ready) begin
        automatic burst_t bst;
        bst.id = ar.id;
        bst.addr = ar.addr;
        bst.len = int'(ar.len);
        bst.beat = 0;
        bst.ready_at = cyc + longint'($urandom_range(rd_lat_max, rd_lat_min));
        if ($urandom_range(999) < slow_permille) begin
          bst.ready_at += longint'($urandom_range(900, 300));
        end
        if (ar.id == 0) begin
          bst.ready_at += longint'(member_extra_lat);
        end
        bst.error = 1'b0;
        bst.first_bad = -1;
        begin
          automatic logic [AxiAddrW-1:0] offset = ar.addr - BufferBase;
          automatic int unsigned end_beat = 32'(offset[11:4]) + 32'(ar.len);
          // A retry starts at a failed word and ends where its burst ended
          if (offset[4:0] != 5'h0 || end_beat > 255 || end_beat % 16 != 15
              || !(ar.len == 8'd255 || end_beat == 255 || 32'(offset[11:8]) == end_beat / 16)) begin
            fail($sformatf("read burst at %h len %0d leaves its handle", ar.addr, ar.len));
          end
        end
        rd_q.push_back(bst);
      end
      if (r_valid && r_ready) begin
        if (r.resp != AxiRespOkay && !rd_q[cur].error) begin
          rd_q[cur].first_bad = int'(rd_q[cur].beat);
        end
        rd_q[cur].beat++;
        if (r.resp != AxiRespOkay) begin
          rd_q[cur].error = 1'b1;
        end
        if (r.last) begin
          automatic logic [AxiAddrW-1:0] offset = rd_q[cur].addr - BufferBase;
          automatic logic [HandleW-1:0] handle = addr_handle(rd_q[cur].addr);
          automatic bit last_try = attempt($sformatf("r%h/%0d", handle,
                                                     32'(offset[11:4]) + rd_q[cur].len),
                                           handle, rd_q[cur].error);
          // The beats before the first failed word are in, and all of them once given up
          if (!is_recon_handle(handle)) begin
            automatic int unsigned applied = last_try ? rd_q[cur].len + 1
                                                      : 32'(rd_q[cur].first_bad) & ~32'd1;
            for (int unsigned k = 0; k < applied; k++) begin
              count_read_beat(handle);
            end
          end
          if (rd_q[cur].error) begin
            r_err_bursts++;
            err_handle[addr_handle(rd_q[cur].addr)] = 1'b1;
            err_handle_ever[addr_handle(rd_q[cur].addr)] = 1'b1;
          end
          rd_q.delete(cur);
        end
        presenting = 1'b0;
        cur = -1;
      end
      if (!presenting) begin
        automatic int next = -1;
        if ($urandom_range(99) >= r_gap_pct) begin
          next = pick_burst();
        end
        if (next >= 0) begin
          automatic axi_r_t beat;
          beat.id = rd_q[next].id;
          beat.data = read_beat(rd_q[next].addr, rd_q[next].beat);
          beat.last = (rd_q[next].beat == rd_q[next].len);
          beat.resp = ($urandom_range(9999) < r_err_per10k) ? AxiRespSlvErr : AxiRespOkay;
          r <= beat;
          r_valid <= 1'b1;
          rd_cur <= next;
        end else begin
          r_valid <= 1'b0;
          rd_cur <= -1;
        end
      end
      ar_ready <= ($urandom_range(99) < ar_ready_pct);
    end
  end

  // Write side, data after its address as the buffer arbiter passes it
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_q.delete();
      aw_pending = 0;
      b_q.delete();
      w_beat = 0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      b_valid <= 1'b0;
      b <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        automatic burst_t bst;
        bst.id = aw.id;
        bst.addr = aw.addr;
        bst.len = int'(aw.len);
        bst.beat = 0;
        bst.ready_at = 0;
        bst.error = 1'b0;
        bst.first_bad = -1;
        if (is_recon_dest(addr_handle(aw.addr))) begin
          automatic logic [AxiAddrW-1:0] offset = aw.addr - BufferBase;
          if (aw.len != 8'd15 || offset[7:0] != 8'h00) begin
            fail($sformatf("recon write burst at %h len %0d is not one 16-beat chunk", aw.addr,
                           aw.len));
          end
        end else if (aw.len != 8'd255 || aw.addr[11:0] != BufferBase[11:0]) begin
          fail($sformatf("write burst at %h len %0d is not one whole handle", aw.addr, aw.len));
        end
        wr_q.push_back(bst);
        aw_pending++;
      end
      if (w_valid && w_ready) begin
        if (wr_q.size() == 0) begin
          fail("write data before its address");
        end else begin
          if (w.strb != '1) begin
            fail("write strobes not all set");
          end
          if (w.last != (w_beat == wr_q[0].len)) begin
            fail($sformatf("write last flag wrong at beat %0d", w_beat));
          end
          mem[beat_key(wr_q[0].addr, w_beat)] = w.data;
          w_beat++;
          if (w.last || w_beat > wr_q[0].len) begin
            automatic resp_t rsp;
            rsp.id = wr_q[0].id;
            rsp.resp = ($urandom_range(99) < b_err_pct) ? AxiRespSlvErr : AxiRespOkay;
            rsp.ready_at = cyc + longint'($urandom_range(wr_lat_max, wr_lat_min));
            rsp.handle = addr_handle(wr_q[0].addr);
            // A recon write-out is sent again whole when any of its 16 chunks failed
            if (is_recon_dest(rsp.handle)) begin
              if (!dest_chunks.exists(rsp.handle)) begin
                dest_chunks[rsp.handle] = 0;
                dest_pass_error[rsp.handle] = 1'b0;
              end
              dest_chunks[rsp.handle]++;
              dest_pass_error[rsp.handle] |= (rsp.resp != AxiRespOkay);
              if (dest_chunks[rsp.handle] == 16) begin
                void'(attempt($sformatf("w%h", rsp.handle), rsp.handle,
                              dest_pass_error[rsp.handle]));
                dest_chunks.delete(rsp.handle);
              end
            end else begin
              void'(attempt($sformatf("w%h", rsp.handle), rsp.handle, rsp.resp != AxiRespOkay));
            end
            if (rsp.resp != AxiRespOkay) begin
              b_errs++;
              err_handle[addr_handle(wr_q[0].addr)] = 1'b1;
              err_handle_ever[addr_handle(wr_q[0].addr)] = 1'b1;
            end
            b_q.push_back(rsp);
            void'(wr_q.pop_front());
            aw_pending--;
            w_beat = 0;
          end
        end
      end
      if (b_valid && b_ready) begin
        if (b_q[0].handle == PadHandle) begin
          pad_response_seen = 1'b1;
        end
        void'(b_q.pop_front());
      end
      if (!b_valid || b_ready) begin
        if (b_q.size() != 0 && b_q[0].ready_at <= cyc) begin
          b <= '{id: b_q[0].id, resp: b_q[0].resp};
          b_valid <= 1'b1;
        end else begin
          b_valid <= 1'b0;
        end
      end
      aw_ready <= ($urandom_range(99) < aw_ready_pct);
      // Take write data only behind an accepted address, as the buffer arbiter does
      w_ready <= (aw_pending != 0) && ($urandom_range(99) < w_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator model: stripes on slots, XOR requests, descriptors
  // ---------------------------------------------------------------------------

  typedef struct {
    xor_req_t req;
  } unit_t;

  typedef struct {
    bit              open;
    int unsigned     stream;
    int unsigned     seq;
    bit              desc_sent;
    bit              units_sent;
    prog_desc_t      desc;
    longint unsigned last_unit_at;
    longint unsigned last_data_at;
    int unsigned     units_left;
    int unsigned     kind;
  } stripe_t;

  logic [AxiDataW-1:0] expect_q[NumSlots][Quarters][UnitBeats];
  stripe_t stripe[NumSlots];
  logic [HandleW-1:0] stripe_handles[NumSlots][$];
  bit stripe_noticed[NumSlots];
  unit_t xq[2][$];
  prog_desc_t desc_q[$];
  int unsigned order_q[2][$];
  int unsigned stripes_left[2];
  int unsigned stripe_seq[2];
  int unsigned want_pause = 0;
  bit hold_pending = 1'b0;
  int unsigned need_slot[$];
  int unsigned pages_min = 1;
  int unsigned pages_max = 3;
  int unsigned pad_pct = 15;
  int unsigned stripe_pad_pct = 15;
  int unsigned sparse_pct = 30;
  int unsigned tight_quarter = 0;
  bit tight_pad_final = 1'b0;
  int unsigned flush_pct = 15;
  int unsigned tight_pct = 20;
  int unsigned overtake_pct = 0;
  bit long_flush = 1'b0;
  int unsigned xor_gap_pct = 10;
  bit [NumSlots-1:0] owned;
  bit [NumSlots-1:0] held_model;
  int unsigned stripes_done = 0;
  int unsigned stripes_opened = 0;
  logic [HandleW-1:0] next_handle = DataFirst;
  longint unsigned lat_max[7];
  int unsigned lat_count[7];
  int unsigned xor_units = 0;
  int cur_stream = -1;
  bit hold_xor = 1'b0;

  // Kinds of stripes the latency is reported for
  localparam int unsigned KindRandom = 0;
  localparam int unsigned KindFinalPage = 1;
  localparam int unsigned KindFlush = 2;
  localparam int unsigned KindClose = 3;
  // One data unit per page in one quarter, so each member follows the previous one at once
  localparam int unsigned KindTight = 4;
  localparam int unsigned KindFlushBusy = 5;
  // Three pages: full, then quarter 0 only, then a final page with a pad in quarter 0, so the
  // final data units may be taken while the member of quarter 0 is still read
  localparam int unsigned KindOvertake = 6;

  function automatic logic [HandleW-1:0] take_handle();
    logic [HandleW-1:0] handle = next_handle;
    next_handle = (next_handle + 1 >= DataFirst + DataSpan) ? DataFirst : next_handle + 1'b1;
    return handle;
  endfunction

  // Queue one stripe's units on a stream and fold them into the expected parity
  task automatic build_stripe(int unsigned stream, int unsigned slot, int unsigned pages,
                              int unsigned data_pages, int unsigned kind);
    stripe[slot].open = 1'b1;
    stripe[slot].stream = stream;
    stripe[slot].seq = stripe_seq[stream]++;
    stripe[slot].desc_sent = 1'b0;
    stripe[slot].units_sent = 1'b0;
    stripe[slot].units_left = pages * Quarters;
    stripe[slot].last_unit_at = 0;
    stripe[slot].last_data_at = 0;
    stripe[slot].kind = kind;
    stripe[slot].desc = '0;
    stripe[slot].desc.kind = PK_PARITY;
    stripe[slot].desc.stream = stream_e'(stream);
    stripe[slot].desc.addr = page_addr_t'($urandom);
    stripe[slot].desc.unit_mask = 4'hF;
    stripe[slot].desc.tag = {$urandom, $urandom} ^ 64'(slot);
    stripe[slot].desc.slot = SlotW'(slot);
    stripe[slot].desc.page_seq = PageSeqW'($urandom);
    stripe[slot].desc.pool_idx = ProgPoolIdxW'($urandom);
    stripe[slot].desc.handle = {4{20'hFFFFF}};
    stripes_opened++;
    for (int q = 0; q < Quarters; q++) begin
      closed_model[slot][q] = 1'b0;
    end
    stripe_handles[slot].delete();
    stripe_noticed[slot] = 1'b0;
    for (int q = 0; q < Quarters; q++) begin
      forget_handle(ParityBase + 20'(slot * 4 + q));
    end
    // Some stripes are mostly pads, so a final member follows its quarter's last member closely
    stripe_pad_pct = ($urandom_range(99) < sparse_pct) ? 60 : pad_pct;
    tight_quarter = $urandom_range(Quarters - 1);
    tight_pad_final = ($urandom_range(99) < 40);
    for (int q = 0; q < Quarters; q++) begin
      for (int k = 0; k < UnitBeats; k++) begin
        expect_q[slot][q][k] = '0;
      end
    end
    for (int unsigned page = 0; page < pages; page++) begin
      for (int unsigned q = 0; q < Quarters; q++) begin
        automatic unit_t unit;
        automatic bit pad;
        if (kind == KindRandom) begin
          pad = (page >= data_pages) || ($urandom_range(99) < stripe_pad_pct);
        end else if (kind == KindTight) begin
          pad = (q != tight_quarter) || (page == pages - 1 && tight_pad_final);
        end else if (kind == KindOvertake) begin
          pad = (page == 1 && q != 0) || (page == 2 && q == 0);
        end else begin
          pad = (page >= data_pages);
        end
        unit.req.handle = pad ? PadHandle : take_handle();
        unit.req.slot = SlotW'(slot);
        unit.req.sector = SectorW'(q);
        unit.req.first = (page == 0);
        unit.req.final_member = (page == pages - 1);
        unit.req.pad = pad;
        unit.req.stream = stream_e'(stream);
        if (!pad) begin
          stripe_handles[slot].push_back(unit.req.handle);
          forget_handle(unit.req.handle);
          for (int k = 0; k < UnitBeats; k++) begin
            automatic logic [AxiDataW-1:0] value = {$urandom, $urandom, $urandom, $urandom};
            mem[beat_key(handle_addr(unit.req.handle), k)] = value;
            expect_q[slot][q][k] ^= value;
          end
        end
        xq[stream].push_back(unit);
      end
    end
  endtask

  // Forget every stripe and queue, as the unit does on reset
  task automatic clear_model();
    for (int s = 0; s < NumSlots; s++) begin
      stripe[s].open = 1'b0;
    end
    for (int i = 0; i < 2; i++) begin
      xq[i].delete();
      order_q[i].delete();
    end
    desc_q.delete();
    need_slot.delete();
    owned = '0;
    held_model = '0;
    hold_pending = 1'b0;
    want_pause = 0;
    cur_stream = -1;
    for (int i = 0; i < 2; i++) begin
      ret_q[i].delete();
      ret_abs[i] = 0;
    end
    read_beats.delete();
    handle_quarter.delete();
    for (int s = 0; s < NumSlots; s++) begin
      for (int q = 0; q < Quarters; q++) begin
        unread_model[s][q] = 0;
        closed_model[s][q] = 1'b0;
      end
    end
  endtask

  int unsigned stripes_checked = 0;

  // Take unprotected-stripe reports, each before its stripe's parity program
  always @(posedge clk) begin
    if (!rst_n) begin
      unprot_ready <= 1'b0;
    end else begin
      if (unprot_valid && unprot_ready) begin
        automatic int unsigned slot = unprot_slot;
        unprot_seen++;
        $display("cycle %0d: slot %0d reported unprotected", cyc, slot);
        if (!stripe[slot].open || !stripe[slot].desc_sent || stripe_noticed[slot]) begin
          fail($sformatf("unprotected report for slot %0d out of turn", slot));
        end
        stripe_noticed[slot] = 1'b1;
      end
      unprot_ready <= ($urandom_range(99) < 70);
    end
  end

  // A stripe with a transfer given up has no defined parity and must be reported unprotected
  function automatic bit stripe_gave_up(int unsigned slot);
    for (int j = 0; j < stripe_handles[slot].size(); j++) begin
      if (gave_up.exists(stripe_handles[slot][j])) begin
        return 1'b1;
      end
    end
    for (int q = 0; q < Quarters; q++) begin
      if (gave_up.exists(ParityBase + 20'(slot * 4 + q))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Compare every parity handle of a slot with the XOR the bench computed
  task automatic check_parity(int unsigned slot);
    int unsigned bad = 0;
    for (int q = 0; q < Quarters; q++) begin
      for (int k = 0; k < UnitBeats; k++) begin
        automatic logic [AxiAddrW-5:0] key = beat_key(handle_addr(ParityBase + 20'(slot * 4 + q)), k);
        if (!mem.exists(key) || mem[key] !== expect_q[slot][q][k]) begin
          if (bad < 4) begin
            fail($sformatf("slot %0d quarter %0d beat %0d: parity %h, expected %h", slot, q, k,
                           mem.exists(key) ? mem[key] : 'x, expect_q[slot][q][k]));
          end
          bad++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Final-page hold at the XOR port
  // ---------------------------------------------------------------------------

  // Cycles the unit may take, after the last read of the units that held a final page, to sum
  // them and let the page in
  localparam int unsigned HoldRelease = 24;

  int unsigned final_held = 0;
  bit hold_offered = 1'b0;
  longint unsigned hold_clear_at = 0;
  longint unsigned hold_release_worst = 0;

  // A final unit must wait while a slot of the other stream has all quarters closed and units
  // unread, and a data one also while an open quarter of its own slot has units unread. Both are
  // summed only after their reads.
  function automatic bit final_blocked(xor_req_t req);
    for (int s = 0; s < NumSlots; s++) begin
      automatic bit all_closed = 1'b1;
      automatic int unsigned unread_units = 0;
      for (int q = 0; q < Quarters; q++) begin
        all_closed &= closed_model[s][q];
        unread_units += unread_model[s][q];
        if (s == int'(req.slot) && !req.pad && !closed_model[s][q] && unread_model[s][q] != 0) begin
          return 1'b1;
        end
      end
      if (stripe[s].stream != int'(req.stream) && all_closed && unread_units != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_offered = 1'b0;
      hold_clear_at = 0;
    end else if (xor_valid && xor_req.final_member) begin
      automatic bit blocked = final_blocked(xor_req);
      if (xor_ready) begin
        if (blocked) begin
          fail($sformatf("final unit of slot %0d quarter %0d taken while the model still has units to sum ahead of it",
                         xor_req.slot, xor_req.sector));
        end else if (hold_offered && hold_clear_at != 0
                     && cyc - hold_clear_at > hold_release_worst) begin
          hold_release_worst = cyc - hold_clear_at;
        end
        hold_offered = 1'b0;
        hold_clear_at = 0;
      end else if (blocked) begin
        if (!hold_offered) begin
          final_held++;
        end
        hold_offered = 1'b1;
        hold_clear_at = 0;
      end else if (hold_offered && hold_clear_at == 0) begin
        hold_clear_at = cyc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocator-side drivers
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned at;
    slot_free_t      free;
  } free_evt_t;

  free_evt_t free_q[$];
  int unsigned frees_sent = 0;
  int unsigned host_release = 0;
  int unsigned host_kind = 0;
  int unsigned prog_seen = 0;
  longint unsigned last_progress = 0;
  bit errors_possible = 1'b0;
  bit enable_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_want <= 1'b0;
      slot_take <= 1'b0;
      xor_valid <= 1'b0;
      xor_req <= '0;
      par_desc_valid <= 1'b0;
      par_desc <= '0;
      prog_ready <= 1'b0;
      slot_free_valid <= 1'b0;
      slot_free <= '0;
      free_q.delete();
    end else begin
      // Check the offer and the held slot against the model
      if (slot_valid && (owned[slot_out] || held_model[slot_out])) begin
        fail($sformatf("slot %0d offered while in use", slot_out));
      end
      if (held_valid != (held_model != '0)
          || held_valid && !held_model[held_slot]) begin
        fail($sformatf("held slot %0d/%0d, expected mask %b", held_valid, held_slot, held_model));
      end

      // Take the offered slot for the first stream waiting
      if (slot_take && slot_valid) begin
        automatic int unsigned stream = need_slot.pop_front();
        automatic int unsigned pages;
        automatic int unsigned data_pages;
        automatic int unsigned kind = KindRandom;
        owned[slot_out] = 1'b1;
        if (mode == "measure") begin
          kind = (stream == 1) ? KindRandom : host_kind;
          pages = (stream == 1) ? 8 : (kind == KindFlush || kind == KindFlushBusy) ? 15 : 2;
          data_pages = (kind == KindFlush || kind == KindFlushBusy) ? 1 : pages;
        end else begin
          pages = $urandom_range(pages_max, pages_min);
          data_pages = ($urandom_range(99) < flush_pct) ? $urandom_range(pages - 1, 0) : pages;
          if (long_flush) begin
            data_pages = $urandom_range(2, 1);
          end
          if ($urandom_range(99) < tight_pct) begin
            kind = KindTight;
            pages = $urandom_range(4, 2);
          end else if ($urandom_range(99) < overtake_pct) begin
            kind = KindOvertake;
            pages = 3;
          end
        end
        build_stripe(stream, slot_out, pages, data_pages, kind);
        order_q[stream].push_back(slot_out);
      end
      slot_take <= slot_valid && !slot_take && need_slot.size() != 0 && want_pause == 0
                   && ($urandom_range(99) < 50);

      // Ask for a slot when a stream has no open stripe queued
      for (int i = 0; i < 2; i++) begin
        automatic bit waiting = 1'b0;
        foreach (need_slot[j]) begin
          if (need_slot[j] == i) begin
            waiting = 1'b1;
          end
        end
        if (!waiting && xq[i].size() == 0 && stripes_left[i] != 0
            && (mode != "measure" || i == 1)) begin
          need_slot.push_back(i);
          stripes_left[i]--;
        end
      end
      // Withdraw the want now and then, leaving an offer standing with nobody taking it
      if (want_pause != 0) begin
        want_pause--;
      end else if (lending_on && need_slot.size() != 0 && $urandom_range(999) < 5) begin
        want_pause = $urandom_range(300, 20);
      end
      slot_want <= (need_slot.size() != 0) && want_pause == 0;

      // Send XOR requests, holding each until it is taken
      if (xor_valid && xor_ready) begin
        automatic unit_t unit = xq[cur_stream].pop_front();
        automatic int unsigned slot = unit.req.slot;
        xor_units++;
        if (xor_req.seq != XorSeqW'(ret_abs[cur_stream] + ret_q[cur_stream].size())) begin
          fail($sformatf("bench sent seq %0d out of order", xor_req.seq));
        end
        if (unit.req.pad) begin
          for (int k = 0; k < ret_q[cur_stream].size(); k++) begin
            if (!ret_q[cur_stream][k].read_done) begin
              out_of_order_done++;
              break;
            end
          end
        end
        ret_q[cur_stream].push_back('{data: !unit.req.pad, read_done: unit.req.pad,
                                      handle: unit.req.handle});
        if (!unit.req.pad) begin
          unread_model[slot][unit.req.sector]++;
          handle_quarter[unit.req.handle] = slot * Quarters + unit.req.sector;
        end
        if (unit.req.final_member) begin
          closed_model[slot][unit.req.sector] = 1'b1;
        end
        if (!unit.req.pad) begin
          if (rate_units == 0) begin
            rate_first = cyc;
          end
          rate_units++;
        end
        stripe[slot].units_left--;
        if (cur_stream == 0 && host_release != 0) begin
          host_release--;
        end
        stripe[slot].last_unit_at = cyc;
        if (!unit.req.pad) begin
          stripe[slot].last_data_at = cyc;
        end
        if (stripe[slot].units_left == 0) begin
          stripe[slot].units_sent = 1'b1;
          desc_q.push_back(stripe[slot].desc);
        end
        xor_valid <= 1'b0;
      end
      if (!(xor_valid && !xor_ready)) begin
        automatic int pick = -1;
        automatic int first_try = (mode == "measure") ? 0 : $urandom_range(1);
        for (int t = 0; t < 2; t++) begin
          automatic int i = (first_try + t) % 2;
          if (pick < 0 && xq[i].size() != 0 && (mode != "measure" || i == 1 || host_release != 0)) begin
            pick = i;
          end
        end
        // Finish the page under way first, as the allocator does
        if (whole_pages && cur_stream >= 0 && xq[cur_stream].size() != 0
            && xq[cur_stream][0].req.sector != '0) begin
          pick = cur_stream;
        end
        if (pick >= 0 && $urandom_range(99) >= xor_gap_pct) begin
          cur_stream = pick;
          xor_valid <= 1'b1;
          xor_req <= xq[pick][0].req;
          xor_req.seq <= XorSeqW'(ret_abs[pick] + ret_q[pick].size());
        end else begin
          xor_valid <= 1'b0;
        end
      end

      // Send parity descriptors after the final members
      if (par_desc_valid && par_desc_ready) begin
        stripe[par_desc.slot].desc_sent = 1'b1;
        par_desc_valid <= 1'b0;
      end
      if (!(par_desc_valid && !par_desc_ready)) begin
        if (desc_q.size() != 0 && $urandom_range(99) < 60) begin
          par_desc <= desc_q.pop_front();
          par_desc_valid <= 1'b1;
        end else begin
          par_desc_valid <= 1'b0;
        end
      end

      // Check each parity program as the scheduler takes it
      if (prog_valid && prog_ready) begin
        automatic int unsigned slot = prog.slot;
        automatic prog_desc_t want = stripe[slot].desc;
        automatic longint unsigned lat = cyc - stripe[slot].last_data_at;
        automatic bit hold_next = hold_on && !hold_pending && $urandom_range(99) < 25;
        if (hold_next) begin
          hold_pending = 1'b1;
        end
        prog_seen++;
        last_progress = cyc;
        for (int q = 0; q < Quarters; q++) begin
          want.handle[q] = ParityBase + 20'(slot * 4 + q);
        end
        if (!stripe[slot].open || !stripe[slot].desc_sent) begin
          fail($sformatf("parity program for slot %0d before its descriptor", slot));
        end else begin
          if (prog !== want) begin
            fail($sformatf("parity program %p, expected %p", prog, want));
          end
          if (order_q[stripe[slot].stream].size() == 0
              || order_q[stripe[slot].stream][0] != slot) begin
            fail($sformatf("parity program for slot %0d out of stream order", slot));
          end else begin
            void'(order_q[stripe[slot].stream].pop_front());
          end
          if (stripe_gave_up(slot) != stripe_noticed[slot]) begin
            fail($sformatf("slot %0d reported unprotected %0d, expected %0d", slot,
                           stripe_noticed[slot], stripe_gave_up(slot)));
          end else if (!stripe_noticed[slot]) begin
            check_parity(slot);
            stripes_checked++;
          end
          if (lat > lat_max[stripe[slot].kind]) begin
            lat_max[stripe[slot].kind] = lat;
          end
          lat_count[stripe[slot].kind]++;
          if (mode == "measure") begin
            $display("cycle %0d: slot %0d kind %0d parity program %0d cycles after its last data unit",
                     cyc, slot, stripe[slot].kind, lat);
          end
        end
        stripe[slot].open = 1'b0;
        stripes_done++;
        free_q.push_back('{at: cyc + longint'($urandom_range(free_delay_max, free_delay_min)),
                           free: '{slot: SlotW'(slot),
                                   hold: hold_next}});
      end
      prog_ready <= ($urandom_range(99) < prog_ready_pct);

      // Release slots, keeping some held as failed-stripe parity for a while
      if (slot_free_valid && slot_free_ready) begin
        frees_sent++;
        if (slot_free.hold) begin
          held_model[slot_free.slot] = 1'b1;
          owned[slot_free.slot] = 1'b0;
          free_q.push_back('{at: cyc + longint'($urandom_range(3000, 200)),
                             free: '{slot: slot_free.slot, hold: 1'b0}});
        end else begin
          if (held_model[slot_free.slot]) begin
            hold_pending = 1'b0;
          end
          held_model[slot_free.slot] = 1'b0;
          owned[slot_free.slot] = 1'b0;
        end
        slot_free_valid <= 1'b0;
      end
      if (!(slot_free_valid && !slot_free_ready)) begin
        automatic int found = -1;
        foreach (free_q[j]) begin
          if (found < 0 && free_q[j].at <= cyc) begin
            found = j;
          end
        end
        if (found >= 0) begin
          slot_free <= free_q[found].free;
          slot_free_valid <= 1'b1;
          free_q.delete(found);
        end else begin
          slot_free_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retired pointers against the reads the buffer returned
  // ---------------------------------------------------------------------------

  localparam int unsigned RetireLimit = 64;
  int unsigned ring_peak = 0;
  bit catch_armed[2] = '{1'b0, 1'b0};
  longint unsigned catch_target[2];
  longint unsigned catch_deadline[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) begin
        catch_armed[i] = 1'b0;
      end
    end else begin
      for (int i = 0; i < 2; i++) begin
        automatic int unsigned step = int'(XorSeqW'(xor_retired[i] - XorSeqW'(ret_abs[i])));
        automatic int unsigned oldest;
        // Follow the pointer, which may only pass requests whose reads are complete
        if (step > ret_q[i].size()) begin
          fail($sformatf("stream %0d retired pointer %0d moved back or past its last request %0d",
                         i, xor_retired[i], XorSeqW'(ret_abs[i] + ret_q[i].size())));
          catch_armed[i] = 1'b0;
        end else begin
          for (int k = 0; k < int'(step); k++) begin
            automatic ret_entry_t entry = ret_q[i].pop_front();
            if (!entry.read_done) begin
              fail($sformatf("stream %0d retired seq %0d before its buffer read completed", i,
                             XorSeqW'(ret_abs[i])));
            end
            ret_abs[i]++;
            last_progress = cyc;
          end
        end
        if (ret_q[i].size() > RetireLimit) begin
          fail($sformatf("stream %0d has %0d requests outstanding", i, ret_q[i].size()));
        end
        if (ret_q[i].size() > ring_peak) begin
          ring_peak = ret_q[i].size();
        end
        // The pointer must reach the oldest unread request within a cycle per request
        oldest = ret_q[i].size();
        for (int k = 0; k < ret_q[i].size(); k++) begin
          if (oldest == ret_q[i].size() && !ret_q[i][k].read_done) begin
            oldest = k;
          end
        end
        if (catch_armed[i] && ret_abs[i] >= catch_target[i]) begin
          catch_armed[i] = 1'b0;
        end
        if (catch_armed[i] && cyc > catch_deadline[i]) begin
          fail($sformatf("stream %0d retired pointer stuck at %0d behind finished reads", i,
                         xor_retired[i]));
          catch_armed[i] = 1'b0;
        end
        if (!catch_armed[i] && oldest != 0) begin
          catch_armed[i] = 1'b1;
          catch_target[i] = ret_abs[i] + oldest;
          catch_deadline[i] = cyc + oldest + 4;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Degraded-read model borrowing quarters
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned at;
    quarter_t        qtr;
  } lend_evt_t;

  lend_evt_t lend_q[$];
  logic first_cycle = 1'b0;
  logic rst_seen = 1'b0;

  // Mark the first cycle after each reset, when a borrower asks at once
  always @(posedge clk) begin
    rst_seen <= rst_n;
    first_cycle <= rst_n && !rst_seen;
  end
  bit [Quarters-1:0] lent_model;
  int lent_slot = -1;
  int unsigned lends = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      qtr_req_valid <= 1'b0;
      qtr_ret_valid <= 1'b0;
      qtr_ret <= '0;
      lend_q.delete();
      lent_model = '0;
      lent_slot = -1;
    end else begin
      if (slot_valid && lent_model != '0 && int'(slot_out) == lent_slot) begin
        fail($sformatf("slot %0d offered while it lends quarters", slot_out));
      end
      if (qtr_req_valid && qtr_req_ready) begin
        lends++;
        if (owned[qtr.slot] || held_model[qtr.slot]) begin
          fail($sformatf("quarter lent from slot %0d in use", qtr.slot));
        end
        if (lent_model != '0 && int'(qtr.slot) != lent_slot) begin
          fail($sformatf("quarter lent from slot %0d while slot %0d lends", qtr.slot, lent_slot));
        end
        if (lent_model[qtr.quarter]) begin
          fail($sformatf("quarter %0d of slot %0d lent twice", qtr.quarter, qtr.slot));
        end
        lent_slot = qtr.slot;
        lent_model[qtr.quarter] = 1'b1;
        if (recon_on) begin
          start_recon(qtr);
        end else begin
          lend_q.push_back('{at: cyc + longint'($urandom_range(600, 20)), qtr: qtr});
        end
        qtr_req_valid <= 1'b0;
      end else if (lending_on && !lend_pause && !qtr_req_valid
                   && (first_cycle || $urandom_range(99) < qtr_req_pct)) begin
        qtr_req_valid <= 1'b1;
      end
      qtr_ret_valid <= 1'b0;
      if (lend_q.size() != 0 && lend_q[0].at <= cyc) begin
        automatic lend_evt_t evt = lend_q.pop_front();
        qtr_ret_valid <= 1'b1;
        qtr_ret <= evt.qtr;
        lent_model[evt.qtr.quarter] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reconstruction model: XOR of random handles into a lent quarter
  // ---------------------------------------------------------------------------

  typedef struct {
    quarter_t           qtr;
    logic [HandleW-1:0] handles[$];
    logic [HandleW-1:0] dest;
    int unsigned        sent;
    logic [AxiDataW-1:0] expect_data[UnitBeats];
  } recon_job_t;

  recon_job_t rjobs[$];
  logic [HandleW-1:0] next_recon = ReconFirst;
  logic [HandleW-1:0] next_dest = ReconDestFirst;
  int unsigned recon_done = 0;
  int unsigned recon_checked = 0;
  int unsigned recon_errors = 0;
  int rx_cur = -1;

  function automatic logic [HandleW-1:0] take_recon_handle();
    logic [HandleW-1:0] handle = next_recon;
    next_recon = (next_recon + 1 >= ReconFirst + ReconSpan) ? ReconFirst : next_recon + 1'b1;
    return handle;
  endfunction

  // Fill one to five source handles and work out the quarter the unit must write
  function automatic void start_recon(quarter_t lent);
    recon_job_t job;
    int unsigned count = $urandom_range(5, 1);
    job.qtr = lent;
    job.sent = 0;
    job.dest = next_dest;
    next_dest = (next_dest + 1 >= ReconDestFirst + ReconDestSpan) ? ReconDestFirst : next_dest + 1'b1;
    forget_handle(job.dest);
    for (int k = 0; k < UnitBeats; k++) begin
      job.expect_data[k] = '0;
    end
    for (int unsigned j = 0; j < count; j++) begin
      automatic logic [HandleW-1:0] handle = take_recon_handle();
      job.handles.push_back(handle);
      forget_handle(handle);
      for (int k = 0; k < UnitBeats; k++) begin
        automatic logic [AxiDataW-1:0] value = {$urandom, $urandom, $urandom, $urandom};
        mem[beat_key(handle_addr(handle), k)] = value;
        job.expect_data[k] ^= value;
      end
    end
    rjobs.push_back(job);
  endfunction

  function automatic int find_recon(quarter_t which);
    for (int j = 0; j < rjobs.size(); j++) begin
      if (rjobs[j].qtr == which) begin
        return j;
      end
    end
    return -1;
  endfunction

  // Send the XORs of each job in order, jobs interleaved at random
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_req <= '0;
      rx_done_ready <= 1'b0;
      rjobs.delete();
      rx_cur = -1;
    end else begin
      if (rx_valid && rx_ready) begin
        rjobs[rx_cur].sent++;
        rx_valid <= 1'b0;
      end
      if (!(rx_valid && !rx_ready)) begin
        automatic int ready_jobs[$];
        foreach (rjobs[j]) begin
          if (rjobs[j].sent < rjobs[j].handles.size()) begin
            ready_jobs.push_back(j);
          end
        end
        if (ready_jobs.size() != 0 && $urandom_range(99) >= rx_gap_pct) begin
          automatic int j = ready_jobs[$urandom_range(ready_jobs.size() - 1)];
          automatic int unsigned n = rjobs[j].sent;
          rx_cur = j;
          rx_valid <= 1'b1;
          rx_req.qtr <= rjobs[j].qtr;
          rx_req.handle <= rjobs[j].handles[n];
          rx_req.first <= (n == 0);
          rx_req.last <= (n == rjobs[j].handles.size() - 1);
          rx_req.dest_handle <= rjobs[j].dest;
        end else begin
          rx_valid <= 1'b0;
        end
      end

      // Check each answer against the XOR the model made, then return the quarter
      if (rx_done_valid && rx_done_ready) begin
        automatic int j = find_recon(rx_done.qtr);
        recon_done++;
        if (j < 0) begin
          fail($sformatf("recon answer for quarter %p with no job", rx_done.qtr));
        end else if (rjobs[j].sent != rjobs[j].handles.size()) begin
          fail($sformatf("recon answer for quarter %p before its last XOR", rx_done.qtr));
        end else begin
          automatic bit saw_error = gave_up.exists(rjobs[j].dest);
          foreach (rjobs[j].handles[k]) begin
            if (gave_up.exists(rjobs[j].handles[k])) begin
              saw_error = 1'b1;
            end
          end
          if (rx_done.error) begin
            recon_errors++;
          end
          if (rx_done.error != saw_error) begin
            fail($sformatf("recon answer error %0d, expected %0d", rx_done.error, saw_error));
          end else if (!saw_error) begin
            automatic int unsigned bad = 0;
            for (int k = 0; k < UnitBeats; k++) begin
              automatic logic [AxiAddrW-5:0] key = beat_key(handle_addr(rjobs[j].dest), k);
              if (!mem.exists(key) || mem[key] !== rjobs[j].expect_data[k]) begin
                if (bad < 4) begin
                  fail($sformatf("recon quarter %p beat %0d: %h, expected %h", rx_done.qtr, k,
                                 mem.exists(key) ? mem[key] : 'x, rjobs[j].expect_data[k]));
                end
                bad++;
              end
            end
            recon_checked++;
          end
          lend_q.push_back('{at: cyc + longint'($urandom_range(40)), qtr: rjobs[j].qtr});
          rjobs.delete(j);
          if (rx_cur > j) begin
            rx_cur--;
          end
        end
      end
      rx_done_ready <= ($urandom_range(99) < rx_done_ready_pct);
    end
  end

  // Read turns. A quarter is lent while a stream waits for a slot only in a read turn, which
  // opens when a quarter request waits and the last slot went to a stream. Until the turn has lent from a
  // lending slot, no new slot is offered. After its first lend the turn ends at the next quarter
  // return or when all four quarters are out, and it ends at once when no request waits and no
  // quarter is out.
  bit turn_open;
  bit turn_lent;
  bit took_last;
  longint unsigned offer_start;
  int unsigned turn_out;
  int unsigned turn_lends;
  longint unsigned qtr_wait_start;
  longint unsigned qtr_wait_worst;
  logic turn_slot_valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_open = 1'b0;
      turn_lent = 1'b0;
      took_last = 1'b0;
      offer_start = 0;
      turn_out = 0;
      turn_slot_valid_q <= 1'b0;
    end else begin
      automatic bit lend_now = qtr_req_valid && qtr_req_ready;
      automatic int unsigned out_before;
      if (!qtr_req_valid || lend_now) begin
        qtr_wait_start = cyc;
      end else if (cyc - qtr_wait_start > qtr_wait_worst) begin
        qtr_wait_worst = cyc - qtr_wait_start;
      end
      if (lend_now && slot_want) begin
        if (!turn_open) begin
          fail("quarter lent while a stream waits for a slot, outside a read turn");
        end
        turn_lends++;
      end
      if (slot_valid && !turn_slot_valid_q && turn_open && turn_out == 0) begin
        fail($sformatf("slot %0d offered in a read turn before the turn lent", slot_out));
      end
      turn_slot_valid_q <= slot_valid && !(slot_valid && slot_take);
      out_before = turn_out;
      turn_out = turn_out + (lend_now ? 1 : 0) - (qtr_ret_valid ? 1 : 0);
      if (turn_open && lend_now) begin
        turn_lent = 1'b1;
      end
      if (qtr_req_valid && ((slot_valid && slot_take) || (took_last && !turn_open))) begin
        turn_open = 1'b1;
        turn_lent = 1'b0;
      end else if ((turn_lent && (qtr_ret_valid || turn_out == Quarters)) ||
                   (!qtr_req_valid && out_before == 0)) begin
        turn_open = 1'b0;
        turn_lent = 1'b0;
      end
      // A slot offered while a quarter request waits with no quarter out goes to lending when
      // the slot before it went to a stream
      if (slot_valid && !turn_slot_valid_q) begin
        offer_start = cyc;
      end
      if (slot_valid && slot_take && qtr_req_valid && out_before == 0 && took_last &&
          offer_start > qtr_wait_start + 1) begin
        fail($sformatf("slot %0d went to a stream after the slot before it, while a quarter request waited",
                       slot_out));
      end
      if (lend_now) begin
        took_last = 1'b0;
      end
      if (slot_valid && slot_take) begin
        took_last = 1'b1;
      end
    end
  end

  // Slots the model marks owned never lend
  always @(posedge clk) begin
    if (rst_n && slot_take && slot_valid && lent_model != '0 && int'(slot_out) == lent_slot) begin
      fail($sformatf("slot %0d taken while it lends quarters", slot_out));
    end
  end

  // ---------------------------------------------------------------------------
  // Error log and pad handle
  // ---------------------------------------------------------------------------

  int unsigned err_logged = 0;
  int unsigned err_marks = 0;
  bit err_hold = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_ready <= 1'b0;
    end else begin
      if (err_valid && err_ready) begin
        err_logged++;
        if (err.info[30]) begin
          err_marks++;
        end
        if (err.src != ERR_SRC_PARITY || err.code != ERR_AXI) begin
          fail($sformatf("error entry %p", err));
        end
        if (!err_handle_ever.exists(err.info[HandleW-1:0])) begin
          fail($sformatf("error logged for handle %h that saw no error", err.info[HandleW-1:0]));
        end
      end
      err_ready <= !err_hold && ($urandom_range(99) < err_ready_pct);
    end
  end

  // The pad handle holds zeros once pad_ready rises
  logic pad_ready_q = 1'b0;

  always @(posedge clk) begin
    pad_ready_q <= pad_ready;
    if (rst_n && pad_ready && !pad_ready_q) begin
      enable_seen = 1'b1;
      if (!pad_response_seen) begin
        fail("pad_ready rose before the write response of the pad handle");
      end
      if (!errors_possible) begin
        for (int k = 0; k < UnitBeats; k++) begin
          automatic logic [AxiAddrW-5:0] key = beat_key(handle_addr(PadHandle), k);
          if (!mem.exists(key) || mem[key] !== '0) begin
            fail($sformatf("pad handle beat %0d not zero", k));
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic garble_pad();
    for (int k = 0; k < UnitBeats; k++) begin
      mem[beat_key(handle_addr(PadHandle), k)] = {4{32'hDEAD_BEEF}};
    end
  endtask

  task automatic enable_unit();
    garble_pad();
    pad_response_seen = 1'b0;
    cfg.enable = 1'b1;
    fork
      begin
        wait (pad_ready === 1'b1);
      end
      begin
        repeat (3000) @(posedge clk);
      end
    join_any
    disable fork;
    if (pad_ready !== 1'b1) begin
      fail("pad_ready did not rise after enable");
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Run until every queued stripe is programmed, or fail on a stall
  task automatic drain(longint unsigned limit);
    longint unsigned start = cyc;
    last_progress = cyc;
    while (stripes_left[0] + stripes_left[1] != 0 || xq[0].size() + xq[1].size() != 0
           || order_q[0].size() + order_q[1].size() != 0 || need_slot.size() != 0) begin
      @(posedge clk);
      if (cyc - last_progress > 30000 || cyc - start > limit) begin
        fail($sformatf("no progress: %0d stripes open, queues %0d/%0d", order_q[0].size()
                       + order_q[1].size(), xq[0].size(), xq[1].size()));
        break;
      end
    end
  endtask

  task automatic wait_idle();
    int unsigned spins = 0;
    // Stop lending so the reconstructions in flight can finish
    lend_pause = 1'b1;
    while ((free_q.size() != 0 || lend_q.size() != 0 || rjobs.size() != 0 || slot_free_valid || !idle)
           && spins < 20000) begin
      @(posedge clk);
      spins++;
    end
    repeat (4) @(posedge clk);
    if (!idle) begin
      fail("unit not idle after the traffic drained");
    end
    lend_pause = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (ret_q[i].size() != 0) begin
        fail($sformatf("stream %0d retired pointer %0d idle short of its tail %0d", i,
                       xor_retired[i], XorSeqW'(ret_abs[i] + ret_q[i].size())));
      end
    end
  endtask

  // Fixed latencies of the runs without backpressure
  int unsigned steady_rd_lat = 64;
  int unsigned steady_wr_lat = 64;

  task automatic random_knobs(bit backpressure);
    if (backpressure) begin
      ar_ready_pct = $urandom_range(100, 40);
      aw_ready_pct = $urandom_range(100, 40);
      w_ready_pct = $urandom_range(100, 50);
      r_gap_pct = $urandom_range(40);
      prog_ready_pct = $urandom_range(100, 20);
      err_ready_pct = $urandom_range(100, 20);
      rd_lat_min = $urandom_range(30, 1);
      rd_lat_max = rd_lat_min + $urandom_range(120);
      wr_lat_min = $urandom_range(30, 1);
      wr_lat_max = wr_lat_min + $urandom_range(100);
      interleave = 1'b1;
      slow_permille = $urandom_range(40);
      xor_gap_pct = $urandom_range(50);
      rx_gap_pct = $urandom_range(60);
      rx_done_ready_pct = $urandom_range(100, 20);
    end else begin
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_gap_pct = 0;
      prog_ready_pct = 100;
      err_ready_pct = 100;
      rd_lat_min = steady_rd_lat;
      rd_lat_max = steady_rd_lat;
      wr_lat_min = steady_wr_lat;
      wr_lat_max = steady_wr_lat;
      interleave = 1'b0;
      slow_permille = 0;
      xor_gap_pct = 0;
      rx_gap_pct = 0;
      rx_done_ready_pct = 100;
    end
    $display("knobs: ar %0d aw %0d w %0d r gap %0d prog %0d err %0d read lat %0d-%0d write lat %0d-%0d slow %0d/1000",
             ar_ready_pct, aw_ready_pct, w_ready_pct, r_gap_pct, prog_ready_pct, err_ready_pct,
             rd_lat_min, rd_lat_max, wr_lat_min, wr_lat_max, slow_permille);
  endtask

  task automatic run_stripes(int unsigned host, int unsigned gc, longint unsigned limit);
    stripes_left[0] = host;
    stripes_left[1] = gc;
    drain(limit);
  endtask

  // Watchdog over the whole run
  longint unsigned watchdog_limit = 6_000_000;

  always @(posedge clk) begin
    if (cyc > watchdog_limit) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("random state seeded with %0d", seed);
    end
    void'($value$plusargs("mode=%s", mode));
    flush_target = $test$plusargs("flush_target");
    // A read latency given here leaves 128 cycles in all for the write response
    if ($value$plusargs("rd_lat=%d", steady_rd_lat)) begin
      steady_wr_lat = (steady_rd_lat < 120) ? 128 - steady_rd_lat : 8;
    end
    cfg = '0;
    cfg.buffer_base = BufferBase;
    cfg.parity_handle_base = ParityBase;
    cfg.pad_handle = PadHandle;
    for (int s = 0; s < NumSlots; s++) begin
      stripe[s].open = 1'b0;
    end
    for (int k = 0; k < 7; k++) begin
      lat_max[k] = 0;
      lat_count[k] = 0;
    end
    stripes_left[0] = 0;
    stripes_left[1] = 0;
    stripe_seq[0] = 0;
    stripe_seq[1] = 0;
    $display("parity test: mode %s", mode);

    if (mode == "measure") begin
      random_knobs(1'b0);
      apply_reset(5);
      enable_unit();
      $display("phase: final pages and a flush against GC members, then a flush after one page and a 16 KiB close");
      stripes_left[1] = 1000;
      repeat (3000) @(posedge clk);
      for (int seq = 0; seq < 11; seq++) begin
        host_kind = (seq < 8) ? KindFinalPage : (seq == 8) ? KindFlushBusy
                  : (seq == 9) ? KindFlush : KindClose;
        if (seq == 9) begin
          stripes_left[1] = 0;
          while (xq[1].size() != 0 || order_q[1].size() != 0 || need_slot.size() != 0) begin
            @(posedge clk);
          end
          repeat (200) @(posedge clk);
        end
        need_slot.push_back(0);
        while (order_q[0].size() == 0) begin
          @(posedge clk);
        end
        if (host_kind == KindFlush) begin
          host_release = xq[0].size();
        end else if (host_kind == KindFlushBusy) begin
          // Flush while GC members stream, with the GC final page still far off
          while (xq[1].size() < 12 || order_q[1].size() > 1) begin
            @(posedge clk);
          end
          host_release = xq[0].size();
        end else begin
          host_release = 4;
          while (xq[0].size() > 4) begin
            @(posedge clk);
          end
          repeat (2600 + $urandom_range(400)) @(posedge clk);
          // Keep the GC stream inside one stripe so only its members compete, never its final page,
          // and let the host's own earlier page finish, which the final page could not overtake
          while (host_kind == KindFinalPage && (xq[1].size() < 12 || order_q[1].size() > 1
                                                || unread(0) != 0)) begin
            @(posedge clk);
          end
          host_release = 4;
        end
        while (order_q[0].size() != 0) begin
          @(posedge clk);
          if (cyc > 2_500_000) begin
            break;
          end
        end
      end
      stripes_left[1] = 0;
      drain(400000);
      wait_idle();
      $display("MEASURE parity_program_latency_cycles=%0d", lat_max[KindFinalPage]);
      $display("MEASURE parity_program_latency_flush_cycles=%0d", lat_max[KindFlush]);
      $display("MEASURE parity_program_latency_flush_busy_cycles=%0d", lat_max[KindFlushBusy]);
      $display("MEASURE parity_program_latency_close_cycles=%0d", lat_max[KindClose]);
      if (lat_count[KindFinalPage] == 0 || lat_count[KindFlush] == 0 || lat_count[KindClose] == 0
          || lat_count[KindFlushBusy] == 0) begin
        fail("a measured case did not run");
      end
      if (lat_max[KindFinalPage] > TargetCycles) begin
        fail($sformatf("final-page parity program took %0d cycles, target %0d",
                       lat_max[KindFinalPage], TargetCycles));
      end
      if (lat_max[KindClose] > TargetCycles) begin
        fail($sformatf("16 KiB close parity program took %0d cycles, target %0d",
                       lat_max[KindClose], TargetCycles));
      end
      if (flush_target && lat_max[KindFlush] > TargetCycles) begin
        fail($sformatf("flush parity program took %0d cycles, target %0d",
                       lat_max[KindFlush], TargetCycles));
      end
      if (flush_target && lat_max[KindFlushBusy] > TargetCycles) begin
        fail($sformatf("flush parity program against GC members took %0d cycles, target %0d",
                       lat_max[KindFlushBusy], TargetCycles));
      end
    end else if (mode == "rate") begin
      if (!$value$plusargs("rd_lat=%d", steady_rd_lat)) begin
        steady_rd_lat = 100;
        steady_wr_lat = 28;
      end
      random_knobs(1'b0);
      pages_min = 15;
      pages_max = 15;
      pad_pct = 0;
      sparse_pct = 0;
      flush_pct = 0;
      tight_pct = 0;
      $display("phase: full stripes on both streams");
      apply_reset(5);
      enable_unit();
      rate_units = 0;
      run_stripes(4, 4, 1000000);
      wait_idle();
      begin
        automatic real rate = real'(rate_units * UnitBeats * AxiStrbW) / real'(rate_last - rate_first);
        $display("%0d data units read and XORed in %0d cycles", rate_units, rate_last - rate_first);
        $display("MEASURE parity_xor_bytes_per_cycle=%.2f", rate);
        if (rate < RateTarget) begin
          fail($sformatf("XOR rate %.2f bytes a cycle, target %.2f", rate, RateTarget));
        end
      end
    end else if (mode == "final_hold") begin
      // Both streams send two-page stripes a page at a time, so their final pages meet at the
      // port. Every final page held there must be let in soon after the model has read what held
      // it, and every parity program must meet the target from its last data unit's acceptance.
      $display("phase: final pages of both streams at the XOR port");
      random_knobs(1'b0);
      pages_min = 2;
      pages_max = 2;
      pad_pct = 0;
      sparse_pct = 0;
      flush_pct = 0;
      tight_pct = 0;
      whole_pages = 1'b1;
      apply_reset(5);
      enable_unit();
      run_stripes(12, 12, 2000000);
      wait_idle();
      $display("%0d stripes, %0d final pages held, slowest release %0d cycles after the last read, slowest parity program %0d cycles",
               stripes_done, final_held, hold_release_worst, lat_max[KindRandom]);
      $display("MEASURE parity_final_hold_latency_cycles=%0d", lat_max[KindRandom]);
      if (final_held == 0) begin
        fail("no final page was held at the port");
      end
      if (hold_release_worst > HoldRelease) begin
        fail($sformatf("held final page let in %0d cycles after its last read, limit %0d",
                       hold_release_worst, HoldRelease));
      end
      if (lat_max[KindRandom] > TargetCycles) begin
        fail($sformatf("parity program took %0d cycles, target %0d", lat_max[KindRandom],
                       TargetCycles));
      end
    end else if (mode == "turn") begin
      // Streams that keep wanting a slot, slots held long after their parity programs, and a
      // borrower that always asks. Quarters must still be lent, in read turns.
      lending_on = 1'b1;
      recon_on = 1'b1;
      $display("phase: streams always waiting for slots, quarters asked for at once");
      random_knobs(1'b0);
      pages_min = 1;
      pages_max = 2;
      qtr_req_pct = 100;
      free_delay_min = 2000;
      free_delay_max = 4000;
      apply_reset(5);
      enable_unit();
      run_stripes(30, 30, 3000000);
      wait_idle();
      $display("%0d stripes, %0d lends, %0d of them in read turns, longest wait for a quarter %0d cycles",
               stripes_done, lends, turn_lends, qtr_wait_worst);
      if (turn_lends == 0) begin
        fail("no quarter was lent while a stream waited for a slot");
      end
      if (recon_checked == 0) begin
        fail("no reconstruction was checked");
      end
    end else if (mode == "turn_start") begin
      // Start the borrower and the streams in the same cycle after reset. No slot event has
      // happened yet, so no read turn may open before the first take, and a lend while the
      // streams wait fails in the read turn checks.
      recon_on = 1'b1;
      $display("phase: quarter requests and slot wants start together after reset");
      random_knobs(1'b0);
      pages_min = 1;
      pages_max = 2;
      qtr_req_pct = 100;
      free_delay_min = 200;
      free_delay_max = 400;
      apply_reset(5);
      enable_unit();
      lending_on = 1'b1;
      run_stripes(4, 4, 1000000);
      wait_idle();
      $display("%0d stripes, %0d lends, %0d of them in read turns", stripes_done, lends, turn_lends);
      if (lends == 0) begin
        fail("no quarter was lent");
      end
    end else begin
      if ($test$plusargs("errors")) begin
        r_err_per10k = 4;
        b_err_pct = 3;
        errors_possible = 1'b1;
      end
      lending_on = 1'b1;
      hold_on = 1'b1;
      recon_on = 1'b1;

      $display("phase 1: directed stripes, no backpressure");
      random_knobs(1'b0);
      pages_min = 1;
      pages_max = 1;
      apply_reset(5);
      enable_unit();
      run_stripes(2, 2, 200000);
      pages_min = 1;
      pages_max = 4;
      run_stripes(3, 3, 400000);
      wait_idle();
      $display("phase 1 done: %0d stripes, %0d units", stripes_done, xor_units);

      $display("phase 2: random stripes with backpressure on every port");
      random_knobs(1'b1);
      pages_max = 6;
      run_stripes(25, 25, 2000000);
      $display("phase 2 done: %0d stripes, %0d units, %0d lends, %0d of them in read turns",
               stripes_done, xor_units, lends, turn_lends);

      $display("phase 3: back-to-back members of one quarter with slow read bursts");
      tight_pct = 100;
      slow_permille = 150;
      run_stripes(15, 15, 2000000);
      tight_pct = 20;
      $display("phase 3 done: %0d stripes, %0d units", stripes_done, xor_units);

      $display("phase 4: reset in mid-traffic, then traffic again");
      stripes_left[0] = 6;
      stripes_left[1] = 6;
      repeat ($urandom_range(6000, 1500)) @(posedge clk);
      apply_reset($urandom_range(6, 1));
      stripes_left[0] = 0;
      stripes_left[1] = 0;
      cfg.enable = 1'b0;
      @(posedge clk);
      enable_unit();
      random_knobs(1'b1);
      run_stripes(15, 15, 2000000);
      wait_idle();
      $display("phase 4 done: %0d stripes, %0d units", stripes_done, xor_units);

      // A final data unit waits for the units of its own open quarters, so it overtakes only the
      // members of quarters that a pad of its page has closed
      $display("phase 5: slow member reads and a pad in each final page, so final units finish first");
      random_knobs(1'b0);
      member_extra_lat = 1000;
      tight_pct = 0;
      overtake_pct = 100;
      run_stripes(3, 3, 2000000);
      overtake_pct = 0;
      tight_pct = 20;
      member_extra_lat = 0;
      if (out_of_order_reads == 0) begin
        fail("no read finished ahead of an older one of its stream");
      end
      $display("phase 5 done: %0d stripes, %0d reads finished ahead of an older one", stripes_done,
               out_of_order_reads);

      $display("phase 6: flushes of long stripes with slow reads, so the retire rings fill");
      random_knobs(1'b1);
      begin
        automatic int unsigned saved_pad_pct = pad_pct;
        automatic int unsigned saved_sparse_pct = sparse_pct;
        long_flush = 1'b1;
        pages_min = 20;
        pages_max = 20;
        pad_pct = 0;
        sparse_pct = 0;
        tight_pct = 0;
        rd_lat_min = 150;
        rd_lat_max = 250;
        run_stripes(3, 3, 2000000);
        wait_idle();
        long_flush = 1'b0;
        pages_min = 1;
        pages_max = 6;
        pad_pct = saved_pad_pct;
        sparse_pct = saved_sparse_pct;
        tight_pct = 20;
      end
      if (ring_peak < RetireLimit) begin
        fail($sformatf("retire ring peaked at %0d requests, never full", ring_peak));
      end
      $display("phase 6 done: %0d stripes, retire ring peak %0d", stripes_done, ring_peak);

      if (errors_possible) begin
        $display("phase 7: errors while the log port is blocked, then one more");
        err_hold = 1'b1;
        r_err_per10k = 300;
        sparse_pct = 0;
        pad_pct = 0;
        flush_pct = 0;
        tight_pct = 0;
        run_stripes(1, 1, 400000);
        err_hold = 1'b0;
        repeat (50) @(posedge clk);
        run_stripes(1, 0, 400000);
        wait_idle();

        $display("phase 8: write responses that fail more often than not");
        begin
          automatic int unsigned unprot_before = unprot_seen;
          r_err_per10k = 0;
          b_err_pct = 60;
          run_stripes(8, 8, 800000);
          wait_idle();
          b_err_pct = 3;
          if (unprot_seen == unprot_before) begin
            fail("no stripe was reported unprotected after its write-throughs failed");
          end
        end
        $display("transfers: %0d given up, %0d passed after a retry, %0d stripes unprotected",
                 give_ups, retried_ok, unprot_seen);
        if (give_ups == 0 || retried_ok == 0 || unprot_seen == 0) begin
          fail("retries and give-ups were not both exercised");
        end
        if (err_marks == 0) begin
          fail("entries lost behind a blocked log port were not flagged");
        end
        $display("errors injected: %0d read bursts, %0d write responses, %0d logged",
                 r_err_bursts, b_errs, err_logged);
        if (r_err_bursts + b_errs != 0 && err_logged == 0) begin
          fail("AXI errors were not logged");
        end
        if (err_logged > r_err_bursts + b_errs) begin
          fail("more errors logged than injected");
        end
      end else if (err_logged != 0) begin
        fail("error logged without an injected error");
      end
      if (lends == 0) begin
        fail("no quarter was lent");
      end
      $display("reconstructions: %0d answered, %0d checked, %0d with errors", recon_done,
               recon_checked, recon_errors);
      if (recon_checked == 0) begin
        fail("no reconstruction was checked");
      end
      $display("retired pointers: %0d requests finished ahead of an older one, %0d of them reads",
               out_of_order_done, out_of_order_reads);
      if (out_of_order_reads == 0 || out_of_order_done == out_of_order_reads) begin
        fail("reads and pads did not both finish out of order, so the retire ring was not exercised");
      end
    end

    $display("stripes %0d opened, %0d programmed, %0d checked, %0d slot frees, %0d lends",
             stripes_opened, stripes_done, stripes_checked, frees_sent, lends);
    if (stripes_checked == 0) begin
      fail("no parity was checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
