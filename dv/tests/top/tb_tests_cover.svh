// Tests for error paths the other tests leave unreached

// Count the logged entries of one source and code
function automatic int unsigned count_log_from(logic [3:0] source, logic [4:0] code);
  int unsigned found;
  found = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == source && u_fw.log_entries[index].code == code) begin
      found++;
    end
  end
  return found;
endfunction

task automatic expect_logged_from(logic [3:0] source, logic [4:0] code, string what);
  u_fw.read_log();
  if (count_log_from(source, code) == 0) begin
    report_error($sformatf("tb: no error-log entry from source %0d with code %0d (%s)", source,
                           code, what));
  end
endtask

// The first DRAM read of every superblock record fails. The metadata unit logs
// it and answers the allocator with an error, which logs it again and opens
// the superblock from an all-zero record. A new drive has no retired blocks,
// so the member mask is full and every write still reads back.
task automatic test_cv_record_read_error();
  new_world(small_capacity());
  bring_up();

  // Fail the first beat of every record once
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    dram_knobs.read_error_at[cfg.record_base+40'(sb*SbRecordBytes)] = 1'b1;
  end
  $display("tb: first record read of each of %0d superblocks fails", NumBlocks);

  // Fill more than one superblock of the host stream
  for (int unsigned lba = 0; lba < 64; lba += 8) begin
    u_host.write(lba, 8);
  end
  u_host.flush();
  drain();
  read_all(64);

  expect_logged_from(ERR_SRC_META, ERR_AXI, "record read error at the metadata unit");
  expect_logged_from(ERR_SRC_ALLOC, ERR_AXI, "record read error at the allocator");
  $display("tb: %0d allocator and %0d metadata DRAM errors logged",
           count_log_from(ERR_SRC_ALLOC, ERR_AXI), count_log_from(ERR_SRC_META, ERR_AXI));
  checkpoint(64);
endtask

// The first beat of every GC handle fails once when the GC unit reads it
// back, and the GC unit sends each failed summary burst again. The victim is
// still relocated and erased. Record reads are left alone, because the bench
// takes every record read on the GC port as a new pick.
task automatic test_cv_gc_dram_error();
  int unsigned die;
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 2000, 3000);
  bring_up();

  // Fail the first beat of every GC handle once on the GC buffer port
  buf_knobs.read_beat_error_port = BUF_PORT_GC;
  for (int unsigned handle = 0; handle < cfg.gc_handle_count; handle++) begin
    buf_knobs.read_beat_error_at[cfg.buffer_base+40'((cfg.gc_handle_base+handle)*4096)] =
        AxiRespSlvErr;
  end

  // Close superblock 0 early with a program failure, so GC picks it
  die = data_die_of_first_superblock(1);
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 2)] = 1'b1;
  start = mdn_tb_pkg::cycle;
  write_range(0, 40);
  drain(400_000);
  wait_pick(0, start, 200_000, ok);
  wait_erased(0, start, 400_000, ok);
  $display("tb: %0d buffer beats answered with an error", buf_knobs.beat_errors.size());
  expect_logged_from(ERR_SRC_GC, ERR_AXI, "GC buffer read error");
  read_all(40);
  gc_checkpoint(40);
endtask

// Programs that reported a program failure at the channel ports
function automatic int unsigned failed_programs();
  int unsigned found;
  found = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].done &&
        chan_events[index].status == CST_PROG_FAIL) begin
      found++;
    end
  end
  return found;
endfunction

// Every program of the first row of superblock 0 fails, so the completions
// of failed programs arrive close together and the scheduler and the
// allocator log two entries per failed data page through the shared port.
// Each write is still placed again and reads back.
task automatic test_cv_fail_burst();
  int unsigned failed;
  int unsigned allocator;
  int unsigned fail_mask;
  if (!$value$plusargs("fail_mask=%h", fail_mask)) begin
    fail_mask = '1;
  end
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(2000, 2000, 2000, 2000);
  bring_up();

  // Fail the first row on every die
  for (int unsigned die = 0; die < NumDies; die++) begin
    if (fail_mask[die]) begin
      flash.program_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;
    end
  end
  for (int unsigned lba = 0; lba < 64; lba += 8) begin
    u_host.write(lba, 8);
  end
  u_host.flush();
  drain(400_000);
  read_all(64);

  u_fw.read_log();
  failed = count_log_from(ERR_SRC_SCHED, ERR_PROG_FAIL) +
      count_log_from(ERR_SRC_SCHED, ERR_DIE_FAILED);
  allocator = count_log_from(ERR_SRC_ALLOC, ERR_PROG_FAIL) +
      count_log_from(ERR_SRC_ALLOC, ERR_PARITY_FAIL) +
      count_log_from(ERR_SRC_ALLOC, ERR_UNPROTECTED);
  $display("tb: %0d programs failed, scheduler logged %0d program failures, allocator %0d",
           failed_programs(), failed, allocator);
