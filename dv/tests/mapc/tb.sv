// Map cache unit testbench

module tb;

  import mdn_pkg::*;

  localparam int unsigned SetBits = $clog2(CacheLines / 4);
  localparam logic [AxiAddrW-1:0] L2pBase = 40'h12_3400_0000;
  localparam int unsigned RecMax = 1 << 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and run control
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  string mode;
  int unsigned seed;
  longint unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles without finishing", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic src_req_valid[NumMapSrcs];
  logic src_req_ready[NumMapSrcs];
  map_req_t src_req[NumMapSrcs];
  logic src_rsp_valid[NumMapSrcs];
  logic src_rsp_ready[NumMapSrcs];
  map_rsp_t src_rsp[NumMapSrcs];
  logic req_valid;
  logic req_ready;
  map_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  map_rsp_t rsp;
  logic vc_valid;
  logic vc_ready;
  vc_change_t vc;
  logic clean;
  logic clean_busy;
  logic clean_pass_req;
  logic clean_pass_start;
  logic clean_pass_end;
  logic ar_valid;
  logic ar_ready;
  axi_req_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic aw_valid;
  logic aw_ready;
  axi_req_t aw;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic evt_lookup;
  logic evt_miss;
  logic err_valid;
  logic err_ready;
  err_entry_t err;

  mdn_mapc_pkg::map_copy_t copy;
  mdn_mapc_pkg::map_ask_t ask;

  mdn_map_arb u_arb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .src_req_valid_i(src_req_valid),
      .src_req_ready_o(src_req_ready),
      .src_req_i      (src_req),
      .src_rsp_valid_o(src_rsp_valid),
      .src_rsp_ready_i(src_rsp_ready),
      .src_rsp_o      (src_rsp),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .rsp_valid_i    (rsp_valid),
      .rsp_ready_o    (rsp_ready),
      .rsp_i          (rsp),
      .copy_i         (copy),
      .ask_o          (ask)
  );

  // Pending-program lookups. With +pend_pct=N a lookup is answered pending N times in a hundred,
  // which holds write-backs back without a bound. With +prog_time=N the tests that name new
  // pages give each page a program that reports within N cycles of the page's first use, and a
  // lookup is answered pending until then. Otherwise every page has reported.
  logic pend_req_valid;
  page_addr_t pend_req;
  logic pend_rsp_valid;
  logic pend_rsp_pending;
  int unsigned pend_pct;
  int unsigned prog_time;
  longint unsigned page_report[logic [29:0]];
  int unsigned page_count;
  int unsigned n_pend_hits;

  initial begin
    pend_pct = 0;
    prog_time = 0;
    void'($value$plusargs("pend_pct=%d", pend_pct));
    void'($value$plusargs("prog_time=%d", prog_time));
  end

  function automatic logic page_pending(logic [29:0] page);
    return page_report.exists(page) && page_report[page] > cycle;
  endfunction

  // Name a page not used before, of a die of the build, whose program has just been accepted
  function automatic logic [31:0] fresh_entry();
    l2p_entry_t entry;
    logic [29:0] page;
    page_count++;
    entry = '0;
    entry.die = DieW'(page_count % NumDies);
    entry.block = BlockW'((page_count / NumDies) >> PageW);
    entry.page = PageW'(page_count / NumDies);
    entry.sector = SectorW'($urandom % 4);
    page = {entry.die, entry.block, entry.page};
    page_report[page] = cycle + prog_time / 2 + longint'($urandom % (prog_time / 2 + 1));
    return entry;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_rsp_valid <= 1'b0;
      pend_rsp_pending <= 1'b0;
    end else begin
      pend_rsp_valid <= pend_req_valid;
      pend_rsp_pending <= pend_req_valid && (($urandom_range(99) < pend_pct) ||
                                             page_pending(pend_req));
      if (pend_req_valid && page_pending(pend_req)) begin
        n_pend_hits++;
      end
    end
  end

  mdn_mapc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req),
      .copy_o      (copy),
      .ask_i       (ask),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp),
      .vc_valid_o  (vc_valid),
      .vc_ready_i  (vc_ready),
      .vc_o        (vc),
      .clean_i     (clean),
      .clean_busy_o(clean_busy),
      .clean_pass_req_i(clean_pass_req),
      .clean_pass_start_o(clean_pass_start),
      .clean_pass_end_o(clean_pass_end),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready),
      .ar_o        (ar),
      .r_valid_i   (r_valid),
      .r_ready_o   (r_ready),
      .r_i         (r),
      .aw_valid_o  (aw_valid),
      .aw_ready_i  (aw_ready),
      .aw_o        (aw),
      .w_valid_o   (w_valid),
      .w_ready_i   (w_ready),
      .w_o         (w),
      .b_valid_i   (b_valid),
      .b_ready_o   (b_ready),
      .b_i         (b),
      .pend_req_valid_o(pend_req_valid),
      .pend_req_ready_i(1'b1),
      .pend_req_o(pend_req),
      .pend_rsp_valid_i(pend_rsp_valid),
      .pend_rsp_pending_i(pend_rsp_pending),
      .pend_rsp_program_i(pend_rsp_pending),
      .evt_lookup_o(evt_lookup),
      .evt_miss_o  (evt_miss),
      .err_valid_o (err_valid),
      .err_ready_i (err_ready),
      .err_o       (err)
  );

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned wlat_min;
  int unsigned wlat_max;
  int unsigned rd_err_pct;
  int unsigned wr_err_pct;
  int unsigned bp_pct;
  int unsigned src_idle_pct;
  logic src_enable[NumMapSrcs];
  logic traffic_on;
  int unsigned hot_sets;
  int unsigned hot_tags;
  int unsigned far_pct;

  function automatic logic chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [AxiUidW-1:0] id;
    longint unsigned    line;
    logic [255:0]       data;
    longint unsigned    due;
    logic               error;
    logic               err_beat;
  } rd_job_t;

  typedef struct {
    longint unsigned line;
    logic [255:0]    data;
    longint unsigned due;
    logic            error;
  } wr_job_t;

  logic [255:0] mem[longint unsigned];
  int unsigned wr_pending[longint unsigned];
  int unsigned rd_pending[longint unsigned];
  int unsigned err_reads[longint unsigned];
  logic retry_due[longint unsigned];
  int unsigned line_reads[longint unsigned];
  int unsigned line_writes[longint unsigned];
  int unsigned err_lines[longint unsigned];
  logic force_err[longint unsigned];
  logic force_werr[longint unsigned];
  int unsigned slow_read[longint unsigned];
  longint unsigned fill_seen[longint unsigned];
  rd_job_t rd_jobs[$];
  wr_job_t wr_jobs[$];
  logic [AxiAddrW-1:0] aw_queue[$];
  logic [127:0] w_beats[$];
  logic rd_sending;
  rd_job_t rd_cur;
  logic rd_beat;
  logic [15:0] id_busy;
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_rd_err;
  int unsigned n_wr_err;

  // Initial L2P content: a spread of mapped values with some unmapped ones
  function automatic logic [31:0] init_entry(longint unsigned lba);
    logic [31:0] value;
    value = 32'(lba) * 32'h9E37_79B1 ^ 32'h5A5A_0000;
    if (lba % 7 == 3) begin
      value = L2pUnmapped;
    end
    return value;
  endfunction

  function automatic logic [255:0] dram_line(longint unsigned line);
    logic [255:0] data;
    if (mem.exists(line)) begin
      return mem[line];
    end
    for (int entry = 0; entry < 8; entry++) begin
      data[entry*32+:32] = init_entry(line * 8 + longint'(entry));
    end
    return data;
  endfunction

  function automatic logic [31:0] dram_entry(longint unsigned lba);
    logic [255:0] data;
    data = dram_line(lba / 8);
    return data[(lba%8)*32+:32];
  endfunction

  function automatic longint unsigned addr_line(logic [AxiAddrW-1:0] addr);
    return longint'(addr - L2pBase) >> 5;
  endfunction

  // Read channel: jobs finish out of order across IDs, bursts never interleave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_jobs.delete();
      retry_due.delete();
      rd_pending.delete();
      rd_sending <= 1'b0;
      r_valid <= 1'b0;
      r <= '0;
      ar_ready <= 1'b0;
      id_busy = '0;
    end else begin
      if (ar_valid && ar_ready) begin
        rd_job_t job;
        if (ar.len != 8'd1 || ar.addr[4:0] != '0 || ar.addr < L2pBase) begin
          $error("bad read burst addr=%h len=%0d", ar.addr, ar.len);
          errors++;
        end
        job.id   = ar.id;
        job.line = addr_line(ar.addr);
        if (id_busy[ar.id]) begin
          $error("read id %0d reused while busy", ar.id);
          errors++;
        end
        if (wr_pending.exists(job.line) && wr_pending[job.line] != 0) begin
          $error("read of line %0h overtakes its write", job.line);
          errors++;
        end
        if (rd_pending.exists(job.line) && rd_pending[job.line] != 0) begin
          $error("second read of line %0h while one is in flight", job.line);
          errors++;
        end
        rd_pending[job.line] = 1;
        id_busy[ar.id] = 1'b1;
        job.data = dram_line(job.line);
        // The first beat is taken lat clock edges after the address
        job.due = cycle + lat_min - 1
                + ((lat_max > lat_min) ? longint'($urandom % (lat_max - lat_min + 1)) : 0);
        // A line given its own latency keeps it for one read
        if (slow_read.exists(job.line)) begin
          job.due = cycle + slow_read[job.line] - 1;
          slow_read.delete(job.line);
        end
        job.error = chance(rd_err_pct) || (force_err.exists(job.line) && force_err[job.line]);
        if (force_err.exists(job.line)) begin
          force_err.delete(job.line);
        end
        job.err_beat = $urandom % 2;
        if (job.error) begin
          job.data = {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
        end
        rd_jobs.push_back(job);
        n_reads++;
      end
      ar_ready <= !chance(bp_pct);

      if (r_valid && r_ready) begin
        if (!rd_beat) begin
          rd_beat = 1'b1;
          r_valid <= !chance(bp_pct);
          r.data  <= rd_cur.data[255:128];
          r.resp  <= (rd_cur.error && rd_cur.err_beat) ? AxiRespSlvErr : AxiRespOkay;
          r.last  <= 1'b1;
        end else begin
          rd_sending <= 1'b0;
          r_valid <= 1'b0;
          rd_pending[rd_cur.line] = 0;
          id_busy[rd_cur.id] = 1'b0;
          if (!line_reads.exists(rd_cur.line)) begin
            line_reads[rd_cur.line] = 0;
          end
          line_reads[rd_cur.line]++;
          retry_due[rd_cur.line] = rd_cur.error;
          fill_seen[rd_cur.line] = cycle;
          if (rd_cur.error) begin
            if (!err_reads.exists(rd_cur.line)) begin
              err_reads[rd_cur.line] = 0;
            end
            err_reads[rd_cur.line]++;
            err_lines[rd_cur.line] = 1;
            n_rd_err++;
          end
        end
      end else if (rd_sending && !r_valid) begin
        r_valid <= !chance(bp_pct);
      end else if (!rd_sending) begin
        int pick;
        int count;
        pick  = -1;
        count = 0;
        foreach (rd_jobs[job_idx]) begin
          if (rd_jobs[job_idx].due <= cycle) begin
            count++;
            if ($urandom % count == 0) begin
              pick = job_idx;
            end
          end
        end
        if (pick >= 0) begin
          rd_cur = rd_jobs[pick];
          rd_jobs.delete(pick);
          rd_sending <= 1'b1;
          rd_beat = 1'b0;
          r_valid <= 1'b1;
          r.id <= rd_cur.id;
          r.data <= rd_cur.data[127:0];
          r.resp <= (rd_cur.error && !rd_cur.err_beat) ? AxiRespDecErr : AxiRespOkay;
          r.last <= 1'b0;
        end
      end
    end
  end

  // Write channels: one ID, so responses in order; the write lands with its response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_jobs.delete();
      wr_pending.delete();
      aw_queue.delete();
      w_beats.delete();
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      b_valid <= 1'b0;
      b <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        if (aw.len != 8'd1 || aw.addr[4:0] != '0 || aw.addr < L2pBase || aw.id != '0) begin
          $error("bad write burst addr=%h len=%0d id=%0d", aw.addr, aw.len, aw.id);
          errors++;
        end
        aw_queue.push_back(aw.addr);
      end
      if (w_valid && w_ready) begin
        if (w.strb != '1 || w.last != (w_beats.size() % 2 == 1)) begin
          $error("bad write beat strb=%h last=%0d", w.strb, w.last);
          errors++;
        end
        w_beats.push_back(w.data);
      end
      if (aw_queue.size() > 0 && w_beats.size() >= 2) begin
        wr_job_t job;
        job.line = addr_line(aw_queue.pop_front());
        job.data[127:0] = w_beats.pop_front();
        job.data[255:128] = w_beats.pop_front();
        job.due = cycle + wlat_min
                + ((wlat_max > wlat_min) ? longint'($urandom % (wlat_max - wlat_min + 1)) : 0);
        job.error = chance(wr_err_pct) || (force_werr.exists(job.line) && force_werr[job.line]);
        if (force_werr.exists(job.line)) begin
          force_werr.delete(job.line);
        end
        if (wr_pending.exists(job.line) && wr_pending[job.line] != 0) begin
          $error("two writes of line %0h outstanding", job.line);
          errors++;
        end
        wr_pending[job.line] = 1;
        // No burst may carry a page whose program has not reported
        for (int entry = 0; entry < 8; entry++) begin
          l2p_entry_t word;
          word = l2p_entry_t'(job.data[entry*32+:32]);
          if (word != L2pUnmapped && word != L2pLost && 32'(word.die) < NumDies &&
              page_pending({word.die, word.block, word.page})) begin
            $error("write of line %0h carries page %h, whose program has not reported", job.line,
                   {word.die, word.block, word.page});
            errors++;
          end
        end
        wr_jobs.push_back(job);
        n_writes++;
        line_writes[job.line] = line_writes.exists(job.line) ? line_writes[job.line] + 1 : 1;
      end
      aw_ready <= !chance(bp_pct);
      w_ready  <= !chance(bp_pct);

      if (b_valid && b_ready) begin
        wr_job_t job;
        job = wr_jobs.pop_front();
        wr_pending[job.line] = 0;
        if (!job.error) begin
          mem[job.line] = job.data;
        end else begin
          err_lines[job.line] = 1;
          n_wr_err++;
        end
        b_valid <= 1'b0;
      end else if (!b_valid && wr_jobs.size() > 0 && wr_jobs[0].due <= cycle && !chance(
              bp_pct
          )) begin
        b_valid <= 1'b1;
        b.id <= '0;
        b.resp <= wr_jobs[0].error ? AxiRespSlvErr : AxiRespOkay;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flat L2P reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    map_src_e        src;
    logic [23:0]     ctx;
    map_op_e         op;
    longint unsigned lba;
    logic [31:0]     new_entry;
    logic [31:0]     expect_entry;
    logic            has_rsp;
    map_rsp_t        rsp;
  } rec_t;

  logic [31:0] ref_map[longint unsigned];
  logic [31:0] acc_map[longint unsigned];
  rec_t pending[$];
  int unsigned vc_expected[longint unsigned];
  int unsigned vc_seen[longint unsigned];
  int unsigned n_accepted;
  int unsigned n_rsp;
  int unsigned n_err_rsp;
  int unsigned n_applied;
  int unsigned n_vc;
  int unsigned n_err_log;
  int unsigned n_lookup_evt;
  int unsigned n_lost;
  logic [21:0] sent_count[NumMapSrcs];
  logic [21:0] accept_count[NumMapSrcs];

  function automatic logic [31:0] model_get(longint unsigned lba);
    if (ref_map.exists(lba)) begin
      return ref_map[lba];
    end
    return dram_entry(lba);
  endfunction

  // Reduce an update to the valid-count change that the map cache sends
  function automatic vc_change_t change_of(logic [31:0] old_entry, logic [31:0] new_entry);
    vc_change_t change;
    l2p_entry_t old_fields;
    l2p_entry_t new_fields;

    // Cast through variables, because Verilator takes no field select on a cast
    old_fields = l2p_entry_t'(old_entry);
    new_fields = l2p_entry_t'(new_entry);
    change.old_mapped = (old_entry != L2pUnmapped) && (old_entry != L2pLost);
    change.old_sb = old_fields.block;
    change.new_mapped = (new_entry != L2pUnmapped) && (new_entry != L2pLost);
    change.new_sb = new_fields.block;
    return change;
  endfunction

  function automatic void vc_expect(logic [63:0] key);
    if (vc_seen.exists(key) && vc_seen[key] > 0) begin
      vc_seen[key]--;
    end else begin
      if (!vc_expected.exists(key)) begin
        vc_expected[key] = 0;
      end
      vc_expected[key]++;
    end
  endfunction

  function automatic void vc_observe(logic [63:0] key);
    if (vc_expected.exists(key) && vc_expected[key] > 0) begin
      vc_expected[key]--;
    end else begin
      if (!vc_seen.exists(key)) begin
        vc_seen[key] = 0;
      end
      vc_seen[key]++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clean passes asked for as erases do
  // ---------------------------------------------------------------------------

  // An ask keeps the model as it was then. When the first pass that started after the ask has
  // ended, every entry in DRAM must hold that value or one the entry took after the ask.
  typedef struct {
    int unsigned     id;
    longint unsigned ask_cycle;
    longint unsigned first_seq;
    longint unsigned first_grant;
    logic            granted;
    logic            started;
    longint unsigned start_cycle;
  } pass_ask_t;

  typedef struct {
    longint unsigned seq;
    longint unsigned lba;
    logic [31:0]     value;
  } update_note_t;

  int unsigned pass_gap;
  int unsigned pass_bound;
  pass_ask_t pass_asks[$];
  logic [31:0] pass_snaps[int unsigned][longint unsigned];
  int unsigned pass_ask_id;
  update_note_t update_log[$];
  longint unsigned update_seq;
  update_note_t grant_log[$];
  longint unsigned grant_seq;
  int unsigned n_pass_checks;
  int unsigned n_pass_granted;
  int unsigned n_pass_entries;
  longint unsigned pass_started_at;
  longint unsigned pass_longest;
  longint unsigned pass_wait_longest;
  longint unsigned pass_ended_at;
  logic pass_running;

  function automatic void note_update(longint unsigned lba, logic [31:0] value);
    update_note_t note;
    update_seq++;
    if (pass_asks.size() == 0) begin
      return;
    end
    note.seq = update_seq;
    note.lba = lba;
    note.value = value;
    update_log.push_back(note);
  endfunction

  // The model in arbiter grant order, which is the order in which the map cache applies the
  // requests of a line
  function automatic logic [31:0] granted_get(longint unsigned lba);
    if (acc_map.exists(lba)) begin
      return acc_map[lba];
    end
    return model_get(lba);
  endfunction

  function automatic void note_grant(map_req_t granted);
    update_note_t note;
    longint unsigned lba;
    lba = longint'(granted.lba);
    if (granted.op == MAP_LOOKUP ||
        (granted.op == MAP_COND_UPDATE && granted_get(lba) != granted.expect_entry)) begin
      return;
    end
    acc_map[lba] = granted.new_entry;
    grant_seq++;
    if (pass_asks.size() == 0) begin
      return;
    end
    note.seq = grant_seq;
    note.lba = lba;
    note.value = granted.new_entry;
    grant_log.push_back(note);
  endfunction

  function automatic void check_pass(pass_ask_t ask);
    logic [31:0] later[longint unsigned][$];
    int mismatches;
    if (ask.granted) begin
      foreach (grant_log[idx]) begin
        if (grant_log[idx].seq > ask.first_grant) begin
          later[grant_log[idx].lba].push_back(grant_log[idx].value);
        end
      end
    end else begin
      foreach (update_log[idx]) begin
        if (update_log[idx].seq > ask.first_seq) begin
          later[update_log[idx].lba].push_back(update_log[idx].value);
        end
      end
    end
    mismatches = 0;
    foreach (pass_snaps[ask.id][lba]) begin
      logic [31:0] stored;
      logic found;
      stored = dram_entry(lba);
      found = (stored == pass_snaps[ask.id][lba]);
      if (!found && later.exists(lba)) begin
        foreach (later[lba][idx]) begin
          found = found || (stored == later[lba][idx]);
        end
      end
      if (!found) begin
        if (mismatches < 10) begin
          $error("clean pass of cycle %0d asked at %0d: DRAM lba %0h holds %h, expected %h (%0s)",
                 ask.start_cycle, ask.ask_cycle, lba, stored, pass_snaps[ask.id][lba],
                 ask.granted ? "granted before the ask" : "answered before the ask");
        end
        mismatches++;
      end
      n_pass_entries++;
    end
    errors += mismatches;
    n_pass_checks++;
    n_pass_granted += int'(ask.granted);
    pass_snaps.delete(ask.id);
  endfunction

  // Keep the model as it is now and ask for a pass. An ask made while a pass runs, or while no
  // other ask waits for a pass to start, is served by a pass that first applies every update
  // granted before it, so it keeps the model in grant order. One made while another waits may
  // share a pass that began that wait before it, so it keeps the answered values.
  function automatic void ask_pass();
    pass_ask_t ask;
    logic waiting;
    waiting = clean || (clean_busy && !pass_running);
    foreach (pass_asks[idx]) begin
      waiting = waiting || !pass_asks[idx].started;
    end
    pass_ask_id++;
    ask.id = pass_ask_id;
    ask.ask_cycle = cycle;
    ask.first_seq = update_seq;
    ask.first_grant = grant_seq;
    ask.granted = pass_running || !waiting;
    ask.started = 1'b0;
    ask.start_cycle = 0;
    foreach (ref_map[lba]) begin
      pass_snaps[ask.id][lba] = ref_map[lba];
    end
    if (ask.granted) begin
      foreach (acc_map[lba]) begin
        pass_snaps[ask.id][lba] = acc_map[lba];
      end
    end
    pass_asks.push_back(ask);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_asks.delete();
      pass_snaps.delete();
      update_log.delete();
      grant_log.delete();
      clean_pass_req <= 1'b0;
      pass_running = 1'b0;
    end else begin
      if (clean_pass_end) begin
        if (!pass_running) begin
          $error("clean pass ended without a start");
          errors++;
        end
        pass_running = 1'b0;
        pass_ended_at = cycle;
        if (cycle - pass_started_at > pass_longest) begin
          pass_longest = cycle - pass_started_at;
        end
        if (pass_bound != 0 && cycle - pass_started_at > pass_bound) begin
          $error("clean pass took %0d cycles, over its bound of %0d", cycle - pass_started_at,
                 pass_bound);
          errors++;
        end
        while (pass_asks.size() > 0 && pass_asks[0].started) begin
          check_pass(pass_asks.pop_front());
        end
        if (pass_asks.size() == 0) begin
          update_log.delete();
          grant_log.delete();
        end
      end
      if (clean_pass_start) begin
        if (pass_running || (!clean_pass_req && !clean_busy)) begin
          $error("clean pass started while one runs, or unasked");
          errors++;
        end
        pass_running = 1'b1;
        pass_started_at = cycle;
        foreach (pass_asks[idx]) begin
          if (!pass_asks[idx].started) begin
            pass_asks[idx].started = 1'b1;
            pass_asks[idx].start_cycle = cycle;
            if (cycle - pass_asks[idx].ask_cycle > pass_wait_longest &&
                pass_asks[idx].ask_cycle >= pass_ended_at) begin
              pass_wait_longest = cycle - pass_asks[idx].ask_cycle;
            end else if (cycle - pass_ended_at > pass_wait_longest &&
                         pass_asks[idx].ask_cycle < pass_ended_at) begin
              pass_wait_longest = cycle - pass_ended_at;
            end
          end
        end
      end
      if (pass_gap != 0 && ($urandom % pass_gap) == 0 && pass_asks.size() < 4) begin
        ask_pass();
      end
      clean_pass_req <= 1'b0;
      foreach (pass_asks[idx]) begin
        if (!pass_asks[idx].started) begin
          clean_pass_req <= 1'b1;
        end
      end
    end
  end

  // Check one request against the model in acceptance order of its line
  function automatic void evaluate(rec_t rec);
    logic [31:0] current;
    logic applied;
    longint unsigned line;
    line = rec.lba / 8;
    if (rec.rsp.op != rec.op || rec.rsp.src != rec.src) begin
      $error("response op/src mismatch ctx=%h", rec.ctx);
      errors++;
    end
    // A failed line read is read again, so no answer carries the error
    if (rec.rsp.error) begin
      n_err_rsp++;
      $error("error answer for lba %0h; the line read should have been retried", rec.lba);
      errors++;
      return;
    end
    current = model_get(rec.lba);
    applied = (rec.op == MAP_UPDATE) || (rec.op == MAP_COND_UPDATE && current == rec.expect_entry);
    if (rec.rsp.old_entry != current || rec.rsp.applied != applied) begin
      $error("lba %0h op %0d: old %h applied %0d, expected old %h applied %0d", rec.lba, rec.op,
             rec.rsp.old_entry, rec.rsp.applied, current, applied);
      errors++;
    end
    if (applied) begin
      n_applied++;
      note_update(rec.lba, rec.new_entry);
      ref_map[rec.lba] = rec.new_entry;
      if (current != rec.new_entry) begin
        vc_expect(64'(change_of(current, rec.new_entry)));
      end
    end
  endfunction

  // Retire answered requests whose line has no older request waiting
  function automatic void drain_pending();
    logic blocked[longint unsigned];
    int   idx;
    idx = 0;
    while (idx < pending.size()) begin
      longint unsigned line;
      line = pending[idx].lba / 8;
      if (pending[idx].has_rsp && !blocked.exists(line)) begin
        evaluate(pending[idx]);
        pending.delete(idx);
      end else begin
        blocked[line] = 1'b1;
        idx++;
      end
    end
  endfunction

  function automatic void model_reset();
    n_lost += pending.size();
    pending.delete();
    ref_map.delete();
    acc_map.delete();
    vc_expected.delete();
    vc_seen.delete();
  endfunction

  // Monitors at the map cache ports
  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        rec_t rec;
        int   src_idx;
        src_idx = int'(req.ctx[23:22]);
        if (req.src != map_src_e'(src_idx)) begin
          $error("arbiter left src %0d on a request of port %0d", req.src, src_idx);
          errors++;
        end
        if (req.ctx[21:0] != accept_count[src_idx]) begin
          $error("port %0d requests out of order: %0d after %0d", src_idx, req.ctx[21:0],
                 accept_count[src_idx]);
          errors++;
        end
        accept_count[src_idx] = req.ctx[21:0] + 1;
        rec.src = req.src;
        rec.ctx = req.ctx;
        rec.op = req.op;
        rec.lba = longint'(req.lba);
        rec.new_entry = req.new_entry;
        rec.expect_entry = req.expect_entry;
        rec.has_rsp = 1'b0;
        rec.rsp = '0;
        pending.push_back(rec);
        n_accepted++;
      end
      if (rsp_valid && rsp_ready) begin
        logic found;
        found = 1'b0;
        foreach (pending[idx]) begin
          if (!found && pending[idx].ctx == rsp.ctx && !pending[idx].has_rsp) begin
            pending[idx].has_rsp = 1'b1;
            pending[idx].rsp = rsp;
            found = 1'b1;
          end
        end
        if (!found) begin
          $error("response for unknown ctx %h", rsp.ctx);
          errors++;
        end
        n_rsp++;
        drain_pending();
        if (n_rsp % 2000 == 0) begin
          $display("[%0d] %0d responses, %0d errors flagged, %0d applied, %0d reads, %0d writes",
                   cycle, n_rsp, n_err_rsp, n_applied, n_reads, n_writes);
        end
      end
      if (vc_valid && vc_ready) begin
        vc_observe(64'(vc));
        n_vc++;
      end
      if (err_valid && err_ready) begin
        longint unsigned line;
        line = longint'(err.info[28:0]);
        if (err.src != ERR_SRC_MAPC || err.code != ERR_AXI || !err_lines.exists(line)) begin
          $error("unexpected error log entry src %0d code %0d info %h", err.src, err.code,
                 err.info);
          errors++;
        end
        n_err_log++;
      end
      if (evt_lookup) begin
        n_lookup_evt++;
      end
      for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
        if (src_rsp_valid[src_idx] != (rsp_valid && rsp.src == map_src_e'(src_idx))) begin
          $error("response routed to the wrong port %0d", src_idx);
          errors++;
        end
      end
    end else begin
      // Work in flight is lost; the model restarts from the DRAM image
      model_reset();
      for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
        accept_count[src_idx] = sent_count[src_idx];
        if (src_req_valid[src_idx] && src_req_ready[src_idx]) begin
          $error("request accepted in reset");
          errors++;
        end
      end
    end
  end

  // Corner cases reached, read from the design for the report only
  int unsigned hits_park;
  int unsigned hits_merge;
  int unsigned hits_wb_serve;
  int unsigned hits_dirty_victim;
  int unsigned hits_wb_reuse;
  int unsigned hits_drain;
  int unsigned hits_lock;
  int unsigned hits_wb_merge;
  int unsigned hits_copy;

  always @(posedge clk) begin
    if (rst_n) begin
      hits_park += int'(u_dut.s2_park);
      hits_merge += int'(u_dut.s2_merge);
      hits_wb_serve += int'(u_dut.s2_need_mshr && u_dut.s2_wb_hit);
      hits_dirty_victim += int'(u_dut.s2_act == 3'd2 && u_dut.s2_dirty_vec[u_dut.s2_victim]);
      hits_wb_reuse += int'(u_dut.wb_push && u_dut.s4_q.wb_reuse);
      hits_drain += int'(u_dut.rd_error);
      hits_lock += int'(u_dut.s2_act == 3'd2 && u_dut.u_tag.lock_vec != '0);
      hits_wb_merge += int'(u_dut.u_wb.push_valid_i && u_dut.u_wb.push_merge);
      hits_copy += int'(u_dut.wb_push && (u_dut.s4_q.kind == 2'd0 || u_dut.s4_q.kind == 2'd1));
    end
  end

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------

  typedef struct {
    map_op_e         op;
    longint unsigned lba;
    logic [31:0]     new_entry;
    logic [31:0]     expect_entry;
    logic            expect_current;
    logic            fresh;
  } script_t;

  script_t script[NumMapSrcs][$];

  function automatic longint unsigned pick_lba();
    longint unsigned set;
    longint unsigned tag;
    if (chance(far_pct)) begin
      return longint'($urandom);
    end
    set = longint'($urandom % hot_sets) * 5 % (CacheLines / 4);
    tag = longint'($urandom % hot_tags) * 37 + 1;
    return (tag << (3 + SetBits)) | (set << 3) | longint'($urandom % 8);
  endfunction

  function automatic logic [31:0] pick_value();
    int unsigned roll;
    roll = $urandom % 100;
    if (roll < 10) begin
      return L2pUnmapped;
    end else if (roll < 13) begin
      return L2pLost;
    end
    return $urandom;
  endfunction

  function automatic map_req_t make_req(int src_idx, script_t item);
    map_req_t value;
    value.op = item.op;
    value.src = map_src_e'($urandom % 4);
    value.ctx = {2'(src_idx), sent_count[src_idx]};
    value.lba = 32'(item.lba);
    value.new_entry = item.fresh ? fresh_entry() : item.new_entry;
    value.expect_entry = item.expect_current ? model_get(item.lba) : item.expect_entry;
    return value;
  endfunction

  function automatic script_t random_item(logic lookups_only);
    script_t item;
    int unsigned roll;
    roll = $urandom % 100;
    item.op = lookups_only ? MAP_LOOKUP : (roll < 45) ? MAP_LOOKUP : (roll < 80) ? MAP_UPDATE :
        MAP_COND_UPDATE;
    item.lba = pick_lba();
    item.new_entry = pick_value();
    item.expect_entry = pick_value();
    item.expect_current = chance(60);
    item.fresh = (item.op != MAP_LOOKUP) && chance(fresh_pct);
    return item;
  endfunction

  logic lookups_only;
  int unsigned fresh_pct;
  logic vc_hold;
  logic err_hold;

  // A request held up by reset stays up, so the reset check sees it
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
        src_rsp_ready[src_idx] <= 1'b0;
        src_req_valid[src_idx] <= (src_req_valid[src_idx] === 1'b1);
        if (src_req_valid[src_idx] !== 1'b1) begin
          src_req[src_idx] <= '0;
        end
      end
      vc_ready  <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
        logic busy;
        busy = src_req_valid[src_idx] && !src_req_ready[src_idx];
        if (src_req_valid[src_idx] && src_req_ready[src_idx]) begin
          sent_count[src_idx] = sent_count[src_idx] + 1;
          note_grant(src_req[src_idx]);
        end
        if (!busy) begin
          if (script[src_idx].size() > 0) begin
            src_req_valid[src_idx] <= 1'b1;
            src_req[src_idx] <= make_req(src_idx, script[src_idx].pop_front());
          end else if (traffic_on && src_enable[src_idx] && !chance(src_idle_pct)) begin
            src_req_valid[src_idx] <= 1'b1;
            src_req[src_idx] <= make_req(src_idx, random_item(lookups_only));
          end else begin
            src_req_valid[src_idx] <= 1'b0;
          end
        end
        src_rsp_ready[src_idx] <= !chance(bp_pct);
      end
      vc_ready  <= !vc_hold && !chance(bp_pct);
      err_ready <= !err_hold && !chance(bp_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic logic requesters_idle();
    for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
      if (src_req_valid[src_idx] || script[src_idx].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Stop traffic and wait until every request has its answer
  task automatic quiesce(string what);
    int quiet;
    traffic_on = 1'b0;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (requesters_idle() && pending.size() == 0 && !vc_valid && !rsp_valid && !req_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    foreach (vc_expected[key]) begin
      if (vc_expected[key] != 0) begin
        $error("%s: valid-count change %h never sent", what, key);
        errors++;
      end
    end
    foreach (vc_seen[key]) begin
      if (vc_seen[key] != 0) begin
        $error("%s: unexpected valid-count change %h", what, key);
        errors++;
      end
    end
    vc_expected.delete();
    vc_seen.delete();
    $display("[%0d] %s: quiet after %0d requests (%0d responses, %0d error responses)", cycle,
             what, n_accepted, n_rsp, n_err_rsp);
  endtask

  // Write back everything and compare the DRAM image with the model
  task automatic clean_and_check(string what);
    int mismatches;
    quiesce(what);
    @(posedge clk);
    clean <= 1'b1;
    @(posedge clk);
    clean <= 1'b0;
    @(posedge clk);
    if (!clean_busy) begin
      $error("%s: clean_busy did not rise", what);
      errors++;
    end
    while (clean_busy) begin
      @(posedge clk);
    end
    if (wr_jobs.size() != 0) begin
      $error("%s: clean finished with %0d writes unanswered", what, wr_jobs.size());
      errors++;
    end
    mismatches = 0;
    foreach (ref_map[lba]) begin
      if (dram_entry(lba) != ref_map[lba]) begin
        if (mismatches < 10) begin
          $error("%s: DRAM lba %0h holds %h, model %h", what, lba, dram_entry(lba), ref_map[lba]);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    $display("[%0d] %s: clean done, %0d model entries compared, %0d mismatches", cycle, what,
             ref_map.size(), mismatches);
  endtask

  task automatic pulse_reset(int length);
    rst_n <= 1'b0;
    wait_cycles(length);
    rst_n <= 1'b1;
  endtask

  task automatic send(int src_idx, map_op_e op, longint unsigned lba, logic [31:0] value,
                      logic [31:0] expect_value = '0, logic expect_current = 1'b0);
    script_t item;
    item.op = op;
    item.lba = lba;
    item.new_entry = value;
    item.expect_entry = expect_value;
    item.expect_current = expect_current;
    item.fresh = 1'b0;
    script[src_idx].push_back(item);
  endtask

  function automatic longint unsigned lba_of(longint unsigned tag, longint unsigned set,
                                             longint unsigned entry);
    return (tag << (3 + SetBits)) | ((set % (CacheLines / 4)) << 3) | entry;
  endfunction

  task automatic set_quiet_dram(int unsigned latency);
    lat_min = latency;
    lat_max = latency;
    wlat_min = latency;
    wlat_max = latency;
    rd_err_pct = 0;
    wr_err_pct = 0;
    bp_pct = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Counterexamples of the ordering protocol models
  // ---------------------------------------------------------------------------

  // Wait until DRAM has returned a read of the line
  task automatic wait_fill(longint unsigned line, longint unsigned after);
    while (!(fill_seen.exists(
        line
    ) && fill_seen[line] >= after)) begin
      @(posedge clk);
    end
  endtask

  task automatic run_protocol_cases();
    longint unsigned lba;
    longint unsigned start;

    $display("[%0d] directed T1: lookup right after the fill, update behind it", cycle);
    for (int delay = 0; delay < 8; delay++) begin
      set_quiet_dram(30);
      lba   = lba_of(300 + delay, 24, 0);
      start = cycle;
      send(0, MAP_UPDATE, lba, 32'h7100_0000 + delay);
      wait_fill(lba / 8, start);
      wait_cycles(delay);
      send(0, MAP_LOOKUP, lba, '0);
      send(0, MAP_UPDATE, lba, 32'h7180_0000 + delay);
      quiesce("T1");
    end

    $display("[%0d] directed T2: two fills in a full set while a list waits", cycle);
    set_quiet_dram(20);
    for (int tag = 0; tag < 4; tag++) begin
      send(0, MAP_LOOKUP, lba_of(310 + tag, 25, 0), '0);
    end
    quiesce("T2 warm-up");
    set_quiet_dram(50);
    send(0, MAP_LOOKUP, lba_of(315, 25, 0), '0);
    send(0, MAP_UPDATE, lba_of(315, 25, 1), 32'h7200_0001);
    send(0, MAP_UPDATE, lba_of(315, 25, 2), 32'h7200_0002);
    send(1, MAP_LOOKUP, lba_of(316, 25, 0), '0);
    send(1, MAP_UPDATE, lba_of(316, 25, 3), 32'h7200_0003);
    quiesce("T2");

    $display("[%0d] directed T3: back-to-back fills in one set", cycle);
    set_quiet_dram(40);
    send(0, MAP_LOOKUP, lba_of(320, 26, 0), '0);
    send(0, MAP_UPDATE, lba_of(321, 26, 0), 32'h7300_0001);
    send(1, MAP_LOOKUP, lba_of(320, 26, 1), '0);
    quiesce("T3");

    $display("[%0d] directed T4: request meets the last replay of its line", cycle);
    for (int delay = 0; delay < 10; delay++) begin
      set_quiet_dram(30);
      lba   = lba_of(330 + delay, 27, 1);
      start = cycle;
      send(0, MAP_UPDATE, lba, 32'h7400_0000 + delay);
      send(0, MAP_UPDATE, lba + 1, 32'h7440_0000 + delay);
      wait_fill(lba / 8, start);
      wait_cycles(delay);
      send(1, MAP_LOOKUP, lba, '0);
      send(1, MAP_LOOKUP, lba + 1, '0);
      quiesce("T4");
    end

    $display("[%0d] directed T5: consecutive misses with DRAM held", cycle);
    set_quiet_dram(300);
    for (int line = 0; line < 18; line++) begin
      send(0, MAP_LOOKUP, lba_of(350 + line, 28 + line, 2), '0);
    end
    quiesce("T5");

    $display("[%0d] directed T6: dirty victims with every write response held", cycle);
    set_quiet_dram(20);
    for (int tag = 0; tag < 4; tag++) begin
      send(0, MAP_UPDATE, lba_of(370 + tag, 29, 0), 32'h7600_0000 + tag);
    end
    quiesce("T6 warm-up");
    wlat_min = 600;
    wlat_max = 600;
    for (int tag = 4; tag < 8; tag++) begin
      send(0, MAP_LOOKUP, lba_of(370 + tag, 29, 0), '0);
    end
    send(1, MAP_LOOKUP, lba_of(370, 29, 0), '0);
    quiesce("T6");
    clean_and_check("T6");

    $display("[%0d] directed T7: line cleaned, updated and evicted while its write is held", cycle);
    set_quiet_dram(20);
    lba = lba_of(380, 30, 0);
    send(0, MAP_UPDATE, lba, 32'h7700_0001);
    quiesce("T7 first update");
    wlat_min = 400;
    wlat_max = 400;
    clean <= 1'b1;
    @(posedge clk);
    clean <= 1'b0;
    while (!(wr_pending.exists(
        lba / 8
    ) && wr_pending[lba/8] != 0)) begin
      @(posedge clk);
    end
    send(0, MAP_UPDATE, lba, 32'h7700_0002);
    for (int tag = 1; tag < 6; tag++) begin
      send(0, MAP_LOOKUP, lba_of(380 + tag, 30, 0), '0);
    end
    quiesce("T7 traffic");
    while (clean_busy) begin
      @(posedge clk);
    end
    clean_and_check("T7");

    $display("[%0d] directed T10: write error on an evicted line", cycle);
    set_quiet_dram(20);
    lba = lba_of(390, 31, 0);
    force_werr[lba/8] = 1'b1;
    send(0, MAP_UPDATE, lba, 32'h7a00_0001);
    for (int tag = 1; tag < 6; tag++) begin
      send(0, MAP_LOOKUP, lba_of(390 + tag, 31, 0), '0);
    end
    quiesce("T10 eviction");
    wait_cycles(100);
    send(1, MAP_LOOKUP, lba, '0);
    quiesce("T10");
    if (force_werr.exists(lba / 8)) begin
      $error("T10: the line was never written back");
      errors++;
    end
    clean_and_check("T10");
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic run_directed();
    longint unsigned lba;
    int unsigned err_base;

    set_quiet_dram(20);

    $display("[%0d] directed: miss then hit", cycle);
    lba = lba_of(3, 1, 2);
    send(0, MAP_LOOKUP, lba, '0);
    send(0, MAP_LOOKUP, lba, '0);
    quiesce("miss then hit");

    $display("[%0d] directed: back-to-back updates of one entry", cycle);
    lba = lba_of(4, 2, 5);
    send(0, MAP_UPDATE, lba, 32'h0101_0101);
    send(0, MAP_LOOKUP, lba, '0);
    send(0, MAP_UPDATE, lba, 32'h0202_0202);
    send(0, MAP_COND_UPDATE, lba, 32'h0303_0303, 32'h0202_0202);
    send(0, MAP_COND_UPDATE, lba, 32'h0404_0404, 32'h0202_0202);
    send(0, MAP_LOOKUP, lba, '0);
    wait_cycles(200);
    send(1, MAP_UPDATE, lba, 32'h0505_0505);
    send(1, MAP_COND_UPDATE, lba, 32'h0606_0606, 32'h0505_0505);
    send(2, MAP_LOOKUP, lba, '0);
    quiesce("one entry");

    $display("[%0d] directed: every entry of one line", cycle);
    for (int entry = 0; entry < 8; entry++) begin
      send(entry % 4, MAP_UPDATE, lba_of(5, 3, entry), 32'h1000_0000 + entry);
    end
    for (int entry = 0; entry < 8; entry++) begin
      send(0, MAP_LOOKUP, lba_of(5, 3, entry), '0);
    end
    quiesce("one line");

    $display("[%0d] directed: merged misses with a slow DRAM", cycle);
    set_quiet_dram(150);
    lba = lba_of(6, 4, 0);
    send(0, MAP_LOOKUP, lba, '0);
    send(1, MAP_UPDATE, lba, 32'h2000_0001);
    send(2, MAP_COND_UPDATE, lba, 32'h2000_0002, 32'h2000_0001);
    send(3, MAP_LOOKUP, lba + 1, '0);
    send(0, MAP_UPDATE, lba + 1, 32'h2000_0003);
    send(1, MAP_LOOKUP, lba, '0);
    quiesce("merged misses");

    $display("[%0d] directed: one set thrashed with dirty lines", cycle);
    set_quiet_dram(30);
    wlat_min = 200;
    wlat_max = 200;
    for (int tag = 0; tag < 9; tag++) begin
      send(tag % 4, MAP_UPDATE, lba_of(10 + tag, 6, tag % 8), 32'h3000_0000 + tag);
    end
    for (int tag = 0; tag < 9; tag++) begin
      send(0, MAP_LOOKUP, lba_of(10 + tag, 6, tag % 8), '0);
      send(1, MAP_UPDATE, lba_of(10 + tag, 6, (tag + 1) % 8), 32'h3100_0000 + tag);
    end
    quiesce("set thrash");
    set_quiet_dram(30);

    $display("[%0d] directed: ways held by replays", cycle);
    set_quiet_dram(100);
    for (int tag = 0; tag < 6; tag++) begin
      for (int copy = 0; copy < 3; copy++) begin
        send(copy, MAP_UPDATE, lba_of(30 + tag, 7, copy), 32'h4000_0000 + tag * 16 + copy);
      end
    end
    quiesce("ways held");

    $display("[%0d] directed: every way held by a line that still replays", cycle);
    set_quiet_dram(20);
    for (int tag = 0; tag < 8; tag++) begin
      send(0, MAP_LOOKUP, lba_of(140, 20 + tag, 0), '0);
    end
    quiesce("held ways warm-up");
    vc_hold = 1'b1;
    lat_min = 80;
    lat_max = 80;
    for (int tag = 0; tag < 6; tag++) begin
      send(0, MAP_LOOKUP, lba_of(150 + tag, 16, 1), '0);
      send(0, MAP_UPDATE, lba_of(150 + tag, 16, 1), 32'h4500_0000 + tag);
    end
    wait_cycles(30);
    for (int tag = 0; tag < 8; tag++) begin
      send(1, MAP_UPDATE, lba_of(140, 20 + tag, 0), 32'h4400_0000 + tag);
    end
    wait_cycles(400);
    vc_hold  = 1'b0;
    err_hold = 1'b0;
    quiesce("held ways");

    $display("[%0d] directed: all MSHRs busy", cycle);
    set_quiet_dram(120);
    for (int line = 0; line < 24; line++) begin
      send(line % 4, MAP_LOOKUP, lba_of(50 + line, line % 16, 1), '0);
    end
    quiesce("full MSHRs");

    $display("[%0d] directed: replay queue full", cycle);
    set_quiet_dram(300);
    for (int line = 0; line < 3; line++) begin
      send(0, MAP_LOOKUP, lba_of(90 + line, 8 + line, 0), '0);
    end
    for (int copy = 0; copy < 40; copy++) begin
      send(0, MAP_UPDATE, lba_of(90 + copy % 3, 8 + copy % 3, copy % 8), 32'h5000_0000 + copy);
    end
    quiesce("full replay queue");

    $display("[%0d] directed T8: write response while a miss matches the entry", cycle);
    for (int delay = 0; delay < 24; delay++) begin
      longint unsigned line;
      set_quiet_dram(8);
      wlat_min = 40;
      wlat_max = 40;
      lba = lba_of(160 + delay, 17 + delay % 4, 2);
      line = lba / 8;
      send(0, MAP_UPDATE, lba, 32'h5800_0000 + delay);
      for (int tag = 1; tag < 7; tag++) begin
        send(0, MAP_LOOKUP, lba_of(200 + delay * 8 + tag, 17 + delay % 4, 2), '0);
      end
      while (!(wr_pending.exists(
          line
      ) && wr_pending[line] != 0)) begin
        @(posedge clk);
      end
      wait_cycles(30 + delay);
      send(1, MAP_LOOKUP, lba, '0);
      quiesce("write response race");
    end
    clean_and_check("write response race");

    run_protocol_cases();

    $display("[%0d] directed: replays go before a newer request to the line", cycle);
    set_quiet_dram(20);
    for (int tag = 0; tag < 8; tag++) begin
      send(0, MAP_LOOKUP, lba_of(110 + tag, 12 + tag % 2, 0), '0);
    end
    quiesce("replay order warm-up");
    lat_min = 100;
    lat_max = 100;
    vc_hold = 1'b1;
    lba = lba_of(120, 13, 4);
    send(0, MAP_LOOKUP, lba, '0);
    send(0, MAP_UPDATE, lba, 32'h5555_0001);
    send(0, MAP_UPDATE, lba + 1, 32'h5555_0002);
    for (int tag = 0; tag < 8; tag++) begin
      send(1, MAP_UPDATE, lba_of(110 + tag, 12 + tag % 2, 0), 32'h5656_0000 + tag);
    end
    wait_cycles(200);
    send(2, MAP_LOOKUP, lba, '0);
    send(2, MAP_LOOKUP, lba + 1, '0);
    wait_cycles(50);
    vc_hold = 1'b0;
    quiesce("replay order");

    $display("[%0d] directed: line evicted again while its write is in flight", cycle);
    set_quiet_dram(20);
    wlat_min = 400;
    wlat_max = 400;
    for (int round = 0; round < 4; round++) begin
      send(0, MAP_UPDATE, lba_of(130, 14, round), 32'h5700_0000 + round);
      for (int tag = 1; tag < 6; tag++) begin
        send(0, MAP_LOOKUP, lba_of(130 + tag, 14, round), '0);
      end
    end
    clean_and_check("write-back merge");

    $display("[%0d] directed T9: read error on a line with waiting requests", cycle);
    set_quiet_dram(60);
    lba = lba_of(7, 9, 0);
    force_err[lba/8] = 1'b1;
    err_base = n_err_log;
    send(0, MAP_UPDATE, lba, 32'h6000_0000);
    send(1, MAP_UPDATE, lba + 1, 32'h6000_0001);
    send(2, MAP_COND_UPDATE, lba + 2, 32'h6000_0002, '0, 1'b1);
    send(3, MAP_LOOKUP, lba + 3, '0);
    quiesce("read error");
    send(0, MAP_LOOKUP, lba, '0);
    quiesce("after read error");
    if (!line_reads.exists(lba / 8) || line_reads[lba/8] != 2 || err_reads[lba/8] != 1) begin
      $error("T9: line read %0d times, expected a failed read and one retry", line_reads.exists(
             lba / 8) ? line_reads[lba/8] : 0);
      errors++;
    end
    if (n_err_log - err_base != 1) begin
      $error("T9: %0d error log entries, expected 1", n_err_log - err_base);
      errors++;
    end

    $display("[%0d] directed: error log held while two reads fail", cycle);
    set_quiet_dram(30);
    err_hold = 1'b1;
    err_base = n_err_log;
    force_err[lba_of(8, 12, 0)/8] = 1'b1;
    force_err[lba_of(9, 13, 0)/8] = 1'b1;
    send(0, MAP_LOOKUP, lba_of(8, 12, 0), '0);
    send(1, MAP_LOOKUP, lba_of(9, 13, 0), '0);
    quiesce("held error log");
    err_hold = 1'b0;
    wait_cycles(10);
    if (n_err_log - err_base != 1) begin
      $error("held error log: %0d entries, expected the first one only", n_err_log - err_base);
      errors++;
    end

    $display("[%0d] directed: write error is written again", cycle);
    wr_err_pct = 100;
    lba = lba_of(8, 10, 0);
    send(0, MAP_UPDATE, lba, 32'h7000_0001);
    quiesce("write error");
    clean <= 1'b1;
    @(posedge clk);
    clean <= 1'b0;
    wait_cycles(300);
    wr_err_pct = 0;
    clean_and_check("write error");

    $display("[%0d] directed: clean after dirty traffic", cycle);
    set_quiet_dram(25);
    for (int tag = 0; tag < 12; tag++) begin
      send(tag % 4, MAP_UPDATE, lba_of(70 + tag, tag % 3, tag % 8), 32'h8000_0000 + tag);
    end
    clean_and_check("clean");

    $display("[%0d] directed: reset then access in the first cycle", cycle);
    send(0, MAP_UPDATE, lba_of(9, 11, 0), 32'h9000_0001);
    wait_cycles(30);
    pulse_reset(3);
    send(0, MAP_LOOKUP, lba_of(9, 11, 0), '0);
    send(1, MAP_UPDATE, lba_of(9, 11, 1), 32'h9000_0002);
    clean_and_check("after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  // The bound of the unit guide for a pass, with each DRAM latency doubled for the random
  // backpressure. Failed writes are written again without limit, so no bound holds with them.
  // The bound of a pass in the unit guide: T, one program report time and the checks of the
  // entries that met a page of such a program
  function automatic int unsigned pass_limit(int unsigned read_time, int unsigned write_time);
    return CacheLines * (216 + read_time + 2 * write_time) + 2 * write_time + prog_time + 128;
  endfunction

  function automatic void set_pass_bound();
    pass_bound = 0;
    if (wr_err_pct == 0 && rd_err_pct == 0 && pend_pct == 0) begin
      pass_bound = pass_limit(2 * lat_max, 2 * wlat_max);
    end
  endfunction

  task automatic run_random(int unsigned length);
    lat_min  = 5;
    lat_max  = 160;
    wlat_min = 5;
    wlat_max = 120;
    void'($value$plusargs("rd_err_pct=%d", rd_err_pct));
    void'($value$plusargs("wr_err_pct=%d", wr_err_pct));
    void'($value$plusargs("fresh_pct=%d", fresh_pct));
    bp_pct = 25;
    src_idle_pct = 30;
    set_pass_bound();
    hot_sets = 6;
    hot_tags = 10;
    far_pct = 10;

    $display("[%0d] random: hot sets with collisions", cycle);
    traffic_on = 1'b1;
    wait_cycles(length);
    clean_and_check("hot sets");

    $display("[%0d] random: reset in the middle of traffic", cycle);
    traffic_on = 1'b1;
    wait_cycles(length / 4 + $urandom % 500);
    pulse_reset(2 + $urandom % 5);
    wait_cycles(length / 2);
    clean_and_check("after reset");

    $display("[%0d] random: wide range, mostly misses", cycle);
    far_pct = 70;
    src_idle_pct = 10;
    traffic_on = 1'b1;
    wait_cycles(length / 2);
    clean_and_check("wide range");
  endtask

  // ---------------------------------------------------------------------------
  // Clean passes beside trims that evict dirty lines
  // ---------------------------------------------------------------------------

  // Single-unit trims of mapped LBAs, each in a line not used before, keep every MSHR busy,
  // and once the cache is full every fill evicts a dirty line, so the fills and the walk's
  // steps compete for the two write-back entries. Each pass must end within the bound of the
  // unit guide, taken with the model's read latency and the longest write response seen.
  longint unsigned trim_lines;
  longint unsigned write_sent_at[$];
  logic aw_offered;
  longint unsigned aw_offered_at;
  int unsigned read_time_max;
  int unsigned write_time_max;
  int unsigned urgent_run;
  int unsigned urgent_longest;

  function automatic longint unsigned trim_lba();
    longint unsigned line;
    longint unsigned lba;
    line = (trim_lines * 64'h9E37_79B1) % (64'd1 << (LbaW - 3));
    trim_lines++;
    lba = line * 8 + longint'($urandom % 8);
    while (init_entry(lba) == L2pUnmapped) begin
      lba = line * 8 + (lba + 1) % 8;
    end
    return lba;
  endfunction

  task automatic feed_trims();
    for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
      if (script[src_idx].size() < 2) begin
        send(src_idx, MAP_UPDATE, trim_lba(), L2pUnmapped);
      end
    end
  endtask

  task automatic run_pass_trim(int unsigned passes);
    int unsigned ends;
    int unsigned bound;
    int unsigned step_bound;
    int unsigned reads_start;
    int unsigned dirty_start;
    int unsigned park_start;
    int unsigned fills;
    int unsigned dirty;
    set_quiet_dram(120);
    void'($value$plusargs("read_latency=%d", lat_max));
    void'($value$plusargs("write_latency=%d", wlat_max));
    lat_min = lat_max;
    wlat_min = wlat_max;
    trim_lines = 0;
    pass_gap = 0;
    pass_bound = 0;

    // Fill the cache with dirty lines until evictions write back
    $display("[%0d] pass trim: filling the cache with trimmed lines", cycle);
    while (n_writes < CacheLines) begin
      feed_trims();
      @(posedge clk);
    end

    // Check that the traffic alone keeps the MSHRs full and evicts dirty lines
    reads_start = n_reads;
    dirty_start = hits_dirty_victim;
    park_start = hits_park;
    while (n_writes < 2 * CacheLines) begin
      feed_trims();
      @(posedge clk);
    end
    fills = n_reads - reads_start;
    dirty = hits_dirty_victim - dirty_start;
    $display("[%0d] pass trim: %0d fills, %0d with a dirty victim, %0d parked misses", cycle,
             fills, dirty, hits_park - park_start);
    if (hits_park == park_start || dirty * 10 < fills * 9) begin
      $error("pass trim: traffic did not fill the MSHRs with dirty evictions");
      errors++;
    end

    // Ask for passes as GC does and let them run back to back
    $display("[%0d] pass trim: asking for clean passes", cycle);
    pass_longest = 0;
    urgent_longest = 0;
    pass_gap = 500;
    ends = 0;
    while (ends < passes) begin
      feed_trims();
      @(posedge clk);
      if (clean_pass_end) begin
        ends++;
        $display("[%0d] pass trim: pass %0d of %0d ended after %0d cycles, %0d fills so far",
                 cycle, ends, passes, cycle - pass_started_at, n_reads);
      end
    end
    pass_gap = 0;

    // Take the bound with the response times of this run. A read that the map cache holds
    // back on the read data channel is not DRAM time, so the read time is the model's latency
    // to the first beat and one cycle for the second.
    read_time_max = lat_max + 1;
    step_bound = 216 + read_time_max + 2 * write_time_max;
    bound = CacheLines * step_bound + 2 * write_time_max;
    $display("[%0d] pass trim: longest read %0d and write %0d cycles, bound %0d cycles", cycle,
             read_time_max, write_time_max, bound);
    $display("MEASURE pass_trim_longest_pass_cycles=%0d", pass_longest);
    $display("MEASURE pass_trim_longest_urgent_cycles=%0d", urgent_longest);
    $display("MEASURE pass_trim_longest_start_wait_cycles=%0d", pass_wait_longest);
    if (pass_longest > bound) begin
      $error("pass trim: longest pass %0d cycles is over the bound of %0d", pass_longest, bound);
      errors++;
    end
    if (urgent_longest > step_bound) begin
      $error("pass trim: a step waited %0d cycles after it became urgent, over %0d",
             urgent_longest, step_bound);
      errors++;
    end
    clean_and_check("pass trim");
  endtask

  // ---------------------------------------------------------------------------
  // Clean passes beside changes of the lines they write
  // ---------------------------------------------------------------------------

  // Send an update that names a new page to a line of the given ones
  task automatic send_fresh(int src_idx, longint unsigned lba);
    script_t item;
    item.op = MAP_UPDATE;
    item.lba = lba;
    item.new_entry = '0;
    item.expect_entry = '0;
    item.expect_current = 1'b0;
    item.fresh = 1'b1;
    script[src_idx].push_back(item);
  endtask

  // Wait for the end of the pass that has started or will start next
  task automatic wait_pass_end();
    while (!clean_pass_end) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  // Check the longest pass against the bound of the unit guide, taken with the model's read
  // latency and the longest write response time seen
  task automatic check_pass_bound(string what);
    int unsigned bound;
    read_time_max = lat_max + 1;
    bound = pass_limit(read_time_max, write_time_max);
    $display("[%0d] %s: longest read %0d and write %0d cycles, programs %0d cycles, bound %0d",
             cycle, what, read_time_max, write_time_max, prog_time, bound);
    $display("MEASURE %s_longest_pass_cycles=%0d", what, pass_longest);
    $display("MEASURE %s_longest_start_wait_cycles=%0d", what, pass_wait_longest);
    if (pass_longest > bound) begin
      $error("%s: longest pass %0d cycles is over the bound of %0d", what, pass_longest, bound);
      errors++;
    end
  endtask

  // Dirty lines with pages still being programmed, ask for a pass a quarter of a program time
  // later, and change the same lines while its walk runs. Every line must reach DRAM with the
  // entries it held when the pass was asked for, or newer ones, and no write may carry a page
  // whose program has not reported.
  localparam int unsigned CopyLines = 32;

  task automatic run_pass_copy(int unsigned passes);
    int unsigned copies_start;
    set_quiet_dram(40);
    if (prog_time == 0) begin
      prog_time = 4000;
    end
    pass_gap = 0;
    pass_bound = 0;
    pass_longest = 0;
    copies_start = hits_copy;
    for (int unsigned round = 0; round < passes; round++) begin
      $display("[%0d] pass copy %0d: dirty %0d lines with pages being programmed", cycle, round,
               CopyLines);
      for (int line = 0; line < CopyLines; line++) begin
        send_fresh(line % 4, lba_of(60 + round, line, 0));
        send_fresh((line + 1) % 4, lba_of(60 + round, line, 5));
      end
      quiesce("pass copy setup");
      wait_cycles(prog_time / 4);

      // Ask as GC does and change every line while the walk runs
      ask_pass();
      while (!clean_pass_start) begin
        @(posedge clk);
      end
      while (!clean_pass_end) begin
        for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
          if (script[src_idx].size() == 0 && !chance(40)) begin
            if (src_idx == 0) begin
              send(0, MAP_LOOKUP, lba_of(60 + round, $urandom % CopyLines, $urandom % 8), '0);
            end else begin
              send_fresh(src_idx, lba_of(60 + round, $urandom % CopyLines, $urandom % 8));
            end
          end
        end
        @(posedge clk);
      end
      $display("[%0d] pass copy %0d: pass ended after %0d cycles, %0d copies so far", cycle,
               round, cycle - pass_started_at, hits_copy - copies_start);
      quiesce("pass copy traffic");
    end
    if (hits_copy == copies_start || n_pend_hits == 0) begin
      $error("pass copy: no line was copied, or no write-back met a page being programmed");
      errors++;
    end
    check_pass_bound("pass_copy");
    clean_and_check("pass copy");
  endtask

  // Updates naming new pages and lookups over the first LBAs, steady while passes are asked for
  // one after another, each after a random pause. Each pass must end within the bound.
  task automatic run_pass_steady(int unsigned passes);
    int unsigned lba_range;
    int unsigned ends;
    lat_min = 60;
    lat_max = 80;
    wlat_min = 40;
    wlat_max = 60;
    rd_err_pct = 0;
    wr_err_pct = 0;
    bp_pct = 0;
    lba_range = 400;
    void'($value$plusargs("lba_range=%d", lba_range));
    if (prog_time == 0) begin
      prog_time = 4000;
    end
    pass_gap = 0;
    pass_bound = 0;
    $display("[%0d] pass steady: updates over %0d LBAs with programs of up to %0d cycles", cycle,
             lba_range, prog_time);
    ends = 0;
    while (ends < passes) begin
      for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
        if (script[src_idx].size() == 0 && chance(30)) begin
          if (chance(70)) begin
            send_fresh(src_idx, longint'($urandom % lba_range));
          end else begin
            send(src_idx, MAP_LOOKUP, longint'($urandom % lba_range), '0);
          end
        end
      end
      if (cycle > 3 * prog_time && pass_asks.size() == 0 && !pass_running && chance(1)) begin
        ask_pass();
      end
      @(posedge clk);
      if (clean_pass_end) begin
        ends++;
        $display("[%0d] pass steady: pass %0d of %0d ended after %0d cycles", cycle, ends,
                 passes, cycle - pass_started_at);
      end
    end
    check_pass_bound("pass_steady");
    clean_and_check("pass steady");
  endtask


  // ---------------------------------------------------------------------------
  // Updates granted before a pass and applied after it was asked for
  // ---------------------------------------------------------------------------

  // An update is granted and misses on a line whose read is slow, and the pass is asked for
  // while the miss waits. Dirty lines with slow write responses keep the walk of a pass that
  // started at once busy past the read. When the clean ends, DRAM must hold the update. The
  // update is the first request of its miss, or follows a lookup on its replay list, or its
  // miss waits in the park register behind full MSHRs, and the last round asks as GC does.
  localparam int unsigned GrantedDirty = 32;
  localparam int unsigned GrantedWrite = 300;
  localparam int unsigned GrantedRead = 1500;
  localparam int unsigned GrantedHeld = 1200;
  localparam int unsigned GrantedParkRead = 600;

  logic [31:0] granted_snap[longint unsigned];

  // Keep the model in grant order, for a clean that ends with no traffic after it
  function automatic void granted_keep();
    granted_snap.delete();
    foreach (ref_map[lba]) begin
      granted_snap[lba] = ref_map[lba];
    end
    foreach (acc_map[lba]) begin
      granted_snap[lba] = acc_map[lba];
    end
  endfunction

  function automatic int unsigned granted_check(string what);
    int unsigned mismatches;
    mismatches = 0;
    foreach (granted_snap[lba]) begin
      if (dram_entry(lba) != granted_snap[lba]) begin
        if (mismatches < 10) begin
          $error("%s: DRAM lba %0h holds %h after the clean, granted before it %h", what, lba,
                 dram_entry(lba), granted_snap[lba]);
        end
        mismatches++;
      end
    end
    errors += mismatches;
    return mismatches;
  endfunction

  task automatic run_pass_granted(int unsigned rounds);
    int unsigned variant;
    longint unsigned lba;
    longint unsigned line;
    longint unsigned asked;
    longint unsigned started;
    longint unsigned ended;
    logic [31:0] value;
    int unsigned accepted;
    int unsigned checks;
    int unsigned gc_asks;
    pass_gap = 0;
    pass_bound = 0;
    checks = 0;
    gc_asks = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      variant = round % 4;
      set_quiet_dram(20);
      $display("[%0d] pass granted %0d: dirty %0d lines", cycle, round, GrantedDirty);
      for (int unsigned index = 0; index < GrantedDirty; index++) begin
        send(index % 4, MAP_UPDATE, lba_of(500 + round * 64 + index, 2 * index + 1, index % 8),
             32'hA000_0000 + round * 256 + index);
      end
      quiesce("pass granted setup");
      wlat_min = GrantedWrite;
      wlat_max = GrantedWrite;

      // Grant the update and let its miss wait
      lba = lba_of(800 + round, 2, 3);
      line = lba / 8;
      value = 32'hB000_0000 + round;
      slow_read[line] = (variant == 2) ? GrantedParkRead : GrantedRead;
      accepted = n_accepted;
      if (variant == 2) begin
        for (int unsigned index = 0; index < NumMshrs; index++) begin
          longint unsigned held;
          held = lba_of(900 + round * 32 + index, 4 + 2 * (index % 6), 0) / 8;
          slow_read[held] = GrantedHeld;
          send(index % 4, MAP_LOOKUP, held * 8, '0);
        end
        while (n_accepted < accepted + NumMshrs) begin
          @(posedge clk);
        end
        accepted = n_accepted;
      end
      if (variant == 1) begin
        send(0, MAP_LOOKUP, lba, '0);
        accepted++;
      end
      send(0, MAP_UPDATE, lba, value);
      while (n_accepted < accepted + 1) begin
        @(posedge clk);
      end
      wait_cycles(10);
      if (fill_seen.exists(line)) begin
        $error("pass granted %0d: the line was read before the pass was asked for", round);
        errors++;
      end

      // Ask, as firmware does or as GC does, and wait for the end
      granted_keep();
      asked = cycle;
      if (variant == 3) begin
        ask_pass();
        gc_asks++;
      end else begin
        clean <= 1'b1;
        @(posedge clk);
        clean <= 1'b0;
      end
      started = 0;
      while (started == 0 || !clean_pass_end) begin
        if (clean_pass_start) begin
          started = cycle;
        end
        @(posedge clk);
      end
      ended = cycle;
      @(posedge clk);
      if (!fill_seen.exists(line)) begin
        $error("pass granted %0d: the pass ended before the update's line was read", round);
        errors++;
      end else begin
        $display("[%0d] pass granted %0d: asked at %0d, line filled at %0d, pass from %0d to %0d",
                 cycle, round, asked, fill_seen[line], started, ended);
      end
      if (variant != 3) begin
        while (clean_busy) begin
          @(posedge clk);
        end
        if (granted_check($sformatf("pass granted %0d", round)) == 0) begin
          checks++;
        end
      end
      quiesce("pass granted");
      clean_and_check("pass granted");
    end
    $display("[%0d] pass granted: %0d cleans held every update granted before them, %0d asks checked",
             cycle, checks, n_pass_checks);
    if (n_pass_checks != gc_asks || n_pass_granted != gc_asks) begin
      $error("pass granted: %0d GC asks checked, %0d against grant order, expected %0d",
             n_pass_checks, n_pass_granted, gc_asks);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Translation rate
  // ---------------------------------------------------------------------------

  task automatic run_measure();
    int unsigned warmup;
    int unsigned window;
    longint unsigned start_cycle;
    real rate;
    warmup = 256;
    window = 4096;
    set_quiet_dram(120);
    set_pass_bound();
    src_idle_pct = 0;
    far_pct = 100;
    lookups_only = 1'b1;
    for (int src_idx = 1; src_idx < NumMapSrcs; src_idx++) begin
      src_enable[src_idx] = 1'b0;
    end
    traffic_on = 1'b1;
    while (n_rsp < warmup) begin
      @(posedge clk);
    end
    start_cycle = cycle;
    while (n_rsp < warmup + window) begin
      @(posedge clk);
    end
    rate = real'(cycle - start_cycle) / real'(window);
    $display("MEASURE translation_cycles_per_lookup=%0.3f", rate);
    $display("[%0d] measure: %0d reads issued, %0d lookups counted by the event", cycle, n_reads,
             n_lookup_evt);
    if (rate > 8.0) begin
      $error("translation rate %0.3f cycles per lookup is above 8", rate);
      errors++;
    end
    quiesce("measure");
  endtask

  // ---------------------------------------------------------------------------
  // Replacement order
  // ---------------------------------------------------------------------------

  // Update lines of one set in random order, one at a time, so that every
  // eviction writes back a dirty line. A three-bit pseudo-LRU tree over four
  // ways never evicts either of the two lines used last, whatever ways the
  // lines sit in, so each victim must be one of the two least recent lines.
  localparam int unsigned CacheWays = 4;

  task automatic run_plru(int unsigned steps);
    longint unsigned set_idx;
    longint unsigned resident[$];
    int unsigned evictions;
    set_quiet_dram(20);
    set_idx = 9;
    evictions = 0;
    $display("[%0d] plru: %0d updates over six lines of set %0d", cycle, steps, set_idx);
    for (int unsigned step = 0; step < steps; step++) begin
      longint unsigned tag;
      longint unsigned lba;
      longint unsigned line;
      int unsigned reads_before;
      int unsigned writes_before;
      longint unsigned written[$];
      int position;
      int unsigned responses;
      tag = 200 + $urandom % 6;
      lba = lba_of(tag, set_idx, $urandom % 8);
      line = lba / 8;
      reads_before = line_reads.exists(line) ? line_reads[line] : 0;
      writes_before = n_writes;
      foreach (resident[i]) written.push_back(line_writes.exists(resident[i])
                                               ? line_writes[resident[i]] : 0);

      // Send one update and let its write-back, if any, reach DRAM
      responses = n_rsp;
      send(0, MAP_UPDATE, lba, $urandom);
      while (n_rsp == responses) @(posedge clk);
      wait_cycles(80);

      // Check the hit or the miss against the resident lines
      position = -1;
      foreach (resident[i]) if (resident[i] == line) position = i;
      if (position >= 0) begin
        if ((line_reads.exists(line) ? line_reads[line] : 0) != reads_before
            || n_writes != writes_before) begin
          $error("plru step %0d: resident line %0h was read or something was written", step,
                 line);
          errors++;
        end
        resident.delete(position);
      end else begin
        int victim;
        if ((line_reads.exists(line) ? line_reads[line] : 0) != reads_before + 1) begin
          $error("plru step %0d: line %0h missed without one DRAM read", step, line);
          errors++;
        end
        victim = -1;
        foreach (resident[i]) begin
          if ((line_writes.exists(resident[i]) ? line_writes[resident[i]] : 0) != written[i]) begin
            victim = i;
          end
        end
        if (resident.size() < CacheWays) begin
          if (n_writes != writes_before) begin
            $error("plru step %0d: a line was written back while the set had a free way", step);
            errors++;
          end
        end else if (victim < 0 || n_writes != writes_before + 1) begin
          $error("plru step %0d: %0d lines written back, expected one resident line", step,
                 n_writes - writes_before);
          errors++;
        end else begin
          evictions++;
          if (victim < 2) begin
            $error("plru step %0d: evicted line %0h was used %0s", step, resident[victim],
                   (victim == 0) ? "last" : "second to last");
            errors++;
          end
          resident.delete(victim);
        end
      end
      resident.push_front(line);
    end
    $display("[%0d] plru: %0d evictions checked", cycle, evictions);
    if (evictions < steps / 4) begin
      $error("plru: only %0d evictions in %0d steps", evictions, steps);
      errors++;
    end
    quiesce("plru");
  endtask

  // ---------------------------------------------------------------------------
  // Clean walk beside traffic
  // ---------------------------------------------------------------------------

  // Dirty one line in each of 64 sets, then clean while hits arrive every other
  // cycle. The walk has the lowest issue priority, but half the issue slots are
  // free, so it must finish. The walk visits every set once, and the run allows
  // 20,000 cycles for it.
  localparam int unsigned CleanLoadLimit = 20000;

  // Time the walk against what its rules allow beside these hits. The walk takes one step a
  // set, and each step waits at most two cycles for a free issue slot and three for its set to
  // leave S1 to S3.
  // Each of the 64 write-backs holds one of the two write-back entries for a 20-cycle write
  // response and at most ten cycles of pipeline and bursts. A walk that passes up free slots
  // takes longer.
  localparam int unsigned CleanLoadDirty = 64;
  localparam int unsigned CleanLoadSteps = (CacheLines / CacheWays) * (2 + 3);
  localparam int unsigned CleanLoadWrites = CleanLoadDirty * (20 + 10) / 2;
  localparam int unsigned CleanLoadBound = CleanLoadSteps + CleanLoadWrites;

  task automatic run_clean_load();
    longint unsigned start;
    int unsigned sent;
    set_quiet_dram(20);
    $display("[%0d] clean load: dirty 64 lines and make 4 lines resident", cycle);
    for (int set_idx = 0; set_idx < CleanLoadDirty; set_idx++) begin
      send(set_idx % 4, MAP_UPDATE, lba_of(40, set_idx, set_idx % 8), 32'h5000_0000 + set_idx);
    end
    for (int line_idx = 0; line_idx < 4; line_idx++) begin
      send(0, MAP_LOOKUP, lba_of(41, 100 + line_idx, 0), '0);
    end
    quiesce("clean load setup");

    // Pulse the clean and keep one hit in every other cycle until the walk ends
    @(posedge clk);
    clean <= 1'b1;
    @(posedge clk);
    clean <= 1'b0;
    @(posedge clk);
    start = cycle;
    sent = 0;
    while (clean_busy && cycle < start + CleanLoadLimit) begin
      if (script[0].size() == 0 && !src_req_valid[0]) begin
        send(0, MAP_LOOKUP, lba_of(41, 100 + sent % 4, sent % 8), '0);
        sent++;
      end
      @(posedge clk);
    end
    $display("[%0d] clean load: walk took %0d cycles beside %0d hits", cycle, cycle - start, sent);
    if (clean_busy) begin
      $error("clean walk still busy after %0d cycles beside traffic", CleanLoadLimit);
      errors++;
    end else if (cycle - start > CleanLoadBound) begin
      $error("clean walk took %0d cycles beside hits in every other cycle, over %0d",
             cycle - start, CleanLoadBound);
      errors++;
    end
    clean_and_check("clean load");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned length;
    errors = 0;
    cycle = 0;
    max_cycles = 400000;
    length = 20000;
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("cycles=%d", length));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    pass_gap = 0;
    pass_bound = 0;
    pass_ask_id = 0;
    update_seq = 0;
    n_pass_checks = 0;
    n_pass_granted = 0;
    grant_seq = 0;
    n_pass_entries = 0;
    pass_longest = 0;
    pass_wait_longest = 0;
    pass_ended_at = 0;
    read_time_max = 0;
    write_time_max = 0;
    urgent_longest = 0;
    fresh_pct = 0;
    page_count = 0;
    n_pend_hits = 0;
    void'($value$plusargs("pass_gap=%d", pass_gap));
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.l2p_base = L2pBase;
    clean = 1'b0;
    traffic_on = 1'b0;
    lookups_only = 1'b0;
    vc_hold = 1'b0;
    lat_min = 20;
    lat_max = 20;
    wlat_min = 20;
    wlat_max = 20;
    rd_err_pct = 0;
    wr_err_pct = 0;
    bp_pct = 0;
    src_idle_pct = 0;
    hot_sets = 4;
    hot_tags = 8;
    far_pct = 0;
    n_lost = 0;
    for (int src_idx = 0; src_idx < NumMapSrcs; src_idx++) begin
      src_enable[src_idx]   = 1'b1;
      sent_count[src_idx]   = '0;
      accept_count[src_idx] = '0;
    end
    $display("mapc test: mode %s, %0d cache lines", mode, CacheLines);
    wait_cycles(4);
    rst_n <= 1'b1;

    case (mode)
      "directed": run_directed();
      "measure": run_measure();
      "plru": run_plru(length);
      "clean_load": run_clean_load();
      "pass_trim": run_pass_trim(length);
      "pass_copy": run_pass_copy(length);
      "pass_steady": run_pass_steady(length);
      "pass_granted": run_pass_granted(length);
      default: run_random(length);
    endcase

    $display("[%0d] totals: %0d requests, %0d responses, %0d errors, %0d applied, %0d vc", cycle,
             n_accepted, n_rsp, n_err_rsp, n_applied, n_vc);
    $display("[%0d] DRAM: %0d reads (%0d failed), %0d writes (%0d failed), %0d log entries", cycle,
             n_reads, n_rd_err, n_writes, n_wr_err, n_err_log);
    $display("[%0d] corners: %0d parked, %0d merged, %0d served from write-back", cycle, hits_park,
             hits_merge, hits_wb_serve);
    $display("[%0d] corners: %0d dirty victims, %0d entry reuses, %0d reads retried", cycle,
             hits_dirty_victim, hits_wb_reuse, hits_drain);
    $display("[%0d] corners: %0d fills beside held ways, %0d write-back merges", cycle, hits_lock,
             hits_wb_merge);
    $display("[%0d] clean passes: %0d lines copied before a change, %0d lookups of pages being programmed",
             cycle, hits_copy, n_pend_hits);
    if (pass_gap != 0) begin
      $display("[%0d] clean passes: %0d asks checked over %0d entries (%0d against grant order), longest pass %0d cycles, longest start after the ask or the pass before %0d cycles",
               cycle, n_pass_checks, n_pass_entries, n_pass_granted, pass_longest,
               pass_wait_longest);
      if (n_pass_checks == 0) begin
        $error("no clean pass was checked");
        errors++;
      end
    end
    foreach (retry_due[line]) begin
      if (retry_due[line]) begin
        $error("failed read of line %0h was never read again", line);
        errors++;
      end
    end
    if (n_accepted != n_rsp + n_lost + pending.size()) begin
      $error("requests and responses do not match");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // Measure the longest write response time from the cycle the address is offered, and the
  // longest time the walk holds new requests back, read from the design for the step bound
  always @(posedge clk) begin
    if (!rst_n) begin
      write_sent_at.delete();
      aw_offered = 1'b0;
      urgent_run = 0;
    end else begin
      urgent_run = u_dut.clean_urgent ? urgent_run + 1 : 0;
      if (urgent_run > urgent_longest) begin
        urgent_longest = urgent_run;
      end
      if (aw_valid && !aw_offered) begin
        aw_offered = 1'b1;
        aw_offered_at = cycle;
      end
      if (aw_valid && aw_ready) begin
        write_sent_at.push_back(aw_offered_at);
        aw_offered = 1'b0;
      end
      if (b_valid && b_ready) begin
        longint unsigned sent;
        sent = write_sent_at.pop_front();
        if (cycle - sent > write_time_max) begin
          write_time_max = int'(cycle - sent);
        end
      end
    end
  end

endmodule
