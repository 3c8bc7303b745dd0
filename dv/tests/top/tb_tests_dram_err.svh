// GC victims under DRAM and buffer error responses

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

bit dram_err_log_on;
bit dram_err_log_busy;

// Read the log all the time, because a line that fails again and again fills its 16 entries
// within a few hundred cycles
task automatic dram_err_log_start();
  dram_err_log_on   = 1'b1;
  dram_err_log_busy = 1'b1;
  fork
    begin
      while (dram_err_log_on) begin
        int unsigned first;
        repeat (16) step();
        first = u_fw.log_entries.size();
        u_fw.read_log();
        for (int unsigned index = first; index < u_fw.log_entries.size(); index++) begin
          if (u_fw.log_entries[index].src == ERR_SRC_GC &&
              u_fw.log_entries[index].code == ERR_NOT_EMPTY) begin
            $display("tb: cycle %0d, error 15 read from the log for superblock %0d",
                     mdn_tb_pkg::cycle, u_fw.log_entries[index].info[11:0]);
          end
        end
      end
      dram_err_log_busy = 1'b0;
    end
  join_none
endtask

task automatic dram_err_log_stop();
  dram_err_log_on = 1'b0;
  wait (!dram_err_log_busy);
  u_fw.read_log();
endtask

// Entries of one source and code logged from the given index on
function automatic int unsigned dram_err_logged(int unsigned first, logic [3:0] source,
                                                logic [4:0] code);
  int unsigned found;
  found = 0;
  for (int unsigned index = first; index < u_fw.log_entries.size(); index++) begin
    if (u_fw.log_entries[index].src == source && u_fw.log_entries[index].code == code) begin
      found++;
    end
  end
  return found;
endfunction

// Rounds that picked a victim, over the whole run
int unsigned dram_err_rounds_picked;