`ifndef MDN_GATES
  $display("tb: allocator error overflow %0d, scheduler error entries dropped %0d",
           u_dut.u_alloc.err_overflow_q, u_dut.u_sched.u_out.err_drop_count_q);
`endif
  if (failed == 0) begin
    report_error("tb: no program failure was logged by the scheduler");
  end

  // Expect one entry per failed data or parity program from each of the two sources
  if (failed != failed_programs() || allocator != failed_programs()) begin
    report_error($sformatf(
                 "tb: %0d failed programs logged %0d times by the scheduler and %0d by the allocator, expected once by each",
                 failed_programs(), failed, allocator));
  end
  checkpoint(64);
endtask

// Every summary copy of the host stream meets DRAM read errors on its staging
// beats and buffer write errors on its summary handles, so the metadata unit
// logs errors from both ports in the same stretch of cycles. Host reads go to
// the data pages and still return their writes.
task automatic test_cv_meta_errors();
  int unsigned lba_count;
  lba_count = NumBlocks > 8 ? 200 : 100;
  new_world(small_capacity());
  bring_up();

  // Fail the staging beats of the host stream on the metadata port, and the
  // buffer writes of the summary handles
  dram_knobs.read_beat_error_port = DRAM_PORT_META;
  for (int unsigned beat = 0; beat < 1024; beat++) begin
    dram_knobs.read_beat_error_at[cfg.staging_base+40'(beat*16)] = AxiRespSlvErr;
  end
  for (int unsigned beat = 0; beat < 4 * 256; beat++) begin
    buf_knobs.write_error_at[cfg.buffer_base+40'(cfg.summary_handle_base*4096+beat*16)] = 1'b1;
  end

  // Fill the first superblock so that it closes and its summary is copied
  for (int unsigned lba = 0; lba < lba_count; lba += 7) begin
    u_host.write(lba, lba + 7 <= lba_count ? 7 : lba_count - lba);
  end
  drain();
  read_all(lba_count);
  expect_logged_from(ERR_SRC_META, ERR_AXI, "summary copy errors at the metadata unit");
`ifndef MDN_GATES
  $display("tb: %0d metadata DRAM errors logged, %0d entries dropped by the metadata unit",
           count_log_from(ERR_SRC_META, ERR_AXI), u_dut.u_meta.drop_count_q);
`endif
endtask

// A channel presents a completion on an idle way with no command behind it.
// The scheduler logs error 12 once and drops the completion, and traffic
// before and after it reads back. The scheduler's own assertion on such a
// completion is held off around it.
task automatic test_cv_spurious_cpl();
`ifdef MDN_GATES
  report_error("tb: the spurious completion test reads the scheduler's internal names");
`else
  longint unsigned start;
  new_world(small_capacity());
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 32);
  drain();

  // Send the completion on the last way of the last channel
  $assertoff(0, u_dut.u_sched.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);
  chan_knobs.spurious_way = WaysPerChannel - 1;
  chan_knobs.spurious_channel = NumChannels - 1;
  start = mdn_tb_pkg::cycle;
  while (!(u_dut.u_sched.u_core.u_issue.a_valid_o &&
           u_dut.u_sched.u_core.u_issue.a_op_o.op == mdn_sched_pkg::OP_SPURIOUS) &&
         mdn_tb_pkg::cycle - start < 20_000) begin
    step();
  end
  if (chan_knobs.spurious_sent == 0) begin
    report_error("tb: the completion with no command was never taken");
  end

  // Turn the assertion back on as soon as the completion has left the issue stage. The
  // assertoff also stops the cover points in Verilator, and the error entry must be counted.
  step();
  $asserton(0, u_dut.u_sched.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);

  // Go on writing through the same channel
  write_range(32, 32);
  drain();
  read_all(64);
  u_fw.read_log();
  $display("tb: %0d completions with no command sent, %0d logged as error 12",
           chan_knobs.spurious_sent, count_log_from(ERR_SRC_SCHED, ERR_SPURIOUS_CPL));
  if (count_log_from(ERR_SRC_SCHED, ERR_SPURIOUS_CPL) != 1) begin
    report_error("tb: expected exactly one scheduler entry with error 12");
  end
  checkpoint(64);
`endif
endtask

// Conditional map updates at the map cache's second stage, by outcome
localparam logic [1:0] MapKindRequest = 2'd0;
int unsigned cond_update_hits;
int unsigned cond_update_merges;
int unsigned cond_update_misses;

// Two data pages of superblock 0 fail, so the allocator places them again
// with conditional map updates. Meanwhile the host reads one LBA of every L2P
// line of a 4,096-LBA drive, ten times the lines the map cache holds, with a
// read of the written lines after every fourth. The lines of the failed pages
// are then evicted or being fetched again when the conditional updates
// arrive. The test fails unless at least one of them misses.
task automatic test_cv_cond_update_evict();
  int unsigned capacity;
  int unsigned lines;
  capacity = NumBlocks > 8 ? 65536 : 4096;
  lines = capacity / 8;
  new_world(capacity);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 2000, 3000);
  bring_up();
  u_host.quiet = 1'b1;

  // Fail row 1 of two data dies
  for (int unsigned skip = 0; skip < 2; skip++) begin
    flash.program_fail_at[mdn_tb_nand::key(data_die_of_first_superblock(skip), 0, 1)] = 1'b1;
  end
  for (int unsigned lba = 0; lba < 64; lba += 8) begin
    u_host.write(lba, 8);
  end
  u_host.flush();

  // Sweep the L2P lines twice, reading back the written ones in between
  for (int unsigned round = 0; round < 2; round++) begin
    for (int unsigned line = 8; line < lines; line++) begin
      u_host.read(line * 8 + round, 1);
      if (line % 4 == 0) begin
        u_host.read((line / 4) % 64, 1);
      end
    end
  end
  drain(400_000);
  read_all(64);

  $display("tb: %0d programs failed, conditional updates: %0d hits, %0d merges, %0d misses",
           failed_programs(), cond_update_hits, cond_update_merges, cond_update_misses);
  if (failed_programs() == 0) begin
    report_error("tb: no program failed");
  end
  if (cond_update_misses + cond_update_merges == 0) begin
    report_error("tb: every conditional map update found its line in the cache");
  end
  checkpoint(64);
endtask

// Every summary page of a full victim reads uncorrectable on every die, so
// its reconstruction fails and no summary beat names an LBA. GC finds the
// victim's LBAs by walking the L2P table instead, relocates them and erases
// the victim, and no error 15 is logged. Beats of hits come faster than the
// lookups take them, so the walk reads some again, and the DRAM answers the
// walk's second beat with an error once, which error 4 reports. Every unit
// reads back from its new page.
task automatic test_cv_gc_not_empty();
  int unsigned keep[$];
  int unsigned per_sb;
  longint unsigned start;
  int pick;
  bit erased;
  gc_world(256, 0, 0);
  // Every read of the summary row fails, which must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  bring_up();
  per_sb = units_per_superblock();
  for (int unsigned lba = 0; lba < per_sb; lba++) begin
    keep.push_back(lba);
  end
  victim_with(keep);

  // Fail the beat of LBAs 4 to 7. Their line stays in the map cache from here on, because
  // the drive's 32 lines fit, so only the walk reads it.
  dram_knobs.read_error_at[cfg.l2p_base+40'(16)] = 1'b1;

  // Spoil the last row of superblock 0 on every die
  for (int unsigned die = 0; die < NumDies; die++) begin
    flash.read_uncorr_at[mdn_tb_nand::key(die, 0, PagesPerBlock - 1)] = '1;
  end
  start = mdn_tb_pkg::cycle;
  flag_by_read(45);

  // Wait for the erase of the victim, and clear the fault at once so that the block's next
  // use reads well. The log is read often, because the failed summary reads fill its 16
  // entries within a few hundred cycles.
  erased = 1'b0;
  while (!erased && mdn_tb_pkg::cycle - start < 400_000) begin
    repeat (16) step();
    u_fw.read_log();
    pick = pick_of(0, start);
    erased = pick >= 0 && gc_model.picks[pick].erase_done_cycle != 0;
  end
  flash.read_uncorr_at.delete();
  $display("tb: cycle %0d, victim %s, %0d failed summary reconstructions, %0d GC AXI errors, %0d entries with error 15",
           mdn_tb_pkg::cycle, erased ? "erased" : "not erased",
           count_log_from(ERR_SRC_RECON, ERR_UNCORR), count_log_from(ERR_SRC_GC, ERR_AXI),
           count_log_from(ERR_SRC_GC, ERR_NOT_EMPTY));
  if (!erased) begin
    report_error("tb: the victim whose summary cannot be read was not erased");
  end
  if (count_log_from(ERR_SRC_RECON, ERR_UNCORR) == 0) begin
    report_error("tb: no summary reconstruction failed");
  end
  if (count_log_from(ERR_SRC_GC, ERR_NOT_EMPTY) != 0) begin
    report_error("tb: error 15 logged for the victim whose summary cannot be read");
  end
  if (count_log_from(ERR_SRC_GC, ERR_AXI) != 1) begin
    report_error("tb: the failed L2P read of the walk was not logged once as error 4");
  end
  read_all(per_sb);
  checkpoint(per_sb);
endtask

// The next programs on two data dies fail while slow programs keep many
// pages in flight, so failed and drained pages wait for their rewrites side
// by side in the scheduler's rewrite queue. Every write must still complete
// and read back. The test prints the most rewrite queue entries in use, and
// a queue that fills must log error 13.
int unsigned rewrite_peak;
bit log_reader_on;
bit log_reader_busy;

task automatic test_cv_fail_repeat();
  int unsigned fails;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  // Keep the failing dies from being declared failed, which would start a rebuild
  cfg.fail_threshold = 8'd0;
  chan_knobs.latency(20, 60, 3000, 4000);
  bring_up();
  u_host.quiet = 1'b1;
  if (!$value$plusargs("fails=%d", fails)) begin
    fails = 3;
  end

  // Fail the next programs on two data dies
  for (int unsigned skip = 0; skip < 2; skip++) begin
    flash.program_fails_on_die[data_die_of_first_superblock(skip)] = fails;
  end

  // Read the log while the writes run, because the failures alone fill its 16 entries
  log_reader_on = 1'b1;
  log_reader_busy = 1'b1;
  fork
    begin
      while (log_reader_on) begin
        repeat (2000) step();
        u_fw.read_log();
      end
      log_reader_busy = 1'b0;
    end
  join_none
  for (int unsigned lba = 0; lba < 128; lba += 8) begin
    u_host.write(lba, 8);
  end
  u_host.flush();
  drain(200_000);
  log_reader_on = 1'b0;
  wait (!log_reader_busy);
  read_all(128);
  u_fw.read_log();

  // A superblock whose summary page failed to program, with a second failure in the
  // stripe of that page, cannot be relocated. GC leaves it relocating with error 15.
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == ERR_SRC_GC && u_fw.log_entries[index].code == ERR_NOT_EMPTY) begin
      if (!summary_failed(u_fw.log_entries[index].info)) begin
        report_error($sformatf("tb: error 15 names superblock %0d, whose summary programmed",
                               u_fw.log_entries[index].info));
      end
      bench_check.left_relocating[u_fw.log_entries[index].info] = 1'b1;
    end
  end
  $display("tb: %0d programs failed, at most %0d rewrite queue entries, %0d entries with error 13",
           failed_programs(), rewrite_peak, count_log_from(ERR_SRC_SCHED, ERR_REWRITE_FULL));
  if (rewrite_peak == RewriteDepth && count_log_from(ERR_SRC_SCHED, ERR_REWRITE_FULL) == 0) begin
    report_error("tb: the rewrite queue filled, but no scheduler entry has error 13");
  end
  checkpoint(128);
endtask

// Whether a summary page of a superblock failed to program
function automatic bit summary_failed(int unsigned sb);
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_SUMMARY && chan_events[index].done &&
        chan_events[index].status != CST_OK && chan_events[index].cmd.block == sb) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Final pages of both streams

// Each stripe's last unit taken at the parity unit's XOR port, with the
// units of its stream still outstanding there
typedef struct {
  longint unsigned cycle;
  int unsigned     outstanding;
} final_take_t;

final_take_t final_takes[2][$];
bit final_probe;

`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && final_probe) begin
    if (u_dut.u_parity.xor_valid_i && u_dut.u_parity.xor_ready_o &&
        u_dut.u_parity.xor_i.final_member && u_dut.u_parity.xor_i.sector == SectorW'(3)) begin
      final_takes[u_dut.u_parity.xor_i.stream].push_back('{
          cycle: mdn_tb_pkg::cycle,
          outstanding: int'(XorSeqW'(u_dut.u_parity.xor_i.seq + 1'b1 -
                                     u_dut.u_parity.xor_retired_o[u_dut.u_parity.xor_i.stream]))
      });
    end
  end
