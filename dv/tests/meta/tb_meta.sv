// Metadata unit testbench

module tb;
  import mdn_pkg::*;

  localparam int unsigned EntryBits = $bits(sb_entry_t);
  localparam int unsigned LastSlots = NumBlocks - (SbWords - 1) * SbPerWord;
  localparam logic [EraseCountW-1:0] EraseMax = '1;
  localparam logic [AxiAddrW-1:0] RecordBase = 40'h01_0000_0000;
  localparam logic [AxiAddrW-1:0] StagingBase = 40'h02_0000_0000;
  localparam logic [AxiAddrW-1:0] TableBase = 40'h03_0000_0000;
  localparam logic [AxiAddrW-1:0] BufferBase = 40'h04_0000_0000;
  localparam logic [AxiAddrW-1:0] L2pBase = 40'h05_0000_0000;
  localparam int unsigned StageSeqSpan = 4096;
  localparam int unsigned ImageBurstsTb = (SbWords * 2 + 7) / 8;
  localparam logic [AxiUidW-1:0] RecordWriteId = 4'd2;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned cycle_limit;
  int errors;
  bit test_done;

  // Reset falls before the first clock edge, so it acts from any start state
  initial begin
    rst_n = 1'b1;
    clk   = 1'b0;
    #1 rst_n = 1'b0;
    #3;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t                       cfg;
  logic                       vc_valid;
  logic                       vc_ready;
  vc_change_t                 vc;
  logic                       p2l_valid;
  logic                       p2l_ready;
  p2l_beat_t                  p2l;
  logic                       query_valid;
  logic                       query_ready;
  p2l_query_t                 query;
  logic                       answer_valid;
  logic                       answer_ready;
  p2l_answer_t                answer;
  logic                       sum_valid;
  logic                       sum_ready;
  summary_req_t               sum;
  logic                       sum_done_valid;
  logic                       sum_done_ready;
  logic                       rec_valid;
  logic                       rec_ready;
  sb_rec_req_t                rec;
  logic                       rec_rsp_valid;
  logic                       rec_rsp_ready;
  sb_rec_rsp_t                rec_rsp;
  logic                       claim_valid     [2];
  logic                       claim_ready     [2];
  sb_claim_t                  claim           [2];
  logic                       claim_rsp_valid [2];
  logic                       claim_rsp_ready [2];
  sb_claim_rsp_t              claim_rsp       [2];
  logic                       flag_valid      [2];
  logic                       flag_ready      [2];
  sb_flag_t                   flag            [2];
  logic                       erased_valid;
  logic                       erased_ready;
  erase_cpl_t                 erased;
  logic                       free_cand_valid;
  logic          [BlockW-1:0] free_cand;
  logic          [  BlockW:0] free_count;
  logic                       scan_valid;
  sb_scan_beat_t              scan;
  logic                       table_cmd_valid;
  table_cmd_e                 table_cmd;
  logic                       table_busy;
  logic                       table_ready;
  logic                       table_done;
  logic                       rec_write_busy;
  logic                       dram_ar_valid;
  logic                       dram_ar_ready;
  axi_req_t                   dram_ar;
  logic                       dram_r_valid;
  logic                       dram_r_ready;
  axi_r_t                     dram_r;
  logic                       dram_aw_valid;
  logic                       dram_aw_ready;
  axi_req_t                   dram_aw;
  logic                       dram_w_valid;
  logic                       dram_w_ready;
  axi_w_t                     dram_w;
  logic                       dram_b_valid;
  logic                       dram_b_ready;
  axi_b_t                     dram_b;
  logic                       buf_ar_valid;
  logic                       buf_ar_ready;
  axi_req_t                   buf_ar;
  logic                       buf_r_valid;
  logic                       buf_r_ready;
  axi_r_t                     buf_r;
  logic                       buf_aw_valid;
  logic                       buf_aw_ready;
  axi_req_t                   buf_aw;
  logic                       buf_w_valid;
  logic                       buf_w_ready;
  axi_w_t                     buf_w;
  logic                       buf_b_valid;
  logic                       buf_b_ready;
  axi_b_t                     buf_b;
  logic                       err_valid;
  logic                       err_ready;
  err_entry_t                 err;

  mdn_meta dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .vc_valid_i        (vc_valid),
      .vc_ready_o        (vc_ready),
      .vc_i              (vc),
      .p2l_valid_i       (p2l_valid),
      .p2l_ready_o       (p2l_ready),
      .p2l_i             (p2l),
      .p2l_query_valid_i (query_valid),
      .p2l_query_ready_o (query_ready),
      .p2l_query_i       (query),
      .p2l_answer_valid_o(answer_valid),
      .p2l_answer_ready_i(answer_ready),
      .p2l_answer_o      (answer),
      .sum_req_valid_i   (sum_valid),
      .sum_req_ready_o   (sum_ready),
      .sum_req_i         (sum),
      .sum_done_valid_o  (sum_done_valid),
      .sum_done_ready_i  (sum_done_ready),
      .rec_req_valid_i   (rec_valid),
      .rec_req_ready_o   (rec_ready),
      .rec_req_i         (rec),
      .rec_rsp_valid_o   (rec_rsp_valid),
      .rec_rsp_ready_i   (rec_rsp_ready),
      .rec_rsp_o         (rec_rsp),
      .claim_valid_i     (claim_valid),
      .claim_ready_o     (claim_ready),
      .claim_i           (claim),
      .claim_rsp_valid_o (claim_rsp_valid),
      .claim_rsp_ready_i (claim_rsp_ready),
      .claim_rsp_o       (claim_rsp),
      .flag_valid_i      (flag_valid),
      .flag_ready_o      (flag_ready),
      .flag_i            (flag),
      .erased_valid_i    (erased_valid),
      .erased_ready_o    (erased_ready),
      .erased_i          (erased),
      .free_cand_valid_o (free_cand_valid),
      .free_cand_o       (free_cand),
      .free_count_o      (free_count),
      .scan_valid_o      (scan_valid),
      .scan_o            (scan),
      .table_cmd_valid_i (table_cmd_valid),
      .table_cmd_i       (table_cmd),
      .table_busy_o      (table_busy),
      .table_ready_o     (table_ready),
      .table_done_o      (table_done),
      .rec_write_busy_o  (rec_write_busy),
      .dram_ar_valid_o   (dram_ar_valid),
      .dram_ar_ready_i   (dram_ar_ready),
      .dram_ar_o         (dram_ar),
      .dram_r_valid_i    (dram_r_valid),
      .dram_r_ready_o    (dram_r_ready),
      .dram_r_i          (dram_r),
      .dram_aw_valid_o   (dram_aw_valid),
      .dram_aw_ready_i   (dram_aw_ready),
      .dram_aw_o         (dram_aw),
      .dram_w_valid_o    (dram_w_valid),
      .dram_w_ready_i    (dram_w_ready),
      .dram_w_o          (dram_w),
      .dram_b_valid_i    (dram_b_valid),
      .dram_b_ready_o    (dram_b_ready),
      .dram_b_i          (dram_b),
      .buf_ar_valid_o    (buf_ar_valid),
      .buf_ar_ready_i    (buf_ar_ready),
      .buf_ar_o          (buf_ar),
      .buf_r_valid_i     (buf_r_valid),
      .buf_r_ready_o     (buf_r_ready),
      .buf_r_i           (buf_r),
      .buf_aw_valid_o    (buf_aw_valid),
      .buf_aw_ready_i    (buf_aw_ready),
      .buf_aw_o          (buf_aw),
      .buf_w_valid_o     (buf_w_valid),
      .buf_w_ready_i     (buf_w_ready),
      .buf_w_o           (buf_w),
      .buf_b_valid_i     (buf_b_valid),
      .buf_b_ready_o     (buf_b_ready),
      .buf_b_i           (buf_b),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err)
  );

  tb_axi_slave u_dram (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_valid_i(dram_ar_valid),
      .ar_ready_o(dram_ar_ready),
      .ar_i      (dram_ar),
      .r_valid_o (dram_r_valid),
      .r_ready_i (dram_r_ready),
      .r_o       (dram_r),
      .aw_valid_i(dram_aw_valid),
      .aw_ready_o(dram_aw_ready),
      .aw_i      (dram_aw),
      .w_valid_i (dram_w_valid),
      .w_ready_o (dram_w_ready),
      .w_i       (dram_w),
      .b_valid_o (dram_b_valid),
      .b_ready_i (dram_b_ready),
      .b_o       (dram_b)
  );

  tb_axi_slave u_buf (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ar_valid_i(buf_ar_valid),
      .ar_ready_o(buf_ar_ready),
      .ar_i      (buf_ar),
      .r_valid_o (buf_r_valid),
      .r_ready_i (buf_r_ready),
      .r_o       (buf_r),
      .aw_valid_i(buf_aw_valid),
      .aw_ready_o(buf_aw_ready),
      .aw_i      (buf_aw),
      .w_valid_i (buf_w_valid),
      .w_ready_o (buf_w_ready),
      .w_i       (buf_w),
      .b_valid_o (buf_b_valid),
      .b_ready_i (buf_b_ready),
      .b_o       (buf_b)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  sb_entry_t ref_tab[NumBlocks];
  logic [SbRecordBytes*8-1:0] ref_rec[int];
  logic [AxiDataW-1:0] ref_stage[longint];
  int vc_shadow[NumBlocks];

  typedef struct packed {
    logic [SbRecordBytes*8-1:0] record;
    logic [BlockW-1:0] sb;
  } rec_expect_t;

  typedef struct packed {
    logic [AxiDataW-1:0] lba;
    logic [AxiAddrW-1:0] addr;
    int unsigned         errors_before;
  } query_expect_t;

  // Read attempts of one P2L query (metadata guide, P2L staging)
  localparam int unsigned QueryAttempts = 4;
  localparam logic [AxiUidW-1:0] QueryReadId = 4'd0;

  sb_claim_t claim_acc0[$];
  sb_claim_t claim_acc1[$];
  rec_expect_t rec_exp[$];
  query_expect_t query_exp[$];
  summary_req_t sum_exp[$];
  logic [AxiDataW-1:0] sum_snap[$];
  err_entry_t err_exp[$];
  int err_logged;
  int err_skipped;
  int drop_base;
  int claims_granted;
  int claims_refused;
  int races_seen;
  int copies_checked;
  int queries_checked;
  int query_retries_seen;
  int records_checked;
  int copy_waits_seen;

  function automatic logic [AxiAddrW-1:0] record_addr(int sb, int beat);
    return cfg.record_base + AxiAddrW'(sb) * 128 + AxiAddrW'(beat) * 16;
  endfunction

  function automatic logic [AxiAddrW-1:0] stage_addr(int stream, int seq);
    return cfg.staging_base + (AxiAddrW'(stream) << 22) + AxiAddrW'(seq) * 16;
  endfunction

  function automatic longint stage_key(int stream, int seq);
    return longint'(stream) * (longint'(1) << 20) + longint'(seq);
  endfunction

  // Records and staging start as whatever DRAM holds
  function automatic logic [SbRecordBytes*8-1:0] dram_record(int sb);
    logic [SbRecordBytes*8-1:0] value;
    for (int beat = 0; beat < 8; beat++) begin
      value[beat*128+:128] = u_dram.peek(record_addr(sb, beat));
    end
    return value;
  endfunction

  function automatic logic [SbRecordBytes*8-1:0] get_ref_rec(int sb);
    if (!ref_rec.exists(sb)) begin
      ref_rec[sb] = dram_record(sb);
    end
    return ref_rec[sb];
  endfunction

  function automatic logic [AxiDataW-1:0] get_ref_stage(int stream, int seq);
    longint key;
    key = stage_key(stream, seq);
    if (!ref_stage.exists(key)) begin
      ref_stage[key] = u_dram.peek(stage_addr(stream, seq));
    end
    return ref_stage[key];
  endfunction

  function automatic int ref_free_count();
    int count;
    count = 0;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (ref_tab[sb].state == SB_FREE) count++;
    end
    return count;
  endfunction

  // Lowest erase count among free superblocks, lowest index on ties
  function automatic int ref_min_free();
    int best;
    best = -1;
    for (int sb = 0; sb < NumBlocks; sb++) begin
      if (ref_tab[sb].state == SB_FREE) begin
        if ((best < 0) || (ref_tab[sb].erase_count < ref_tab[best].erase_count)) best = sb;
      end
    end
    return best;
  endfunction

  // Remember when each superblock last left the free state
  longint left_free[NumBlocks];

  function automatic void set_state(int sb, sb_state_e state);
    if ((ref_tab[sb].state == SB_FREE) && (state != SB_FREE)) left_free[sb] = longint'(cycle);
    ref_tab[sb].state = state;
  endfunction

  function automatic bit mapped(l2p_entry_t entry);
    return (entry != L2pUnmapped) && (entry != L2pLost);
  endfunction

  // Reduce an update to the change that the map cache sends
  function automatic vc_change_t change_of(l2p_entry_t old_entry, l2p_entry_t new_entry);
    vc_change_t change;
    change.old_mapped = mapped(old_entry);
    change.old_sb = old_entry.block;
    change.new_mapped = mapped(new_entry);
    change.new_sb = new_entry.block;
    return change;
  endfunction

  function automatic void ref_reset_table();
    for (int sb = 0; sb < NumBlocks; sb++) begin
      ref_tab[sb]   = '0;
      vc_shadow[sb] = 0;
      left_free[sb] = -1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus queues and drivers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      use0;
    sb_claim_t claim0;
    logic      use1;
    sb_claim_t claim1;
  } claim_pair_t;

  typedef struct packed {
    logic       is_query;
    logic       with_next;
    logic       gate;
    p2l_beat_t  beat;
    p2l_query_t query;
  } p2l_op_t;

  vc_change_t vc_jobs[$];
  claim_pair_t claim_jobs[$];
  sb_flag_t flag_jobs0[$];
  sb_flag_t flag_jobs1[$];
  erase_cpl_t erase_jobs[$];
  p2l_op_t p2l_jobs[$];
  sb_rec_req_t rec_jobs[$];
  summary_req_t sum_jobs[$];

  int unsigned in_rate;
  int unsigned out_ready_pct;
  int unsigned err_ready_pct;
  bit sum_skip_data;
  bit claim_busy;
  bit p2l_busy;
  bit query_busy;
  logic [1:0] claim_left;
  p2l_op_t p2l_cur;
  p2l_op_t p2l_pair;
  bit query_wait_answer;
  int sum_gate;

  // Valid-count changes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_valid <= 1'b0;
    end else begin
      if (vc_valid && vc_ready) begin
        if (vc.old_mapped) begin
          ref_tab[vc.old_sb].valid_count -= 1'b1;
        end
        if (vc.new_mapped) begin
          ref_tab[vc.new_sb].valid_count += 1'b1;
        end
      end
      if (!vc_valid || vc_ready) begin
        if ((vc_jobs.size() > 0) && ($urandom_range(99) < in_rate)) begin
          vc_valid <= 1'b1;
          vc <= vc_jobs.pop_front();
        end else begin
          vc_valid <= 1'b0;
        end
      end
    end
  end

  // Claims, both ports presented together so they race
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid[0] <= 1'b0;
      claim_valid[1] <= 1'b0;
      claim_left = '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (claim_valid[port] && claim_ready[port]) begin
          if (port == 0) claim_acc0.push_back(claim[0]);
          else claim_acc1.push_back(claim[1]);
          claim_valid[port] <= 1'b0;
          claim_left[port] = 1'b0;
        end
      end
      if ((claim_left == '0) && (claim_jobs.size() > 0) && ($urandom_range(99) < in_rate)) begin
        claim_pair_t job;
        job = claim_jobs.pop_front();
        claim_valid[0] <= job.use0;
        claim[0] <= job.claim0;
        claim_valid[1] <= job.use1;
        claim[1] <= job.claim1;
        claim_left = {job.use1, job.use0};
      end
    end
  end

  // Flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_valid[0] <= 1'b0;
      flag_valid[1] <= 1'b0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (flag_valid[port] && flag_ready[port]) begin
          unique case (flag[port].flag)
            SF_REFRESH: ref_tab[flag[port].sb].refresh = 1'b1;
            SF_FAIL: ref_tab[flag[port].sb].fail_flag = 1'b1;
            SF_UNPROTECTED: ref_tab[flag[port].sb].unprotected = 1'b1;
            default: ;
          endcase
        end
        if (!flag_valid[port] || flag_ready[port]) begin
          if (port == 0 && flag_jobs0.size() > 0 && $urandom_range(99) < in_rate) begin
            flag_valid[0] <= 1'b1;
            flag[0] <= flag_jobs0.pop_front();
          end else if (port == 1 && flag_jobs1.size() > 0 && $urandom_range(99) < in_rate) begin
            flag_valid[1] <= 1'b1;
            flag[1] <= flag_jobs1.pop_front();
          end else begin
            flag_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // Erase results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_valid <= 1'b0;
    end else begin
      if (erased_valid && erased_ready) begin
        if (erased.ok) begin
          if (ref_tab[erased.block].erase_count != EraseMax) begin
            ref_tab[erased.block].erase_count += 1'b1;
          end
          set_state(int'(erased.block), SB_FREE);
          ref_tab[erased.block].refresh = 1'b0;
          ref_tab[erased.block].fail_flag = 1'b0;
          ref_tab[erased.block].unprotected = 1'b0;
          ref_tab[erased.block].left_open = 1'b0;
        end else begin
          logic [SbRecordBytes*8-1:0] value;
          value = get_ref_rec(int'(erased.block));
          value[SbRecordBytes*8-2*MaxDies+int'(erased.die)] = 1'b1;
          ref_rec[int'(erased.block)] = value;
          err_exp.push_back('{src: ERR_SRC_META, code: ERR_ERASE_FAIL,
                            info: {12'd0, erased.die, erased.block}});
        end
      end
      if (!erased_valid || erased_ready) begin
        if ((erase_jobs.size() > 0) && ($urandom_range(99) < in_rate)) begin
          erased_valid <= 1'b1;
          erased <= erase_jobs.pop_front();
        end else begin
          erased_valid <= 1'b0;
        end
      end
    end
  end

  // P2L beats and queries, in list order; a query may ride with the beat before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2l_valid   <= 1'b0;
      query_valid <= 1'b0;
      p2l_busy   = 1'b0;
      query_busy = 1'b0;
    end else begin
      if (p2l_valid && p2l_ready) begin
        ref_stage[stage_key(int'(p2l.stream), int'(p2l.page_seq))] = p2l.lba;
        p2l_valid <= 1'b0;
        p2l_busy = 1'b0;
        if (p2l_cur.gate) sum_gate--;
      end
      if (query_valid && query_ready) begin
        query_exp.push_back('{
            lba: get_ref_stage(int'(query.stream), int'(query.page_seq)),
            addr: stage_addr(int'(query.stream), int'(query.page_seq)),
            errors_before: u_dram.rd_err_count(stage_addr(int'(query.stream),
                                                          int'(query.page_seq)), QueryReadId)
        });
        query_valid <= 1'b0;
        query_busy = 1'b0;
      end
      if (!p2l_busy && !query_busy && (p2l_jobs.size() > 0) && !query_wait_answer &&
          ($urandom_range(
              99
          ) < in_rate)) begin
        p2l_cur = p2l_jobs.pop_front();
        if (p2l_cur.is_query) begin
          query_valid <= 1'b1;
          query <= p2l_cur.query;
          query_busy = 1'b1;
          query_wait_answer = 1'b1;
        end else begin
          p2l_valid <= 1'b1;
          p2l <= p2l_cur.beat;
          p2l_busy = 1'b1;
          if (p2l_cur.with_next && (p2l_jobs.size() > 0) && p2l_jobs[0].is_query) begin
            p2l_pair = p2l_jobs.pop_front();
            query_valid <= 1'b1;
            query <= p2l_pair.query;
            query_busy = 1'b1;
            query_wait_answer = 1'b1;
          end
        end
      end
    end
  end

  // Records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      if (rec_valid && rec_ready) begin
        if (rec.write) begin
          ref_rec[int'(rec.sb)] = rec.record;
        end else begin
          rec_exp.push_back('{record: get_ref_rec(int'(rec.sb)), sb: rec.sb});
        end
      end
      if (!rec_valid || rec_ready) begin
        if ((rec_jobs.size() > 0) && ($urandom_range(99) < in_rate)) begin
          rec_valid <= 1'b1;
          rec <= rec_jobs.pop_front();
        end else begin
          rec_valid <= 1'b0;
        end
      end
    end
  end

  // Summary copies; the expected page is taken when the request is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      if (sum_valid && p2l_valid && !p2l_ready && (p2l.stream == sum.stream)) begin
        copy_waits_seen++;
      end
      if (sum_valid && sum_ready) begin
        sum_exp.push_back(sum);
        for (int beat = 0; beat < 1024; beat++) begin
          int seq;
          seq = int'(sum.summary_page) * 1024 + beat;
          if (seq < int'(sum.data_pages)) begin
            // A beat offered in the same cycle is ordered ahead of the copy, taken or not
            if (p2l_valid && (p2l.stream == sum.stream) && (int'(p2l.page_seq) == seq)) begin
              sum_snap.push_back(p2l.lba);
            end else begin
              sum_snap.push_back(get_ref_stage(int'(sum.stream), seq));
            end
          end else begin
            sum_snap.push_back('1);
          end
        end
      end
      if (!sum_valid || sum_ready) begin
        if ((sum_jobs.size() > 0) && (sum_gate == 0) && ($urandom_range(99) < in_rate)) begin
          sum_valid <= 1'b1;
          sum <= sum_jobs.pop_front();
        end else begin
          sum_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response checkers with random backpressure
  // ---------------------------------------------------------------------------

  logic rsp_seen[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_rsp_ready[0] <= 1'b0;
      claim_rsp_ready[1] <= 1'b0;
      answer_ready <= 1'b0;
      rec_rsp_ready <= 1'b0;
      sum_done_ready <= 1'b0;
      err_ready <= 1'b0;
      rsp_seen[0] = 1'b0;
      rsp_seen[1] = 1'b0;
    end else begin
      // Claims are checked when they are applied, which is when their answer is registered. The
      // answer of an open shows at the port only once its word is written through to the image.
      for (int port = 0; port < 2; port++) begin
        if (dut.u_table.claim_rsp_valid_q[port] && !rsp_seen[port]) begin
          sb_claim_t req;
          bit expect_grant;
          rsp_seen[port] = 1'b1;
          if (((port == 0) ? claim_acc0.size() : claim_acc1.size()) == 0) begin
            fail($sformatf("claim port %0d answered without a request", port));
          end else begin
            req = (port == 0) ? claim_acc0.pop_front() : claim_acc1.pop_front();
            expect_grant = (ref_tab[req.sb].state == req.from_state);
            if (claim_rsp[port].sb != req.sb) begin
              fail($sformatf(
                   "claim port %0d answered sb %0d, asked %0d", port, claim_rsp[port].sb, req.sb));
            end
            if (claim_rsp[port].granted != expect_grant) begin
              fail($sformatf(
                   "claim port %0d sb %0d %s->%s: granted %0d, expected %0d",
                   port,
                   req.sb,
                   req.from_state.name(),
                   req.to_state.name(),
                   claim_rsp[port].granted,
                   expect_grant
                   ));
            end
            if (expect_grant) begin
              set_state(int'(req.sb), req.to_state);
              claims_granted++;
            end else begin
              claims_refused++;
            end
          end
        end
        if (claim_rsp_valid[port] && claim_rsp_ready[port]) begin
          rsp_seen[port] = 1'b0;
        end
      end

      if (answer_valid && answer_ready) begin
        if (query_exp.size() == 0) begin
          fail("P2L answer without a query");
        end else begin
          query_expect_t expect_answer;
          int unsigned failed_reads;
          bit gave_up;
          expect_answer = query_exp.pop_front();
          failed_reads = u_dram.rd_err_count(expect_answer.addr, QueryReadId) -
                         expect_answer.errors_before;
          gave_up = (failed_reads >= QueryAttempts);
          if (failed_reads > QueryAttempts) begin
            fail($sformatf("P2L query read %0d times with an error, at most %0d expected",
                           failed_reads, QueryAttempts));
          end
          if (answer.error != gave_up) begin
            fail($sformatf("P2L answer error %0d after %0d failed reads", answer.error,
                           failed_reads));
          end
          if (gave_up && (answer.lba != '0)) begin
            fail($sformatf("P2L answer with error carries data %h", answer.lba));
          end
          if (!gave_up && (answer.lba != expect_answer.lba)) begin
            fail($sformatf("P2L answer %h, expected %h", answer.lba, expect_answer.lba));
          end
          if (failed_reads != 0) query_retries_seen++;
          queries_checked++;
        end
        query_wait_answer = 1'b0;
      end

      if (rec_rsp_valid && rec_rsp_ready) begin
        if (rec_exp.size() == 0) begin
          fail("record answer without a request");
        end else begin
          rec_expect_t expect_rec;
          bit injected;
          expect_rec = rec_exp.pop_front();
          injected   = u_dram.rd_err_at(record_addr(int'(expect_rec.sb), 0));
          if (rec_rsp.sb != expect_rec.sb) begin
            fail($sformatf("record answer sb %0d, expected %0d", rec_rsp.sb, expect_rec.sb));
          end
          if (rec_rsp.error != injected) begin
            fail($sformatf(
                 "record sb %0d error %0d, expected %0d", rec_rsp.sb, rec_rsp.error, injected));
          end
          if (!injected && (rec_rsp.record != expect_rec.record)) begin
            fail($sformatf("record sb %0d contents differ", rec_rsp.sb));
          end
          records_checked++;
        end
      end

      if (sum_done_valid && sum_done_ready) begin
        if (sum_exp.size() == 0) begin
          fail("summary done without a request");
        end else begin
          summary_req_t req;
          int mismatches;
          req = sum_exp.pop_front();
          mismatches = 0;
          for (int beat = 0; beat < 1024; beat++) begin
            logic [AxiDataW-1:0] expect_beat;
            logic [AxiDataW-1:0] got;
            expect_beat = sum_snap.pop_front();
            got = u_buf.peek(cfg.buffer_base +
                             (AxiAddrW'(req.handle_base) + AxiAddrW'(beat / 256)) * 4096 +
                             AxiAddrW'(beat % 256) * 16);
            if (!sum_skip_data && (got != expect_beat)) begin
              if (mismatches < 4) begin
                fail($sformatf(
                     "summary stream %0d page %0d beat %0d: %h, expected %h",
                     req.stream,
                     req.summary_page,
                     beat,
                     got,
                     expect_beat
                     ));
              end
              mismatches++;
            end
          end
          if (mismatches > 0) begin
            fail($sformatf("summary copy: %0d beats differ", mismatches));
          end
          copies_checked++;
        end
      end

      // Logged errors must follow the expected order; the unit may drop and count some
      if (err_valid && err_ready) begin
        bit found;
        found = 1'b0;
        while (!found && (err_exp.size() > 0)) begin
          err_entry_t expect_err;
          expect_err = err_exp.pop_front();
          if ((expect_err.src == err.src) && (expect_err.code == err.code) &&
              ((expect_err.code != ERR_ERASE_FAIL) || (expect_err.info == err.info))) begin
            found = 1'b1;
          end else begin
            err_skipped++;
          end
        end
        if (!found) begin
          fail($sformatf(
               "unexpected error log entry src %0d code %0d info %h", err.src, err.code, err.info));
        end
        err_logged++;
      end

      claim_rsp_ready[0] <= ($urandom_range(99) < out_ready_pct);
      claim_rsp_ready[1] <= ($urandom_range(99) < out_ready_pct);
      answer_ready <= ($urandom_range(99) < out_ready_pct);
      rec_rsp_ready <= ($urandom_range(99) < out_ready_pct);
      sum_done_ready <= ($urandom_range(99) < out_ready_pct);
      err_ready <= ($urandom_range(99) < err_ready_pct);
    end
  end

  // A newly published candidate was free within the last scan pass
  logic cand_valid_prev;
  logic [BlockW-1:0] cand_prev;
  int candidates_checked;

  always @(posedge clk) begin
    cand_valid_prev <= free_cand_valid && rst_n;
    cand_prev <= free_cand;
    if (rst_n && free_cand_valid && (!cand_valid_prev || (free_cand != cand_prev))) begin
      candidates_checked++;
      if ((ref_tab[free_cand].state != SB_FREE) &&
          ((left_free[free_cand] < 0) ||
           (longint'(cycle) - left_free[free_cand] > 2 * longint'(SbWords) + 16))) begin
        fail($sformatf(
             "candidate %0d is %s and was not free in the last pass",
             free_cand,
             ref_tab[free_cand].state.name()
             ));
      end
    end
  end

  // Nothing may be accepted while reset is asserted, from the first edge that sees it
  bit reset_applied;

  always @(posedge clk) begin
    reset_applied <= !rst_n;
    if (!rst_n && reset_applied && (vc_ready || p2l_ready || query_ready || rec_ready || sum_ready ||
                   claim_ready[0] || claim_ready[1] || flag_ready[0] || flag_ready[1] ||
                   erased_ready || dram_r_ready || dram_b_ready || buf_b_ready)) begin
      fail("a ready output is high during reset");
    end
  end

  // The change buffer only stalls when it cannot take two new superblocks
  always @(posedge clk) begin
    if (rst_n && dut.u_vc_buf.active_q && !vc_ready && (dut.u_vc_buf.used_o < 7) &&
        !dut.count_busy) begin
      fail($sformatf("vc_ready low with %0d buffer entries", dut.u_vc_buf.used_o));
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit traffic_idle();
    return (vc_jobs.size() == 0) && (claim_jobs.size() == 0) && (flag_jobs0.size() == 0) &&
           (flag_jobs1.size() == 0) && (erase_jobs.size() == 0) && (p2l_jobs.size() == 0) &&
           (rec_jobs.size() == 0) && (sum_jobs.size() == 0) && !vc_valid && !claim_valid[0] &&
           !claim_valid[1] && !flag_valid[0] && !flag_valid[1] && !erased_valid && !p2l_valid &&
           !query_valid && !rec_valid && !sum_valid && (claim_acc0.size() == 0) &&
           (claim_acc1.size() == 0) && (rec_exp.size() == 0) && (query_exp.size() == 0) &&
           (sum_exp.size() == 0) && !claim_rsp_valid[0] && !claim_rsp_valid[1];
  endfunction

  task automatic drain(input string what);
    longint unsigned start;
    start = cycle;
    while (!traffic_idle()) begin
      @(posedge clk);
      if (cycle - start > 400000) begin
        fail($sformatf("%s: traffic did not drain", what));
        return;
      end
    end
    // Let the change buffer, the pipeline and the error queue empty
    wait_cycles(200);
  endtask

  task automatic table_command(input table_cmd_e cmd);
    longint unsigned start;
    bit busy_seen;
    @(posedge clk);
    table_cmd_valid <= 1'b1;
    table_cmd <= cmd;
    @(posedge clk);
    table_cmd_valid <= 1'b0;
    start = cycle;
    busy_seen = 1'b0;
    while (!table_done) begin
      @(posedge clk);
      busy_seen |= table_busy;
      if (cycle - start > 200000) begin
        fail($sformatf("table command %s did not finish", cmd.name()));
        return;
      end
    end
    if (!busy_seen) fail($sformatf("table command %s never showed busy", cmd.name()));
    @(posedge clk);
    if (table_busy) fail("table still busy after done");
  endtask

  // Compare one whole scan pass with the model and measure its length
  task automatic check_scan(input string what, input bit idle);
    int word;
    longint unsigned first_cycle;
    int mismatches;
    mismatches = 0;
    while (!(scan_valid && (scan.word == 0))) @(posedge clk);
    first_cycle = cycle;
    word = 0;
    while (word < int'(SbWords)) begin
      if (scan_valid) begin
        if (int'(scan.word) != word) begin
          fail($sformatf("%s: scan word %0d, expected %0d", what, scan.word, word));
          return;
        end
        for (int slot = 0; slot < SbPerWord; slot++) begin
          int sb;
          sb_entry_t expect_entry;
          sb = word * SbPerWord + slot;
          expect_entry = '0;
          if (sb < NumBlocks) expect_entry = ref_tab[sb];
          else expect_entry.state = SB_RETIRED;
          if (sb_entry_t'(scan.entry[slot]) != expect_entry) begin
            if (mismatches < 4) begin
              fail($sformatf(
                   "%s: sb %0d scan %p, expected %p",
                   what,
                   sb,
                   sb_entry_t'(scan.entry[slot]),
                   expect_entry
                   ));
            end
            mismatches++;
          end
        end
        word++;
      end
      if (word < int'(SbWords)) @(posedge clk);
    end
    if (idle && (cycle - first_cycle > longint'(SbWords) + 2)) begin
      fail($sformatf(
           "%s: idle scan pass took %0d cycles for %0d words", what, cycle - first_cycle, SbWords));
    end
  endtask

  task automatic check_free(input string what);
    int expect_sb;
    // Two passes without changes leave the candidate current
    wait_cycles(2 * SbWords + 40);
    expect_sb = ref_min_free();
    if (int'(free_count) != ref_free_count()) begin
      fail($sformatf("%s: free count %0d, expected %0d", what, free_count, ref_free_count()));
    end
    if (free_cand_valid != (expect_sb >= 0)) begin
      fail($sformatf("%s: candidate valid %0d, expected %0d", what, free_cand_valid, expect_sb >= 0
           ));
    end else if ((expect_sb >= 0) && (int'(free_cand) != expect_sb)) begin
      fail($sformatf("%s: free candidate %0d, expected %0d", what, free_cand, expect_sb));
    end
  endtask

  task automatic check_records(input string what);
    foreach (ref_rec[sb]) begin
      if (dram_record(sb) != ref_rec[sb]) begin
        fail($sformatf("%s: record %0d in DRAM differs", what, sb));
      end
    end
  endtask

  // Start the next error expectations from the log as it stands
  task automatic restart_error_check();
    err_exp.delete();
    err_skipped = 0;
    drop_base = int'(dut.drop_count_q);
  endtask

  task automatic check_errors(input string what);
    int dropped;
    dropped = int'(dut.drop_count_q) - drop_base;
    if (err_exp.size() + err_skipped != dropped) begin
      fail($sformatf(
           "%s: %0d log entries missing, %0d dropped by the unit",
           what,
           err_exp.size() + err_skipped,
           dropped
           ));
    end
  endtask

  // The save tags every open entry not yet left open
  task automatic check_save(input string what);
    int mismatches;
    int tag_count;
    mismatches = 0;
    tag_count = 0;
    table_command(TBL_SAVE);
    for (int word = 0; word < int'(SbWords); word++) begin
      logic [SbWordW-1:0] image;
      image[127:0]   = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32);
      image[255:128] = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32 + 16);
      for (int slot = 0; slot < SbPerWord; slot++) begin
        int sb;
        sb = word * SbPerWord + slot;
        if ((sb < NumBlocks) && (sb_entry_t'(image[slot*EntryBits+:EntryBits]) != ref_tab[sb]))
        begin
          if (mismatches < 4) begin
            fail($sformatf(
                 "%s: saved sb %0d %p, expected %p",
                 what,
                 sb,
                 sb_entry_t'(image[slot*EntryBits+:EntryBits]),
                 ref_tab[sb]
                 ));
          end
          mismatches++;
        end
        if ((sb < NumBlocks) && (image[SbPerWord*EntryBits+slot] !=
            ((ref_tab[sb].state == SB_OPEN) && !ref_tab[sb].left_open))) begin
          fail($sformatf("%s: saved sb %0d %s with tag %0d", what, sb, ref_tab[sb].state.name(),
                         image[SbPerWord*EntryBits+slot]));
        end
        tag_count += int'(image[SbPerWord*EntryBits+slot]);
      end
      if (image[SbWordW-1:SbPerWord*EntryBits+SbPerWord] != '0) begin
        fail($sformatf("%s: saved word %0d has spare bits set", what, word));
      end
    end
    $display("[%0d] %s: %0d entries tagged", cycle, what, tag_count);
  endtask

  // Once a save or a load has made an image, every change of an entry other than its valid
  // count is written through to it, and the open entries are tagged as a save tags them
  task automatic check_live_image(input string what);
    longint unsigned start;
    int mismatches;
    start = cycle;
    while (dut.u_table.sync_busy) begin
      @(posedge clk);
      if (cycle - start > 100000) begin
        fail($sformatf("%s: image writes did not drain", what));
        return;
      end
    end
    mismatches = 0;
    for (int word = 0; word < int'(SbWords); word++) begin
      logic [SbWordW-1:0] image;
      image[127:0]   = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32);
      image[255:128] = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32 + 16);
      for (int slot = 0; slot < SbPerWord; slot++) begin
        int sb;
        sb_entry_t entry;
        sb_entry_t expect_entry;
        sb = word * SbPerWord + slot;
        if (sb >= NumBlocks) continue;
        entry = sb_entry_t'(image[slot*EntryBits+:EntryBits]);
        expect_entry = ref_tab[sb];
        expect_entry.valid_count = entry.valid_count;
        if ((entry != expect_entry) || (image[SbPerWord*EntryBits+slot] !=
            ((ref_tab[sb].state == SB_OPEN) && !ref_tab[sb].left_open))) begin
          if (mismatches < 4) begin
            fail($sformatf("%s: image holds sb %0d as %p with tag %0d, table %p", what, sb, entry,
                           image[SbPerWord*EntryBits+slot], ref_tab[sb]));
          end
          mismatches++;
        end
      end
    end
  endtask

  task automatic check_all(input string what);
    drain(what);
    check_scan(what, 1'b1);
    check_free(what);
    check_records(what);
    check_errors(what);
  endtask

  // Entries of the L2P table in DRAM that name each superblock, which a load counts
  int l2p_count[NumBlocks];

  // Fill an L2P table of random capacity with entries that are unmapped, lost or name random
  // superblocks, and count them per superblock
  task automatic write_random_l2p();
    int capacity;
    capacity = 1 + $urandom_range(300);
    cfg.capacity = LbaW'(capacity);
    cfg.l2p_base = L2pBase + (AxiAddrW'($urandom_range(15)) << 16);
    foreach (l2p_count[sb]) l2p_count[sb] = 0;
    for (int beat = 0; beat < (capacity + 3) / 4 + 1; beat++) begin
      logic [AxiDataW-1:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        l2p_entry_t entry;
        int sb;
        int kind;
        sb = $urandom_range(NumBlocks - 1);
        kind = $urandom_range(9);
        entry = (kind == 0) ? L2pUnmapped : (kind == 1) ? L2pLost : random_entry(sb);
        data[lane*EntryW+:EntryW] = entry;
        if ((kind > 1) && (beat * 4 + lane < capacity)) l2p_count[sb]++;
      end
      u_dram.poke(cfg.l2p_base + AxiAddrW'(beat) * 16, data);
    end
    $display("[%0d] L2P table of %0d entries at %h", cycle, capacity, cfg.l2p_base);
  endtask

  // A load takes each valid count from the L2P table, not from the image
  task automatic expect_counted();
    for (int sb = 0; sb < NumBlocks; sb++) begin
      ref_tab[sb].valid_count = ValidCountW'(l2p_count[sb]);
      vc_shadow[sb] = l2p_count[sb];
    end
  endtask

  // Build one random image, load it and compare
  task automatic load_random_image(input string what);
    int marked;
    int unmarked;
    int reopened;
    int open_sb;
    marked = 0;
    unmarked = 0;
    reopened = 0;
    open_sb = 0;
    for (int word = 0; word < int'(SbWords); word++) begin
      logic [SbWordW-1:0] image;
      image = '0;
      for (int slot = 0; slot < SbPerWord; slot++) begin
        int sb;
        sb_entry_t entry;
        bit image_tag;
        sb = word * SbPerWord + slot;
        entry.valid_count = ValidCountW'($urandom_range(5000));
        entry.erase_count = EraseCountW'($urandom_range(3));
        entry.state = sb_state_e'($urandom_range(5));
        if ($urandom_range(2) == 0) entry.state = SB_FREE;

        // Take one tagged open superblock and the tags from the random counts, so that the
        // image draws no more random numbers than before
        if (sb == 0) open_sb = int'(entry.valid_count) % NumBlocks;
        if (sb == open_sb) entry.state = SB_OPEN;
        entry.refresh = 1'($urandom);
        entry.fail_flag = 1'($urandom);
        entry.unprotected = 1'($urandom);

        // A relocating superblock was left open by an earlier load when a bit of its count says
        // so, which draws no random number either
        entry.left_open = (entry.state == SB_RELOCATING) && entry.valid_count[1];
        image[slot*EntryBits+:EntryBits] = entry;
        image[SbPerWord*EntryBits+slot] = (sb == open_sb) || entry.valid_count[0];
        image_tag = (entry.state == SB_OPEN) && image[SbPerWord*EntryBits+slot];

        // A load restarts a relocation, from open for a superblock left open, and marks an open
        // superblock left open and unprotected. The record of a superblock tagged open in the
        // image counts more unprotected stripes than its list holds.
        if (entry.state == SB_RELOCATING) begin
          entry.state = entry.left_open ? SB_OPEN : SB_CLOSED;
          if (entry.left_open && (sb < NumBlocks)) reopened++;
        end
        if (entry.state == SB_OPEN) begin
          entry.left_open   = 1'b1;
          entry.unprotected = 1'b1;
        end
        if (sb < NumBlocks) begin
          ref_tab[sb]   = entry;
          vc_shadow[sb] = int'(entry.valid_count);
          if (image_tag) begin
            logic [SbRecordBytes*8-1:0] value;
            value = get_ref_rec(sb);
            value[UnprotCountW-1:0] = UnprotCountW'(UnprotListMax + 1);
            ref_rec[sb] = value;
            marked++;
          end else if (entry.left_open) begin
            void'(get_ref_rec(sb));
            unmarked++;
          end
        end
      end
      u_dram.poke(cfg.table_base + AxiAddrW'(word) * 32, image[127:0]);
      u_dram.poke(cfg.table_base + AxiAddrW'(word) * 32 + 16, image[255:128]);
    end
    write_random_l2p();
    table_command(TBL_LOAD);
    if (!table_ready) fail($sformatf("%s: table not ready after a load", what));
    expect_counted();
    check_scan(what, 1'b1);
    check_free(what);
    check_records(what);
    $display(
        "[%0d] %s: %0d tagged and %0d untagged superblocks left open, %0d of them relocating, records checked",
        cycle, what, marked, unmarked, reopened);
    if (marked == 0) fail($sformatf("%s: the image left no tagged superblock open", what));
    if ((NumBlocks >= 64) && (reopened == 0)) begin
      fail($sformatf("%s: the image held no relocating superblock left open", what));
    end
  endtask

  function automatic l2p_entry_t random_entry(int sb);
    l2p_entry_t entry;
    entry.die = DieW'($urandom_range(NumDies - 1));
    entry.block = BlockW'(sb);
    entry.page = PageW'($urandom);
    entry.sector = SectorW'($urandom);
    return entry;
  endfunction

  function automatic int pick(int span_first, int span_count);
    return span_first + $urandom_range(span_count - 1);
  endfunction

  // One phase of random traffic over every port
  task automatic random_phase(input string what, input int ops);
    int order[NumBlocks];
    int erase_count_set;
    int claim_first;
    int claim_span;
    int erase_first;
    int hot_span;
    int written[$];

    // Split the superblocks: erases alone, claims and flags together
    for (int sb = 0; sb < NumBlocks; sb++) order[sb] = sb;
    for (int index = NumBlocks - 1; index > 0; index--) begin
      int other;
      int value;
      other = $urandom_range(index);
      value = order[index];
      order[index] = order[other];
      order[other] = value;
    end
    erase_count_set = (NumBlocks >= 64) ? 12 : 2;
    erase_first = 0;
    claim_first = erase_count_set;
    claim_span = (NumBlocks >= 64) ? 24 : (NumBlocks - erase_count_set);
    hot_span = (NumBlocks >= 64) ? 32 : NumBlocks;

    for (int index = 0; index < ops * 4; index++) begin
      l2p_entry_t old_entry;
      l2p_entry_t new_entry;
      int old_sb;
      int new_sb;
      old_sb = ($urandom_range(3) == 0) ? $urandom_range(NumBlocks - 1) :
          order[$urandom_range(hot_span-1)];
      new_sb = ($urandom_range(3) == 0) ? $urandom_range(NumBlocks - 1) :
          order[$urandom_range(hot_span-1)];
      old_entry = ($urandom_range(5) == 0) ? L2pLost : L2pUnmapped;
      new_entry = ($urandom_range(5) == 0) ? L2pLost : L2pUnmapped;
      if ((vc_shadow[old_sb] > 0) && ($urandom_range(2) != 0)) begin
        old_entry = random_entry(old_sb);
        vc_shadow[old_sb]--;
      end
      if ($urandom_range(3) != 0) begin
        new_entry = random_entry(new_sb);
        vc_shadow[new_sb]++;
      end
      vc_jobs.push_back(change_of(old_entry, new_entry));
    end

    for (int index = 0; index < ops / 2; index++) begin
      claim_pair_t job;
      int sb;
      sb = order[pick(claim_first, claim_span)];
      job.use0 = 1'b1;
      job.claim0 = '{
          sb: BlockW'(sb),
          from_state: sb_state_e'($urandom_range(3)),
          to_state: sb_state_e'($urandom_range(4))
      };
      if ($urandom_range(2) == 0) begin
        job.claim0.from_state = SB_FREE;
        job.claim0.to_state   = SB_OPEN;
      end
      job.use1   = ($urandom_range(2) != 0);
      job.claim1 = job.claim0;
      if ($urandom_range(1) == 0) begin
        job.claim1.sb = BlockW'(order[pick(claim_first, claim_span)]);
      end else begin
        races_seen++;
      end
      if ($urandom_range(4) == 0) begin
        job.use0 = 1'b0;
      end
      if (!job.use0 && !job.use1) job.use0 = 1'b1;
      claim_jobs.push_back(job);
    end

    for (int index = 0; index < ops / 4; index++) begin
      sb_flag_t item;
      item.sb   = BlockW'(order[pick(claim_first, claim_span)]);
      item.flag = sb_flag_e'($urandom_range(3));
      if ($urandom_range(1) == 0) flag_jobs0.push_back(item);
      else flag_jobs1.push_back(item);
    end

    for (int index = 0; index < erase_count_set; index++) begin
      erase_cpl_t item;
      item.block = BlockW'(order[erase_first+index]);
      item.die = DieW'($urandom_range(MaxDies - 1));
      item.ok = ($urandom_range(4) != 0);
      erase_jobs.push_back(item);
    end

    // Beats, some read back at once, some offered together with their query
    for (int index = 0; index < ops / 2; index++) begin
      p2l_op_t item;
      item = '0;
      item.beat.stream = stream_e'($urandom_range(1));
      item.beat.sb = BlockW'($urandom_range(NumBlocks - 1));
      item.beat.page_seq = PageSeqW'($urandom_range(StageSeqSpan - 1));
      item.beat.lba = {$urandom, $urandom, $urandom, $urandom};
      item.with_next = ($urandom_range(2) == 0);
      p2l_jobs.push_back(item);
      if ($urandom_range(2) == 0) begin
        p2l_op_t follow;
        follow = '0;
        follow.is_query = 1'b1;
        follow.query.stream = item.beat.stream;
        follow.query.page_seq = item.beat.page_seq;
        p2l_jobs.push_back(follow);
      end else if ($urandom_range(3) == 0) begin
        p2l_op_t follow;
        follow = '0;
        follow.is_query = 1'b1;
        follow.query.stream = stream_e'($urandom_range(1));
        follow.query.page_seq = PageSeqW'($urandom_range(StageSeqSpan - 1));
        p2l_jobs.push_back(follow);
      end
    end

    // Records of superblocks that see no erase in this phase
    for (int index = 0; index < ops / 4; index++) begin
      sb_rec_req_t item;
      item.sb = BlockW'(order[pick(claim_first, claim_span)]);
      item.write = ($urandom_range(1) == 0);
      for (int chunk = 0; chunk < SbRecordBytes / 4; chunk++) begin
        item.record[chunk*32+:32] = $urandom;
      end
      if (item.write) written.push_back(int'(item.sb));
      rec_jobs.push_back(item);
    end

    for (int index = 0; index < 2; index++) begin
      summary_req_t item;
      item.stream = stream_e'($urandom_range(1));
      item.sb = BlockW'($urandom_range(NumBlocks - 1));
      item.summary_page = PageW'($urandom_range(2));
      item.data_pages = PageSeqW'($urandom_range(StageSeqSpan - 1));
      if ($urandom_range(3) == 0) item.data_pages = PageSeqW'((int'(item.summary_page) + 1) * 1024);
      item.handle_base = HandleW'(16 + index * 8 + $urandom_range(3) * 32);
      sum_jobs.push_back(item);
    end

    $display("[%0d] %s: %0d changes, %0d claim pairs, %0d beats and queries, %0d records", cycle,
             what, vc_jobs.size(), claim_jobs.size(), p2l_jobs.size(), rec_jobs.size());
  endtask

  // Copies sent right after fresh beats of their own page, which must land first
  task automatic copy_race(input string what);
    for (int round = 0; round < 4; round++) begin
      summary_req_t item;
      int beats;
      item.stream = stream_e'($urandom_range(1));
      item.sb = BlockW'($urandom_range(NumBlocks - 1));
      item.summary_page = PageW'($urandom_range(1));
      item.data_pages = PageSeqW'((int'(item.summary_page) + 1) * 1024);
      item.handle_base = HandleW'(400 + round * 4);
      beats = 1 + $urandom_range(3);
      for (int beat = 0; beat < beats; beat++) begin
        p2l_op_t fresh;
        fresh = '0;
        fresh.gate = 1'b1;
        fresh.beat.stream = item.stream;
        fresh.beat.page_seq = PageSeqW'(int'(item.summary_page) * 1024 + $urandom_range(1023));
        fresh.beat.lba = {$urandom, $urandom, $urandom, $urandom};
        p2l_jobs.push_back(fresh);
      end
      sum_gate += beats;
      sum_jobs.push_back(item);
      drain(what);
    end
  endtask

  task automatic clear_traffic();
    vc_jobs.delete();
    claim_jobs.delete();
    flag_jobs0.delete();
    flag_jobs1.delete();
    erase_jobs.delete();
    p2l_jobs.delete();
    rec_jobs.delete();
    sum_jobs.delete();
    claim_acc0.delete();
    claim_acc1.delete();
    rec_exp.delete();
    query_exp.delete();
    sum_exp.delete();
    sum_snap.delete();
    err_exp.delete();
    err_skipped = 0;
    drop_base = 0;
    query_wait_answer = 1'b0;
    sum_gate = 0;
  endtask

  // Work in flight at a reset is lost, so the model takes DRAM as it is afterwards
  task automatic apply_reset(input int cycles, input bit first_cycle_traffic);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    clear_traffic();
    ref_rec.delete();
    ref_stage.delete();
    ref_reset_table();
    u_dram.rd_err_addr.delete();
    u_dram.rd_err_id.delete();
    // Offer work on every input port in the first cycle after reset ends
    if (first_cycle_traffic) begin
      p2l_op_t item;
      claim_pair_t pair;
      in_rate = 100;
      item = '0;
      item.beat.stream = STREAM_HOST;
      item.beat.page_seq = 20'd5;
      item.beat.lba = {4{32'h0B0B_0B0B}};
      item.with_next = 1'b1;
      p2l_jobs.push_back(item);
      item.is_query = 1'b1;
      item.query.stream = STREAM_HOST;
      item.query.page_seq = 20'd5;
      p2l_jobs.push_back(item);
      rec_jobs.push_back('{sb: 2, write: 1'b0, record: '0});
      for (int index = 0; index < 3; index++) begin
        vc_jobs.push_back(change_of(L2pUnmapped, random_entry(index)));
        vc_shadow[index]++;
      end
      pair = '0;
      pair.use0 = 1'b1;
      pair.claim0 = '{sb: 1, from_state: SB_FREE, to_state: SB_OPEN};
      pair.use1 = 1'b1;
      pair.claim1 = pair.claim0;
      claim_jobs.push_back(pair);
      flag_jobs0.push_back('{sb: 0, flag: SF_FAIL});
    end
    rst_n <= 1'b1;
  endtask

  task automatic check_after_reset(input string what);
    if (table_ready || table_busy || free_cand_valid || (free_count != '0) || scan_valid ||
        claim_rsp_valid[0] || claim_rsp_valid[1] || answer_valid || rec_rsp_valid ||
        sum_done_valid || err_valid || dram_ar_valid || dram_aw_valid || buf_aw_valid) begin
      fail($sformatf("%s: outputs not idle after reset", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  task automatic directed_claims();
    claim_pair_t job;
    $display("[%0d] directed: claims, races and erase results", cycle);
    job = '0;
    job.use0 = 1'b1;
    job.claim0 = '{sb: 0, from_state: SB_FREE, to_state: SB_OPEN};
    claim_jobs.push_back(job);
    claim_jobs.push_back(job);
    job.use1 = 1'b1;
    job.claim0.sb = 1;
    job.claim1 = job.claim0;
    claim_jobs.push_back(job);
    job.claim0 = '{sb: 1, from_state: SB_OPEN, to_state: SB_CLOSED};
    job.claim1 = '{sb: 1, from_state: SB_OPEN, to_state: SB_CLOSED};
    claim_jobs.push_back(job);
    drain("directed claims");
    if (claims_granted != 3 || claims_refused != 3) begin
      fail($sformatf(
           "directed claims: %0d granted and %0d refused, expected 3 and 3",
           claims_granted,
           claims_refused
           ));
    end
    erase_jobs.push_back('{die: 8'd3, block: 0, ok: 1'b1});
    erase_jobs.push_back('{die: 8'd5, block: 1, ok: 1'b0});
    flag_jobs0.push_back('{sb: 2, flag: SF_REFRESH});
    flag_jobs1.push_back('{sb: 3, flag: SF_UNPROTECTED});
    check_all("directed erase");
  endtask

  task automatic directed_staging();
    p2l_op_t item;
    summary_req_t copy;
    $display("[%0d] directed: P2L read-back, records and a partial summary page", cycle);
    item = '0;
    item.beat.stream = STREAM_GC;
    item.beat.page_seq = 20'd7;
    item.beat.lba = {32'd4, 32'd3, 32'd2, 32'd1};
    item.with_next = 1'b1;
    p2l_jobs.push_back(item);
    item.is_query = 1'b1;
    item.query.stream = STREAM_GC;
    item.query.page_seq = 20'd7;
    p2l_jobs.push_back(item);
    item = '0;
    item.beat.stream = STREAM_GC;
    item.beat.page_seq = 20'd7;
    item.beat.lba = {32'd8, 32'd7, 32'd6, 32'd5};
    p2l_jobs.push_back(item);
    item.is_query = 1'b1;
    item.query.stream = STREAM_GC;
    item.query.page_seq = 20'd7;
    p2l_jobs.push_back(item);
    rec_jobs.push_back('{sb: 4, write: 1'b1, record: {32{32'hA5A5_0004}}});
    rec_jobs.push_back('{sb: 4, write: 1'b0, record: '0});
    copy = '{
        stream: STREAM_GC,
        sb: 5,
        data_pages: 20'd300,
        summary_page: 10'd0,
        handle_base: 20'd100
    };
    sum_jobs.push_back(copy);
    copy = '{
        stream: STREAM_HOST,
        sb: 6,
        data_pages: 20'd1500,
        summary_page: 10'd1,
        handle_base: 20'd200
    };
    sum_jobs.push_back(copy);
    copy = '{
        stream: STREAM_HOST,
        sb: 6,
        data_pages: 20'd1500,
        summary_page: 10'd2,
        handle_base: 20'd300
    };
    sum_jobs.push_back(copy);
    check_all("directed staging");
  endtask

  // Request a copy while the last beat of its page waits behind a stalled staging write
  task automatic directed_copy_order();
    p2l_op_t item;
    longint unsigned start;
    int copies_before;
    int waits_before;
    $display("[%0d] directed: summary request offered with a waiting beat of its page", cycle);
    in_rate = 100;
    u_dram.ready_pct = 0;
    copies_before = copies_checked;
    waits_before = copy_waits_seen;

    // Queue two beats, the second one stays offered while the first is held
    item = '0;
    item.beat.stream = STREAM_HOST;
    item.beat.page_seq = 20'd19;
    item.beat.lba = {32'h57, 32'h56, 32'h55, 32'h54};
    p2l_jobs.push_back(item);
    item.beat.page_seq = 20'd20;
    item.beat.lba = {32'h5B, 32'h5A, 32'h59, 32'h58};
    p2l_jobs.push_back(item);

    start = cycle;
    while (!(p2l_valid && !p2l_ready && (p2l.page_seq == 20'd20))) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        fail("copy order: the second beat was never held back");
        return;
      end
    end

    // Offer the copy of page 0 while that beat still waits
    sum_jobs.push_back('{stream: STREAM_HOST, sb: 1, data_pages: 20'd21, summary_page: 10'd0,
                       handle_base: 20'd440});
    wait_cycles(40);
    u_dram.ready_pct = 70;
    drain("copy order");
    if (copies_checked != copies_before + 1) fail("copy order: the copy was not checked");
    if (copy_waits_seen == waits_before) fail("copy order: the request never met a waiting beat");
  endtask

  // Fail a query's read a few times, short of giving up, and once past it
  task automatic directed_query_retry();
    p2l_op_t item;
    err_entry_t axi_err;
    int retries_before;
    $display("[%0d] directed: P2L query reads that fail and are read again", cycle);
    axi_err = '{src: ERR_SRC_META, code: ERR_AXI, info: '0};
    retries_before = query_retries_seen;
    for (int fails = 1; fails <= QueryAttempts; fails++) begin
      item = '0;
      item.beat.stream = STREAM_HOST;
      item.beat.page_seq = 20'(40 + fails);
      item.beat.lba = {32'(fails), 32'h0C0C_0000, 32'h0B0B_0000, 32'h0A0A_0000};
      p2l_jobs.push_back(item);
      drain("query retry beat");
      u_dram.rd_fail_next[stage_addr(int'(STREAM_HOST), 40 + fails)] = fails;
      for (int index = 0; index < fails; index++) err_exp.push_back(axi_err);
      item.is_query = 1'b1;
      item.query.stream = STREAM_HOST;
      item.query.page_seq = 20'(40 + fails);
      p2l_jobs.push_back(item);
      drain($sformatf("query with %0d failed reads", fails));
    end
    if (query_retries_seen != retries_before + int'(QueryAttempts)) begin
      fail("query retry: not every query met its failures");
    end
    check_errors("query retries");
    restart_error_check();
    u_dram.rd_fail_next.delete();
  endtask

  // A save must not end while a record write accepted before it waits for its response, because
  // the image would then name the superblock closed while DRAM still holds its old record
  task automatic directed_save_waits_record();
    logic [SbRecordBytes*8-1:0] value;
    longint unsigned start;
    int sb;
    $display("[%0d] directed: a save waits for the response of a record write", cycle);
    sb = NumBlocks / 2;
    value = {32{32'h5A5A_0000 | 32'(sb)}};
    u_dram.hold_b_id = RecordWriteId;
    u_dram.hold_b = 1'b1;
    rec_jobs.push_back('{sb: BlockW'(sb), write: 1'b1, record: value});
    while ((rec_jobs.size() != 0) || rec_valid) begin
      @(posedge clk);
    end
    if (dram_record(sb) == value) fail("record written before its response was sent");
    @(posedge clk);
    table_cmd_valid <= 1'b1;
    table_cmd <= TBL_SAVE;
    @(posedge clk);
    table_cmd_valid <= 1'b0;

    // Leave time for every image burst to be answered
    start = cycle;
    while (cycle - start < 2000 + ImageBurstsTb * 200) begin
      @(posedge clk);
      if (table_done) begin
        fail("table save ended while a record write had no response");
        break;
      end
    end
    if (!table_busy) fail("table save not busy while a record write had no response");
    if (u_dram.awq.size() != 0) fail("image writes still unsent after the wait");
    foreach (u_dram.bq[index]) begin
      if (u_dram.bq[index].id != RecordWriteId) fail("an image write still waits for its response");
    end
    u_dram.hold_b = 1'b0;
    start = cycle;
    while (!table_done) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("table save did not end after the record write was answered");
        break;
      end
    end
    if (dram_record(sb) != value) fail("record not in DRAM when the save ended");
    else records_checked++;
  endtask

  task automatic directed_errors();
    p2l_op_t item;
    err_entry_t axi_err;
    $display("[%0d] directed: AXI errors on every path", cycle);
    axi_err = '{src: ERR_SRC_META, code: ERR_AXI, info: '0};
    u_dram.rd_err_pct = 100;
    u_dram.wr_err_pct = 0;
    err_exp.push_back(axi_err);
    rec_jobs.push_back('{sb: BlockW'(NumBlocks - 1), write: 1'b0, record: '0});
    drain("record read error");
    item = '0;
    item.is_query = 1'b1;
    item.query.stream = STREAM_HOST;
    item.query.page_seq = 20'd3;
    for (int index = 0; index < QueryAttempts; index++) err_exp.push_back(axi_err);
    p2l_jobs.push_back(item);
    drain("query error");
    for (int index = 0; index < ImageBurstsTb; index++) err_exp.push_back(axi_err);
    table_command(TBL_LOAD);
    if (table_ready) fail("table ready after a load that failed");
    u_dram.rd_err_pct = 0;
    u_dram.wr_err_pct = 100;
    item = '0;
    item.beat.stream = STREAM_HOST;
    item.beat.page_seq = 20'd11;
    err_exp.push_back(axi_err);
    p2l_jobs.push_back(item);
    drain("staging write error");
    u_dram.wr_err_pct = 0;
    // Every write of a summary copy fails while the log drains slowly, so entries are dropped
    err_ready_pct = 5;
    u_buf.wr_err_pct = 100;
    sum_skip_data = 1'b1;
    for (int index = 0; index < 1024 / 8; index++) err_exp.push_back(axi_err);
    sum_jobs.push_back('{stream: STREAM_HOST, sb: 0, data_pages: 20'd100, summary_page: 10'd0,
                       handle_base: 20'd500});
    drain("summary write errors");
    u_buf.wr_err_pct = 0;
    sum_skip_data = 1'b0;
    err_ready_pct = 90;
    wait_cycles(200);
    if (int'(dut.drop_count_q) == 0) fail("no error entry was dropped");
    if (err_logged < 3) fail($sformatf("only %0d AXI errors logged", err_logged));
    ref_stage.delete();
    check_errors("directed errors");
    restart_error_check();
    u_dram.rd_err_addr.delete();
    u_dram.rd_err_id.delete();
    table_command(TBL_INIT);
    ref_reset_table();
  endtask

  // The write-through of an open is sent again until DRAM takes it, with each failure logged,
  // and the claim's answer waits for the good response
  task automatic directed_sync_retry();
    claim_pair_t job;
    err_entry_t axi_err;
    logic [AxiAddrW-1:0] word_addr;
    logic [SbWordW-1:0] image;
    sb_entry_t opened;
    int sb;
    int failures;
    longint unsigned start;
    $display("[%0d] directed: an image write-through that fails six times", cycle);
    axi_err = '{src: ERR_SRC_META, code: ERR_AXI, info: '0};
    table_command(TBL_INIT);
    ref_reset_table();
    check_save("save before a failing write-through");
    sb = int'(NumBlocks) - 2;
    failures = 6;
    word_addr = cfg.table_base + AxiAddrW'(sb / SbPerWord) * 32;
    u_dram.wr_fail_next[word_addr] = failures;
    for (int index = 0; index < failures; index++) err_exp.push_back(axi_err);
    job = '0;
    job.use0 = 1'b1;
    job.claim0 = '{sb: BlockW'(sb), from_state: SB_FREE, to_state: SB_OPEN};
    claim_jobs.push_back(job);
    start = cycle;
    while (!claim_rsp_valid[0]) begin
      @(posedge clk);
      if (cycle - start > 50000) begin
        fail("write-through: no claim answer after the failures");
        break;
      end
    end
    if (u_dram.wr_fail_next[word_addr] != 0) begin
      fail($sformatf("write-through: claim answered with %0d failures still to come",
                     u_dram.wr_fail_next[word_addr]));
    end
    image[127:0]   = u_dram.peek(word_addr);
    image[255:128] = u_dram.peek(word_addr + 16);
    opened = sb_entry_t'(image[(sb%SbPerWord)*EntryBits+:EntryBits]);
    if (opened.state != SB_OPEN) begin
      fail("write-through: claim answered before the image showed the superblock open");
    end
    drain("failing write-through");
    check_live_image("image after a failing write-through");
    wait_cycles(200);
    check_errors("failing write-through");
    $display("[%0d] write-through failed %0d times, then held the open until DRAM took it",
             cycle, failures);
    u_dram.wr_fail_next.delete();
    restart_error_check();
  endtask

  // Fill an L2P table whose entries name superblocks in runs of 1 to max_run entries, as a
  // table written in order looks, and count them per superblock
  task automatic write_run_l2p(input int capacity, input int max_run);
    int sb;
    int run_left;
    cfg.capacity = LbaW'(capacity);
    cfg.l2p_base = L2pBase;
    foreach (l2p_count[index]) l2p_count[index] = 0;
    run_left = 0;
    sb = 0;
    for (int beat = 0; beat < (capacity + 3) / 4; beat++) begin
      logic [AxiDataW-1:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        if (run_left == 0) begin
          sb = $urandom_range(NumBlocks - 1);
          run_left = 1 + $urandom_range(max_run - 1);
        end
        run_left--;
        if ($urandom_range(99) == 0) begin
          data[lane*EntryW+:EntryW] = L2pUnmapped;
        end else begin
          data[lane*EntryW+:EntryW] = random_entry(sb);
          if (beat * 4 + lane < capacity) l2p_count[sb]++;
        end
      end
      u_dram.poke(cfg.l2p_base + AxiAddrW'(beat) * 16, data);
    end
  endtask

  longint unsigned count_begin;
  longint unsigned count_end;

  always @(posedge clk) begin
    if (dut.count_start) count_begin <= cycle;
    if (dut.count_busy) count_end <= cycle + 1;
  end

  // Time the count of a load at a fixed DRAM latency of 120 cycles, with the L2P table in runs
  // and in single entries
  task automatic directed_count_rate();
    int capacity;
    int max_run[2];
    string label[2];
    real per_entry;
    $display("[%0d] directed: the rate of the count of a load", cycle);
    capacity = 32768;
    max_run = '{512, 1};
    label = '{"runs", "single"};
    u_dram.ready_pct = 100;
    u_dram.valid_pct = 100;
    u_dram.min_latency = 120;
    u_dram.max_latency = 120;
    for (int pass = 0; pass < 2; pass++) begin
      table_command(TBL_INIT);
      ref_reset_table();
      check_save($sformatf("save before a timed load, %s", label[pass]));
      write_run_l2p(capacity, max_run[pass]);
      table_command(TBL_LOAD);
      if (!table_ready) fail($sformatf("timed load, %s: table not ready", label[pass]));
      expect_counted();
      check_scan($sformatf("timed load, %s", label[pass]), 1'b1);
      per_entry = real'(count_end - count_begin) / real'(capacity);
      $display("MEASURE meta_load_count_cycles_per_entry_%s=%0.3f", label[pass], per_entry);
      if ((pass == 0) && (per_entry > 0.3)) begin
        fail($sformatf("count of a table in runs took %0.3f cycles an entry", per_entry));
      end
    end
    u_dram.min_latency = 2;
    u_dram.max_latency = 40;
    table_command(TBL_INIT);
    ref_reset_table();
  endtask

  // A save that ends with an image write error leaves no image to write through to
  task automatic directed_failed_save();
    claim_pair_t job;
    err_entry_t axi_err;
    int unsigned bursts;
    $display("[%0d] directed: no write-through after a save with an image write error", cycle);
    axi_err = '{src: ERR_SRC_META, code: ERR_AXI, info: '0};
    table_command(TBL_INIT);
    ref_reset_table();
    u_dram.wr_fail_next[cfg.table_base] = 1;
    err_exp.push_back(axi_err);
    table_command(TBL_SAVE);
    bursts = u_dram.wr_bursts;
    job = '0;
    job.use0 = 1'b1;
    job.claim0 = '{sb: BlockW'(NumBlocks - 3), from_state: SB_FREE, to_state: SB_OPEN};
    claim_jobs.push_back(job);
    drain("claim after a failed save");
    wait_cycles(200);
    if (u_dram.wr_bursts != bursts) begin
      fail($sformatf("%0d writes after a save that failed", u_dram.wr_bursts - bursts));
    end
    check_errors("claim after a failed save");
    u_dram.wr_fail_next.delete();
    restart_error_check();
  endtask

  // Set the unprotected count in beat 0 of a record in DRAM and in the model
  task automatic set_record_count(input int sb, input int count);
    logic [AxiDataW-1:0] beat;
    beat = u_dram.peek(record_addr(sb, 0));
    beat[UnprotCountW-1:0] = UnprotCountW'(count);
    u_dram.poke(record_addr(sb, 0), beat);
    ref_rec[sb] = dram_record(sb);
  endtask

  // Load the saved image and compare readiness, records and the log with the model
  task automatic load_with_marks(input string what, input bit expect_ready);
    table_command(TBL_LOAD);
    if (table_ready != expect_ready) begin
      fail($sformatf("%s: table ready %0d after the load, expected %0d", what, table_ready,
                     expect_ready));
    end
    if (expect_ready) begin
      expect_counted();
      check_scan(what, 1'b1);
    end
    check_records(what);
    wait_cycles(200);
    check_errors(what);
    $display("[%0d] %s: table ready %0d, records checked", cycle, what, table_ready);
    restart_error_check();
  endtask

  // Superblocks open at a save are tagged whatever the parity slots hold, and a load marks each
  // one. A mark's read and write that fail are retried up to four times each, and a mark that
  // still fails leaves the table not ready.
  task automatic directed_open_marks();
    claim_pair_t job;
    err_entry_t axi_err;
    int open_sb[3];
    $display("[%0d] directed: open superblocks at a save, and marks that fail", cycle);
    axi_err = '{src: ERR_SRC_META, code: ERR_AXI, info: '0};
    table_command(TBL_INIT);
    ref_reset_table();
    open_sb = '{1, 2, NumBlocks - 1};
    foreach (open_sb[index]) begin
      job = '0;
      job.use0 = 1'b1;
      job.claim0 = '{sb: BlockW'(open_sb[index]), from_state: SB_FREE, to_state: SB_OPEN};
      claim_jobs.push_back(job);
    end
    drain("claims before the save");
    check_save("save with open superblocks");

    // Loaded entries stay open and are marked left open and unprotected
    foreach (open_sb[index]) begin
      ref_tab[open_sb[index]].left_open   = 1'b1;
      ref_tab[open_sb[index]].unprotected = 1'b1;
    end

    // Reads of one mark and writes of another fail three times, then succeed
    u_dram.rd_err_poison = 1'b1;
    u_dram.rd_fail_next[record_addr(open_sb[0], 0)] = 3;
    u_dram.wr_fail_next[record_addr(open_sb[1], 0)] = 3;
    for (int index = 0; index < 6; index++) err_exp.push_back(axi_err);
    foreach (open_sb[index]) set_record_count(open_sb[index], 0);
    foreach (open_sb[index]) begin
      logic [SbRecordBytes*8-1:0] value;
      value = ref_rec[open_sb[index]];
      value[UnprotCountW-1:0] = UnprotCountW'(UnprotListMax + 1);
      ref_rec[open_sb[index]] = value;
    end
    load_with_marks("marks retried", 1'b1);

    // Four failed writes, then four failed reads, leave the record as it was
    set_record_count(open_sb[0], 0);
    u_dram.wr_fail_next[record_addr(open_sb[0], 0)] = 4;
    for (int index = 0; index < 4; index++) err_exp.push_back(axi_err);
    load_with_marks("mark write failed", 1'b0);
    u_dram.rd_fail_next[record_addr(open_sb[0], 0)] = 4;
    for (int index = 0; index < 4; index++) err_exp.push_back(axi_err);
    load_with_marks("mark read failed", 1'b0);

    // A load without errors then marks it
    begin
      logic [SbRecordBytes*8-1:0] value;
      value = ref_rec[open_sb[0]];
      value[UnprotCountW-1:0] = UnprotCountW'(UnprotListMax + 1);
      ref_rec[open_sb[0]] = value;
    end
    load_with_marks("load after failed marks", 1'b1);
    u_dram.rd_err_poison = 1'b0;
    u_dram.rd_fail_next.delete();
    u_dram.wr_fail_next.delete();
    u_dram.rd_err_addr.delete();
    u_dram.rd_err_id.delete();

    // GC claims a superblock left open from open to relocating, and the image word keeps it
    // left open and unprotected, without a tag
    job = '0;
    job.use1 = 1'b1;
    job.claim1 = '{sb: BlockW'(open_sb[2]), from_state: SB_OPEN, to_state: SB_RELOCATING};
    claim_jobs.push_back(job);
    drain("claim of a superblock left open");
    if (ref_tab[open_sb[2]].state != SB_RELOCATING) begin
      fail($sformatf("claim of superblock %0d left open was refused", open_sb[2]));
    end
    while (dut.u_table.sync_busy) @(posedge clk);
    begin
      logic [SbWordW-1:0] image;
      sb_entry_t entry;
      int word;
      int slot;
      word = open_sb[2] / SbPerWord;
      slot = open_sb[2] % SbPerWord;
      image[127:0] = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32);
      image[255:128] = u_dram.peek(cfg.table_base + AxiAddrW'(word) * 32 + 16);
      entry = sb_entry_t'(image[slot*EntryBits+:EntryBits]);
      if (entry.state != SB_RELOCATING || !entry.left_open || !entry.unprotected ||
          image[SbPerWord*EntryBits+slot]) begin
        fail($sformatf("image holds superblock %0d as %p with tag %0d after its claim",
                       open_sb[2], entry, image[SbPerWord*EntryBits+slot]));
      end
    end

    // A reset during its relocation loads it open again, left open and unprotected, and leaves
    // its record unmarked, because no stream placed into it since the first load
    set_record_count(open_sb[2], 0);
    ref_tab[open_sb[2]].state = SB_OPEN;
    load_with_marks("load of a superblock left open and relocating", 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int phases;
    int ops;
    seed = 0;
    // The simulator seed drives the test unless +seed= overrides it
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("phases=%d", phases)) phases = 3;
    if (!$value$plusargs("ops=%d", ops)) ops = (NumBlocks >= 64) ? 160 : 120;
    cycle = 0;
    cycle_limit = 3000000;
    errors = 0;
    err_logged = 0;
    err_skipped = 0;
    drop_base = 0;
    candidates_checked = 0;
    claims_granted = 0;
    claims_refused = 0;
    races_seen = 0;
    copies_checked = 0;
    queries_checked = 0;
    query_retries_seen = 0;
    records_checked = 0;
    copy_waits_seen = 0;
    test_done = 1'b0;
    in_rate = 70;
    out_ready_pct = 70;
    err_ready_pct = 90;
    sum_skip_data = 1'b0;
    query_wait_answer = 1'b0;
    sum_gate = 0;
    table_cmd_valid = 1'b0;
    table_cmd = TBL_INIT;
    cfg = '0;
    cfg.record_base = RecordBase + (AxiAddrW'($urandom_range(15)) << 20);
    cfg.staging_base = StagingBase + (AxiAddrW'($urandom_range(15)) << 24);
    cfg.table_base = TableBase + (AxiAddrW'($urandom_range(15)) << 16);
    cfg.buffer_base = BufferBase + (AxiAddrW'($urandom_range(15)) << 24);
    ref_reset_table();
    $display("meta test: %0d superblocks in %0d words, first draw %0d", NumBlocks, SbWords,
             $urandom_range(9999));

    wait_cycles(5);
    check_after_reset("power-on reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check_after_reset("first cycle after reset");

    $display("[%0d] directed: table init", cycle);
    table_command(TBL_INIT);
    if (!table_ready) fail("table not ready after init");
    check_scan("init", 1'b1);
    check_free("init");

    directed_claims();
    directed_staging();
    directed_copy_order();

    $display("[%0d] directed: a table command with no meaning", cycle);
    table_command(table_cmd_e'(2'd3));
    if (!table_ready) fail("table command 3 changed the table state");
    check_scan("after command 3", 1'b1);

    $display("[%0d] directed: save and load round trip", cycle);
    check_save("save after directed");
    load_random_image("random image");
    check_save("save after load");

    for (int phase = 0; phase < phases; phase++) begin
      u_dram.ready_pct = 30 + $urandom_range(60);
      u_buf.ready_pct = 30 + $urandom_range(60);
      u_dram.valid_pct = 40 + $urandom_range(60);
      out_ready_pct = 30 + $urandom_range(70);
      in_rate = 30 + $urandom_range(70);
      random_phase($sformatf("phase %0d", phase), ops);
      check_all($sformatf("phase %0d", phase));
      check_live_image($sformatf("image after phase %0d", phase));
      copy_race($sformatf("copy race %0d", phase));
      $display(
          "[%0d] phase %0d checked: %0d claims granted, %0d refused, %0d copies, %0d queries, %0d records",
          cycle, phase, claims_granted, claims_refused, copies_checked, queries_checked,
          records_checked);
    end
    check_save("save after random traffic");

    $display("[%0d] reset in the middle of traffic", cycle);
    random_phase("traffic cut by reset", ops);
    wait_cycles(200 + $urandom_range(400));
    apply_reset(3, 1'b1);
    check_after_reset("mid-traffic reset");
    table_command(TBL_INIT);
    random_phase("after reset", ops);
    check_all("after reset");

    $display("[%0d] reset in the middle of a table save and a summary copy", cycle);
    sum_jobs.push_back('{stream: STREAM_GC, sb: 1, data_pages: 20'd2000, summary_page: 10'd1,
                       handle_base: 20'd600});
    @(posedge clk);
    table_cmd_valid <= 1'b1;
    table_cmd <= TBL_SAVE;
    @(posedge clk);
    table_cmd_valid <= 1'b0;
    wait_cycles((NumBlocks >= 1024) ? 20 + $urandom_range(200) : 2 + $urandom_range(2));
    if (!table_busy) fail("table save finished before the reset");
    apply_reset(2, 1'b0);
    check_after_reset("reset during a save");
    table_command(TBL_INIT);
    check_all("after a reset during a save");

    directed_query_retry();
    directed_errors();
    random_phase("after errors", ops / 2);
    check_all("after errors");
    directed_save_waits_record();
    check_all("after a save behind a record write");
    directed_sync_retry();
    check_all("after a failing write-through");
    directed_count_rate();
    check_all("after timed loads");
    directed_failed_save();
    check_all("after a failed save");
    directed_open_marks();

    $display(
        "claims granted %0d, refused %0d, races %0d, copies %0d, queries %0d, records %0d, errors logged %0d, candidates %0d",
        claims_granted, claims_refused, races_seen, copies_checked, queries_checked,
        records_checked, err_logged, candidates_checked);
    if (copies_checked == 0 || queries_checked == 0 || records_checked == 0) begin
      fail("a path saw no traffic");
    end
    test_done = 1'b1;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  final begin
    if (!test_done) $display("TEST FAILED");
  end

endmodule