// One random sequence on a new drive. Failed L2P reads and writes are issued again and only
// lengthen the map cache's passes, so every victim must still be relocated and erased, and no
// victim may be given up with error 15. Programs take 1,000 to 6,000 cycles, so that write-back
// entries wait for them and a pass can last as long as a relocation.
task automatic dram_err_round(int unsigned round, output bit failed);
  int unsigned lbas[$];
  int unsigned commands;
  int unsigned writes;
  int unsigned outstanding_limit;
  int unsigned dram_ppm;
  int unsigned buf_ppm;
  int unsigned dram_read_max;
  int unsigned program_min;
  int unsigned program_max;
  int unsigned dram_write_max;
  int unsigned log_start;
  int unsigned errors_before;
  int unsigned dram_errors_before;
  int unsigned buf_errors_before;
  longint unsigned settle_cycles;
  longint unsigned idle_limit;
  longint unsigned start;
  logic [31:0] value;
  bit idle;

  if (!$value$plusargs("commands=%d", commands)) begin
    commands = 200;
  end
  if (!$value$plusargs("dram_err_ppm=%d", dram_ppm)) begin
    dram_ppm = 150_000;
  end
  if (!$value$plusargs("buf_err_ppm=%d", buf_ppm)) begin
    buf_ppm = 300_000;
  end
  if (!$value$plusargs("dram_read_max=%d", dram_read_max)) begin
    dram_read_max = 16;
  end
  if (!$value$plusargs("dram_write_max=%d", dram_write_max)) begin
    dram_write_max = 12;
  end
  if (!$value$plusargs("program_min=%d", program_min)) begin
    program_min = 1000;
  end
  if (!$value$plusargs("program_max=%d", program_max)) begin
    program_max = 6000;
  end
  if (!$value$plusargs("settle_cycles=%d", settle_cycles)) begin
    settle_cycles = 40_000;
  end
  if (!$value$plusargs("idle_limit=%d", idle_limit)) begin
    idle_limit = 200_000;
  end
  outstanding_limit = 24;

  // New drive: CAPACITY 2,048, GC_START 4, GC_THRESHOLD 4
  gc_world(2048, 4, 4);
  chan_knobs.latency(20, 60, program_min, program_max);
  bring_up();
  u_host.quiet = 1'b1;

  // Flags from error 9 come at times the GC model cannot predict, and stripes given up hold
  // zeros in place of the lost part of their parity
  stripes.skip_unprotected = 1'b1;
  foreach (gc_model.sbs[sb]) begin
    gc_model.sbs[sb].flag_maybe = 1'b1;
  end
  log_start = u_fw.log_entries.size();
  errors_before = error_count + u_checks.failures;
  dram_errors_before = u_dram.read_errors + u_dram.write_errors;
  buf_errors_before = u_buf.read_errors;

  // Fail L2P reads and writes in DRAM, and buffer reads of host write data
  dram_knobs.latency(4, dram_read_max, 2, dram_write_max);
  dram_knobs.read_error_ppm = dram_ppm;
  dram_knobs.write_error_ppm = dram_ppm;
  dram_knobs.error_window_lo = cfg.l2p_base;
  dram_knobs.error_window_hi = cfg.l2p_base + 40'(longint'(cfg.capacity) * 4);
  buf_knobs.read_error_ppm = buf_ppm;
  buf_knobs.error_window_lo = cfg.buffer_base + 40'(longint'(host_handle_base) * 4096);
  buf_knobs.error_window_hi = cfg.buffer_base +
      40'(longint'(host_handle_base + host_handle_count) * 4096);
  buf_knobs.error_resp = AxiRespSlvErr;
  dram_err_log_start();

  // 100 LBAs one map line apart
  for (int unsigned index = 0; index < 100; index++) begin
    lbas.push_back(8 * index + $urandom_range(7));
  end

  // Single-unit writes and reads among them, then a flush
  writes = 0;
  for (int unsigned index = 0; index < commands; index++) begin
    int unsigned lba;
    lba = lbas[$urandom_range(lbas.size() - 1)];
    ports_wait_below(outstanding_limit);
    if ($urandom_range(99) < 40) begin
      u_host.write(lba, 1);
      writes++;
    end else begin
      u_host.read(lba, 1);
    end
  end
  u_host.flush();
  drain(400_000);
  $display("tb: round %0d, cycle %0d, %0d commands (%0d writes) done, %0d victims picked so far",
           round, mdn_tb_pkg::cycle, commands, writes, gc_model.picks.size());

  // Let GC run, and stop early once a victim is given up
  start = mdn_tb_pkg::cycle;
  while (mdn_tb_pkg::cycle - start < settle_cycles &&
         dram_err_logged(log_start, ERR_SRC_GC, ERR_NOT_EMPTY) == 0) begin
    repeat (100) step();
  end

  // Read every LBA back while GC and the errors go on
  foreach (lbas[index]) begin
    ports_wait_below(outstanding_limit);
    u_host.read(lbas[index], 1);
  end
  drain(400_000);

  // Quiesce: the victims already picked are finished, and GC becomes idle
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  start = mdn_tb_pkg::cycle;
  idle = 1'b0;
  while (!idle && mdn_tb_pkg::cycle - start < idle_limit) begin
    u_fw.read_reg(RegStatus, value);
    idle = (value & StatusIdle) != 0;
    repeat (50) step();
  end
  dram_err_log_stop();
  gc_model.observe(mdn_tb_pkg::cycle);
  u_fw.read_reg(RegFreeCount, value);
  $display("tb: round %0d, cycle %0d, %s, FREE_COUNT %0d; %0d DRAM and %0d buffer error responses, %0d entries with error 4, %0d with error 9",
           round, mdn_tb_pkg::cycle, idle ? "idle" : "not idle", value,
           u_dram.read_errors + u_dram.write_errors - dram_errors_before,
           u_buf.read_errors - buf_errors_before,
           dram_err_logged(log_start, ERR_SRC_MAPC, ERR_AXI),
           dram_err_logged(log_start, ERR_SRC_ALLOC, ERR_UNPROTECTED));
  if (!idle) begin
    report_error($sformatf(
                 "tb: round %0d, STATUS.IDLE did not rise within %0d cycles of the quiesce",
                 round, idle_limit));
  end

  // No victim given up with error 15
  for (int unsigned index = log_start; index < u_fw.log_entries.size(); index++) begin
    if (u_fw.log_entries[index].src == ERR_SRC_GC &&
        u_fw.log_entries[index].code == ERR_NOT_EMPTY) begin
      report_error($sformatf(
                   "tb: round %0d, error 15 logged for superblock %0d: DRAM error responses only lengthen a pass, so a victim must reach a valid count of zero and be erased, never be given up",
                   round, u_fw.log_entries[index].info[11:0]));
    end
  end

  // Every victim picked is erased and free again
  foreach (gc_model.picks[index]) begin
    $display("tb: round %0d, victim %0d picked at cycle %0d, %s", round, gc_model.picks[index].sb,
             gc_model.picks[index].cycle, gc_model.picks[index].erase_done_cycle != 0 ?
             $sformatf("erased at cycle %0d", gc_model.picks[index].erase_done_cycle) :
             "never erased");
    if (gc_model.picks[index].erase_done_cycle == 0) begin
      report_error($sformatf(
                   "tb: round %0d, victim %0d picked at cycle %0d: expected its erase once its data had moved, seen no erase by cycle %0d",
                   round, gc_model.picks[index].sb, gc_model.picks[index].cycle,
                   mdn_tb_pkg::cycle));
    end
  end
  if (gc_model.picks.size() != 0) begin
    dram_err_rounds_picked++;
  end

  // The log must have kept every entry, or error 15 cannot be ruled out
  u_fw.read_reg(RegErrLogCount, value);
  if (value[31:16] != 0) begin
    report_error($sformatf("tb: round %0d, the error log dropped %0d entries, so error 15 cannot be ruled out",
                           round, value[31:16]));
  end
  if (u_dram.read_errors + u_dram.write_errors == dram_errors_before) begin
    report_error($sformatf("tb: round %0d, no DRAM access failed, so the case is not reached",
                           round));
  end
  failed = error_count + u_checks.failures != errors_before;
endtask

// Random sequences one after another on new drives (+rounds), each with failed L2P accesses in
// DRAM and failed buffer reads of host write data, which leave stripes without parity and flag
// their superblocks for GC
task automatic test_gc_dram_err_commit();
  int unsigned rounds;
  bit failed;
  if (!$value$plusargs("rounds=%d", rounds)) begin
    rounds = 4;
  end
  dram_err_rounds_picked = 0;
  for (int unsigned round = 1; round <= rounds; round++) begin
    $display("tb: round %0d of %0d, cycle %0d", round, rounds, mdn_tb_pkg::cycle);
    dram_err_round(round, failed);
    if (failed) begin
      $display("tb: round %0d broke a rule, the run stops here", round);
      break;
    end
  end
  $display("tb: %0d rounds picked a victim", dram_err_rounds_picked);
  if (dram_err_rounds_picked == 0) begin
    report_error("tb: no round picked a victim, so the rule was never checked");
  end
endtask