end
`endif

// GC relocates a victim into full stripes while the host writes 16 KiB
// commands, so that final pages of both streams reach the XOR port close
// together. Every parity program is measured from the acceptance of its
// stripe's last unit at the port, with its die idle, and checked against the
// target, both over all stripes and over those whose stream had nothing but
// the final page outstanding at the port.
task automatic test_parity_two_streams();
  int unsigned keep[$];
  mdn_tb_chan_event parity_events[2][$];
  bit gc_blocks[int unsigned];
  longint unsigned worst;
  longint unsigned worst_alone;
  longint unsigned probe_start;
  int unsigned alone;
  if (NumBlocks > 8) begin
    report_error("tb: parity_two_streams runs in the proof build only");
    return;
  end
  gc_world(256, 0, 0);
  parity_conditions();
  cfg.pad_idle = 16'hFFFF;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;

  // Leave 60 valid units in superblock 0 and settle every program
  for (int unsigned lba = 0; lba < 60; lba++) begin
    keep.push_back(lba);
  end
  victim_with(keep);
  drain();

  // Relocate the victim while the host writes at half the target rate
  final_probe = 1'b1;
  probe_start = mdn_tb_pkg::cycle;
  $display("tb: cycle %0d, GC picks superblock 0 while the host writes", mdn_tb_pkg::cycle);
  flag_by_read(keep[0]);
  for (int unsigned lba = 100; lba < 220; lba += 4) begin
    u_host.write(lba, 4);
    repeat (8 * CyclesPerUnitAtTarget) step();
  end
  u_host.flush();
  drain();
  wait_gc_settled(400_000);
  final_probe = 1'b0;

  // Pair each stream's stripes with its parity programs in order
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      gc_blocks[chan_events[index].cmd.block] = 1'b1;
    end
  end
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].issue_cycle > probe_start) begin
      parity_events[gc_blocks.exists(chan_events[index].cmd.block)].push_back(chan_events[index]);
    end
  end
  worst = 0;
  worst_alone = 0;
  alone = 0;
  for (int stream = 0; stream < 2; stream++) begin
    if (parity_events[stream].size() != final_takes[stream].size()) begin
      report_error($sformatf("tb: stream %0d has %0d final pages and %0d parity programs", stream,
                             final_takes[stream].size(), parity_events[stream].size()));
      continue;
    end
    foreach (final_takes[stream][index]) begin
      longint unsigned start;
      longint unsigned issue;
      longint unsigned idle;
      start = final_takes[stream][index].cycle;
      issue = parity_events[stream][index].issue_cycle;
      idle = (issue - start) - bench_check.busy_cycles(parity_events[stream][index].die, start,
                                                        issue);
      $display("tb: stream %0d stripe %0d, block %0d row %0d: last unit at %0d with %0d outstanding, parity %0d cycles later, %0d with the die idle",
               stream, index, parity_events[stream][index].cmd.block,
               parity_events[stream][index].cmd.page, start,
               final_takes[stream][index].outstanding, issue - start, idle);
      if (idle > worst) begin
        worst = idle;
      end
      if (final_takes[stream][index].outstanding <= SectorsPerPage) begin
        alone++;
        if (idle > worst_alone) begin
          worst_alone = idle;
        end
      end
    end
  end
  $display("tb: %0d stripes, %0d with only the final page outstanding",
           final_takes[0].size() + final_takes[1].size(), alone);
  $display("MEASURE top_parity_two_streams_max=%0d", worst);
  $display("MEASURE top_parity_two_streams_final_alone_max=%0d", worst_alone);
  if (final_takes[1].size() == 0 || final_takes[0].size() == 0) begin
    report_error("tb: both streams must close stripes");
  end
  if (alone == 0) begin
    report_error("tb: no stripe had only its final page outstanding");
  end
  if (worst_alone > ParityTarget) begin
    report_error($sformatf(
                 "tb: parity program %0d cycles after the last unit of a stripe with nothing else outstanding, target %0d",
                 worst_alone, ParityTarget));
  end
  if (worst > ParityTarget) begin
    report_error($sformatf("tb: parity program %0d cycles after its stripe's last unit, target %0d",
                           worst, ParityTarget));
  end
  read_all(220);
endtask

// Random host writes while GC relocates, as in parity_gc_host_latency, with
// the stripes that end in pad units counted too. Such a stripe is timed from
// the last buffer read beat of its data units, because its pad units are
// never read. A stripe closed by a pad page after its last data page must
// still have its parity program within the target of that beat, so the pad
// pages and the parity descriptor must not wait behind the other stream's
// final page.
task automatic test_parity_gc_host_padded();
  longint unsigned since;
  longint unsigned worst[2];
  int unsigned measured[2];
  string worst_text[2];
  if (NumBlocks > 8) begin
    report_error("tb: parity_gc_host_padded runs in the proof build only");
    return;
  end
  gc_world(128, 4, 8);
  parity_conditions();
  cfg.pad_idle = 16'hFFFF;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 96);
  drain();

  // Send 80 random writes, at most 24 outstanding, while GC relocates
  since = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < 80; index++) begin
    int unsigned count;
    count = $urandom_range(8, 1);
    ports_wait_below(24);
    u_host.write($urandom_range(96 - count), count);
  end
  u_host.flush();
  drain(400_000);
  $display("tb: cycle %0d, writes done, %0d victims picked", mdn_tb_pkg::cycle,
           gc_model.picks.size());

  // Time each parity program from the last data beat of its row, split by padding
  worst = '{0, 0};
  measured = '{0, 0};
  worst_text = '{"", ""};
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    longint unsigned start;
    longint unsigned idle;
    bit padded;
    parity = chan_events[index];
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || parity.issue_cycle < since) begin
      continue;
    end
    start = 0;
    padded = 1'b0;
    foreach (chan_events[other]) begin
      mdn_tb_chan_event member;
      longint unsigned first;
      longint unsigned last;
      member = chan_events[other];
      first = member.issue_cycle < parity.issue_cycle ? member.issue_cycle : parity.issue_cycle;
      last = member.issue_cycle < parity.issue_cycle ? parity.issue_cycle : member.issue_cycle;
      if (!(member.kind inside {mdn_tb_chan_event::KIND_DATA, mdn_tb_chan_event::KIND_GC_DATA,
                                mdn_tb_chan_event::KIND_PAD}) ||
          member.cmd.block != parity.cmd.block || member.cmd.page != parity.cmd.page ||
          member.die / GroupWidth != parity.die / GroupWidth ||
          ports_erased_between(parity.cmd.block, first, last)) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned beat;
        if (member.cmd.handle[sector] == cfg.pad_handle) begin
          padded = 1'b1;
          continue;
        end
        beat = ports_last_beat(member.cmd.handle[sector], parity.issue_cycle);
        if (beat > start) begin
          start = beat;
        end
      end
    end
    if (start == 0) begin
      continue;
    end
    measured[padded]++;
    idle = (parity.issue_cycle - start) - bench_check.busy_cycles(parity.die, start,
                                                                  parity.issue_cycle);
    $display("tb: %s stripe of block %0d row %0d: last data beat at cycle %0d, parity issued at %0d, %0d cycles with the die idle",
             padded ? "padded" : "full", parity.cmd.block, parity.cmd.page, start,
             parity.issue_cycle, idle);
    if (idle > worst[padded]) begin
      worst[padded] = idle;
      worst_text[padded] = $sformatf("block %0d row %0d", parity.cmd.block, parity.cmd.page);
    end
  end
  $display("tb: %0d full and %0d padded stripes measured", measured[0], measured[1]);
  $display("MEASURE top_parity_gc_host_full_max=%0d", worst[0]);
  $display("MEASURE top_parity_gc_host_padded_max=%0d", worst[1]);
  if (measured[0] == 0 || measured[1] == 0 || gc_model.picks.size() == 0) begin
    report_error("tb: no padded or no full stripe measured, or no victim picked");
  end
  for (int padded = 0; padded < 2; padded++) begin
    if (worst[padded] > ParityTarget) begin
      report_error($sformatf("tb: parity program of the %s stripe of %s %0d cycles after its last data beat with the die idle, target %0d",
                             padded ? "padded" : "full", worst_text[padded], worst[padded],
                             ParityTarget));
    end
  end
  read_all(96);
endtask
