// Fault, error and reset tests, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

task automatic read_die_status(int unsigned die, output logic [31:0] value);
  u_fw.write_reg(RegDieSelect, die);
  u_fw.read_reg(RegDieStatus, value);
endtask

function automatic int unsigned data_die_of_first_superblock(int unsigned skip);
  mdn_ref_layout layout;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  return layout.data_dies[skip%layout.data_dies.size()];
endfunction

// Expect at least one error-log entry with this code
task automatic expect_logged(logic [4:0] code, string what);
  u_fw.read_log();
  if (u_fw.count_log(code) == 0) begin
    report_error($sformatf("tb: no error-log entry with code %0d (%s)", code, what));
  end
endtask

// A data page fails to program; its units are placed again and complete
task automatic test_prog_fail();
  int unsigned die;
  logic [31:0] value;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  bring_up();
  die = data_die_of_first_superblock(1);
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;
  $display("tb: the program of die %0d block 0 page 0 will fail", die);
  for (int unsigned lba = 0; lba < 64; lba += 4) begin
    u_host.write(lba, 4);
    u_host.read(lba, 4);
  end
  u_host.flush();
  drain();
  if (flash.program_failures != 1) begin
    report_error($sformatf(
                 "tb: %0d program failures, expected the one injected", flash.program_failures));
  end
  read_all(64);
  expect_logged(ERR_PROG_FAIL, "program failure");
  read_die_status(die, value);
  if (!(value & DieStatusExcluded) || (value & DieStatusFailed)) begin
    report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after one program failure", die, value
                 ));
  end
  u_host.write(100, 12);
  u_host.flush();
  drain();
  read_all(112);
  checkpoint(cfg.capacity);
endtask

// A sector that NAND cannot correct is rebuilt from its stripe, and a read
// with a high error count completes normally
task automatic test_read_fault();
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();
  void'(model.expect_lba(5, seed));
  if (flash.find_seed(seed, where) == 0) begin
    report_error("tb: lba 5 is on no programmed page");
    return;
  end
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;

  // Expect the sector rebuilt from the other members of its stripe
  u_host.read(4, 3);
  drain();
  if (u_host.loc_count[LOC_UNCORR] != 0) begin
    report_error("tb: the read of lba 5 completed uncorrectable, though its stripe can rebuild it");
  end
  expect_logged(ERR_UNCORR, "uncorrectable read");
  void'(model.expect_lba(9, seed));
  void'(flash.find_seed(seed, where));
  flash.read_corr_high_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 1'b1;
  u_host.read(8, 4);
  drain();
  flash.read_uncorr_at.delete();
  model.unreadable.delete();
  checkpoint(cfg.capacity);
  if (!bench_check.read_table_entry(where.block).refresh) begin
    report_error($sformatf(
                 "tb: superblock %0d is not flagged for refresh after a corrected read with a high error count",
                 where.block
                 ));
  end
endtask

// An L2P line fetch answered with an error is logged and never used as data
task automatic test_axi_error();
  logic [39:0] line;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 32);
  u_host.flush();
  drain();
  quiesce_and_save();
  bring_up_again_keeping_drive();

  // The map cache issues a failed L2P read again, so the data comes back right
  line = (cfg.l2p_base + 40'(20 * 4)) & ~40'h1F;
  dram_knobs.read_error_at[line] = 1'b1;
  dram_knobs.read_error_at[line+16] = 1'b1;
  u_host.read(20, 1);
  drain();
  expect_logged(ERR_AXI, "DRAM read error");
  u_host.read(16, 8);
  drain();
  dram_knobs.read_error_ppm = 20_000;
  for (int unsigned round = 0; round < 4; round++) begin
    read_all(32);
  end
  dram_knobs.read_error_ppm = 0;

  // A failed write-back of an L2P line is issued again, so the map survives
  line = (cfg.l2p_base + 40'(40 * 4)) & ~40'h1F;
  dram_knobs.write_error_at[line] = 1'b1;
  dram_knobs.write_error_at[line+16] = 1'b1;
  u_host.write(40, 4);
  u_host.flush();
  drain();
  checkpoint(cfg.capacity);
  if (dram_knobs.write_error_at.exists(line) && dram_knobs.write_error_at.exists(line + 16)) begin
    report_error("tb: the L2P line of lba 40 was never written back, so no write error was seen");
  end
endtask

// Buffer reads of parity members fail now and then and succeed when read
// again, so every parity page still equals the XOR of its stripe
task automatic test_parity_buf_retry();
  int unsigned errors_before;
  new_world(small_capacity());
  bring_up();
  errors_before = u_buf.read_errors;
  buf_knobs.read_error_ppm = 30_000;
  $display("tb: buffer reads fail at %0d ppm of bursts while the host writes",
           buf_knobs.read_error_ppm);
  for (int unsigned lba = 0; lba < 96; lba += 8) begin
    u_host.write(lba, 8);
  end
  u_host.flush();
  drain();
  buf_knobs.read_error_ppm = 0;
  $display("tb: %0d buffer read bursts failed", u_buf.read_errors - errors_before);
  if (u_buf.read_errors == errors_before) begin
    report_error("tb: no buffer read failed, so no parity read was retried");
  end
  read_all(96);
  expect_logged(ERR_AXI, "buffer read error");
  if (u_fw.count_log(ERR_UNPROTECTED) != 0) begin
    report_error("tb: a stripe was reported unprotected, though every read succeeded on retry");
  end
  checkpoint(cfg.capacity);
endtask

// Reset and start again over the same drive, as after a clean stop
task automatic bring_up_again_keeping_drive();
  reset_dut();
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
endtask

// Random backpressure on every port
task automatic test_backpressure();
  new_world(small_capacity());
  dram_knobs.random_backpressure(40);
  buf_knobs.random_backpressure(40);
  dram_knobs.latency(2, 60, 1, 40);
  buf_knobs.latency(2, 60, 1, 40);
  chan_knobs.cmd_ready_pct = 30;
  chan_knobs.cpl_delay_max = 8;
  u_host.cpl_ready_pct = 35;
  u_host.cmd_gap_pct = 30;
  bring_up();
  random_traffic(NumBlocks > 8 ? 500 : 300, NumBlocks > 8 ? 1024 : 96, 8,
                 NumBlocks > 8 ? 400 : 220);
  drain(400_000);
  read_all(NumBlocks > 8 ? 1024 : 96);
  checkpoint(cfg.capacity);
endtask

// Reset with nothing in flight, and an APB access in the first cycle after
task automatic test_reset_alone();
  logic [31:0] value;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 8);
  u_host.flush();
  drain();
  reset_dut();
  u_fw.write_reg(RegCapacity, 32'h55);
  u_fw.read_reg(RegCapacity, value);
  expect_reg("CAPACITY written in the first cycle after reset", value, 32'h55);
  u_fw.read_reg(RegStatus, value);
  expect_reg("STATUS after reset, IDLE aside", value & ~StatusIdle, 32'h0);
  u_fw.read_reg(RegHostCommands, value);
  expect_reg("HOST_COMMANDS after reset", value, 32'h0);
  new_world(small_capacity());
  start_drive();
  u_host.write(0, 8);
  u_host.read(0, 16);
  drain();
  checkpoint(cfg.capacity);
endtask

// Reset in the middle of traffic; nothing from before it may come back
task automatic test_reset_traffic();
  bit stop;
  new_world(small_capacity());
  chan_knobs.latency(40, 400, 200, 900);
  bring_up();
  stop = 1'b0;
  fork
    begin
      for (int unsigned index = 0; index < 400 && !stop; index++) begin
        int unsigned lba;
        lba = $urandom_range(60);
        if ($urandom_range(1)) begin
          u_host.write(lba, $urandom_range(4, 1));
        end else begin
          u_host.read(lba, $urandom_range(4, 1));
        end
      end
    end
    begin
      repeat (NumBlocks > 8 ? 3000 : 1500) step();
      stop = 1'b1;
      $display("tb: cycle %0d, reset with %0d commands in flight", mdn_tb_pkg::cycle,
               u_host.outstanding());
      u_host.abort();
      reset_dut(20);
    end
  join
  u_host.resume();
  new_world(small_capacity());
  start_drive();
  random_traffic(200, 64, 4, 150);
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// Slow DRAM write responses and fast reads: the summary copy must read the
// staging beats only after their writes have been answered
task automatic test_staging_order();
  new_world(small_capacity());
  dram_knobs.latency(2, 6, 2000, 4000);
  bring_up();
  u_host.write(0, 6);
  u_host.flush();
  drain();
  u_host.write(6, 3);
  drain();

  // Fill the rest of the first superblock so that it closes at its end
  for (int unsigned lba = 9; lba < (NumBlocks > 8 ? 200 : 100); lba += 7) begin
    u_host.write(lba, 7);
  end
  drain();
  read_all(NumBlocks > 8 ? 200 : 100);
  checkpoint(cfg.capacity);
endtask

// A whole die fails: its programs fail until it is declared failed, and
// every write still completes on the other dies
task automatic test_die_fail();
  int unsigned die;
  logic [31:0] value;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  bring_up();
  die = data_die_of_first_superblock(1);
  flash.die_dead[die] = 1'b1;
  $display("tb: die %0d is dead from the start", die);
  for (int unsigned lba = 0; lba < 96; lba += 4) begin
    u_host.write(lba, 4);
  end
  u_host.flush();
  drain(200_000);
  read_all(96);
  read_die_status(die, value);
  $display("tb: DIE_STATUS of die %0d is %08h after %0d program failures", die, value,
           flash.program_failures);
  if (flash.program_failures >= cfg.fail_threshold) begin
    if (!(value & DieStatusFailed)) begin
      report_error($sformatf(
                   "tb: die %0d failed %0d programs in a row but is not declared failed",
                   die,
                   flash.program_failures
                   ));
    end
    expect_logged(ERR_DIE_FAILED, "die declared failed");
  end else if (value[15:8] != flash.program_failures) begin
    report_error($sformatf(
                 "tb: DIE_STATUS of die %0d counts %0d failures, %0d programs failed in a row",
                 die,
                 value[15:8],
                 flash.program_failures
                 ));
  end
  checkpoint(cfg.capacity);
endtask

// Parity of the last group of one superblock, by the reference layout
// The roles of the last group's dies from the programs a superblock got
// before its first erase. GC picks a superblock flagged by a failed program
// at once, so it can be erased before the checkpoint reads its record.
function automatic void expect_last_group_programs(int unsigned sb, int parity_die, int data_die,
                                                   string what);
  int unsigned base;
  bit parity_dies[int unsigned];
  bit data_dies[int unsigned];
  base = NumDies - NumDies % GroupWidth;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.block != sb) begin
      continue;
    end
    if (chan_events[index].cmd.op == CH_ERASE) begin
      break;
    end
    if (chan_events[index].cmd.op != CH_PROGRAM || chan_events[index].die < base) begin
      continue;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
      parity_dies[chan_events[index].die] = 1'b1;
    end else begin
      data_dies[chan_events[index].die] = 1'b1;
    end
  end
  if (parity_dies.num() == 0 && data_dies.num() == 0) begin
    report_error($sformatf("tb: superblock %0d was never opened (%s)", sb, what));
    return;
  end
  $display("tb: superblock %0d erased before the checkpoint, last group parity dies %p, data dies %p (%s)",
           sb, parity_dies, data_dies, what);
  if (parity_dies.num() != (parity_die < 0 ? 0 : 1) ||
      (parity_die >= 0 && !parity_dies.exists(parity_die)) ||
      data_dies.num() != (data_die < 0 ? 0 : 1) || (data_die >= 0 && !data_dies.exists(data_die))) begin
    report_error($sformatf("tb: superblock %0d, last group not as the test set it up (%s)", sb,
                           what));
  end
endfunction

function automatic void expect_last_group(int unsigned sb, int parity_die, int data_die, string what);
  mdn_ref_layout layout;
  int unsigned group;
  int unsigned dies[$];
  if (!bench_check.layouts.exists(sb)) begin
    expect_last_group_programs(sb, parity_die, data_die, what);
    return;
  end
  layout = bench_check.layouts[sb];
  group = layout.num_groups() - 1;
  layout.stripe_dies(group, dies);
  $display("tb: superblock %0d rotation %0d, last group parity %0d and %0d data dies (%s)", sb,
           layout.rotation, layout.parity_of_group[group], dies.size(), what);
  if (layout.parity_of_group[group] != parity_die || (data_die < 0 && dies.size() != 0) ||
      (data_die >= 0 && (dies.size() != 1 || dies[0] != data_die))) begin
    report_error($sformatf(
                 "tb: superblock %0d, last group not as the test set it up (%s): parity %0d, %0d data dies",
                 sb,
                 what,
                 layout.parity_of_group[group],
                 dies.size()
                 ));
  end
endfunction

// A last group of two dies runs as one data and one parity page, and as
// nothing once a retired block or an excluded die leaves it one member
task automatic test_short_group();
  int unsigned first;
  int unsigned units;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  if (NumDies % GroupWidth != 2) begin
    report_error($sformatf("tb: short_group needs a last group of two dies, this build has %0d",
                           NumDies % GroupWidth));
    return;
  end
  first = NumDies - 2;

  // Set up a retired block in superblocks 1 and 2, and a failure in superblock 2
  retired[1] = '0;
  retired[1][first+1] = 1'b1;
  retired[2] = '0;
  retired[2][1] = 1'b1;
  flash.program_fail_at[mdn_tb_nand::key(first+1, 2, 4)] = 1'b1;
  bring_up();

  // Fill superblocks 0 and 1, then part of 2 and 3
  units = 0;
  while (units < 2400) begin
    u_host.write(units % 4096, 16);
    units += 16;
    if (units % 800 == 0) begin
      drain();
      $display("tb: cycle %0d, %0d units written", mdn_tb_pkg::cycle, units);
    end
  end
  u_host.flush();
  drain();
  for (int unsigned lba = 0; lba < 2400; lba += 160) begin
    u_host.read(lba, 16);
  end
  drain();
  checkpoint(cfg.capacity);

  // Check that each superblock holds the case it was set up for
  expect_last_group(0, first, first + 1, "two members, rotation 0");
  expect_last_group(1, -1, -1, "one member left by a retired block");
  expect_last_group(2, first, first + 1, "two members, rotation 2 wraps");
  expect_last_group(3, -1, -1, "one member left by an excluded die");
endtask

// Failed page whose staged LBAs cannot be read back

// A data page of superblock 0 fails and all four DRAM reads of its staged
// P2L beat fail, so the rewrite is left unmapped and the page's LBAs stay on
// the failed page. The superblock must close held: GC never picks or erases
// it while it relocates other victims, and every read still returns its data
// through reconstruction.
task automatic test_fail_staging_lost();
  mdn_ref_layout layout;
  int unsigned capacity;
  int unsigned die;
  int unsigned row;
  int unsigned page_seq;
  int unsigned written;
  int unsigned lost_entries;
  int unsigned kept_first;
  logic [31:0] fail_info;
  logic [31:0] value;
  int unsigned empty[int unsigned];
  capacity = gc_capacity();
  if (NumBlocks > 8) begin
    report_error("tb: fail_staging_lost runs in the proof build only");
    return;
  end
  gc_world(capacity, 2, 3);
  bench_check.ordered_units = 1'b0;
  u_host.quiet = 1'b1;

  // Keep the die in service. Every read of a kept LBA fails on NAND and counts
  // as a failure of its die, so four reads in a row would declare it failed.
  cfg.fail_threshold = 8'd255;

  // Fail the second data page of row 1 and every read of its staged beat
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  row = 1;
  die = layout.data_dies[1];
  page_seq = row * layout.data_dies.size() + 1;
  kept_first = page_seq * SectorsPerPage;
  flash.program_fail_at[mdn_tb_nand::key(die, 0, row)] = 1'b1;
  dram_knobs.read_error_count_at[cfg.staging_base+40'(page_seq*16)] = 4;
  fail_info = {2'b00, 8'(die), 12'd0, 10'(row)};
  bench_check.keep_failed_page(die, 0, row);
  gc_model.set_held(0);
  $display("tb: die %0d block 0 page %0d fails, its staged beat %0d (LBAs %0d to %0d) reads fail",
           die, row, page_seq, kept_first, kept_first + SectorsPerPage - 1);
  gc_bring_up(empty);
  u_fw.write_reg(RegIntEnable, IntErrorLogged);

  // Fill the drive once
  write_range(0, capacity);
  drain(400_000);
  read_all(capacity);
  u_fw.read_reg(RegIntStatus, value);
  if ((value & IntErrorLogged) == 0 || !irq) begin
    report_error($sformatf("tb: INT_STATUS %08h, interrupt %0d after the lost rewrite", value,
                           irq));
  end
  u_fw.read_log();
  lost_entries = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == ERR_SRC_ALLOC &&
        u_fw.log_entries[index].code == ERR_LOST) begin
      lost_entries++;
      if (u_fw.log_entries[index].info != fail_info) begin
        report_error($sformatf("tb: lost rewrite logged with info %08h, expected %08h",
                               u_fw.log_entries[index].info, fail_info));
      end
    end
  end
  if (lost_entries != 1) begin
    report_error($sformatf("tb: %0d lost-rewrite entries from the allocator, expected 1",
                           lost_entries));
  end

  // Overwrite the rest of the drive until GC has relocated other victims
  $display("tb: overwriting all but LBAs %0d to %0d", kept_first, kept_first + SectorsPerPage - 1);
  written = 0;
  while (written < 3 * capacity) begin
    int unsigned lba;
    lba = $urandom_range(capacity - 1);
    if (lba >= kept_first && lba < kept_first + SectorsPerPage) begin
      continue;
    end
    if ($urandom_range(99) < 25) begin
      u_host.read(lba, 1);
    end else begin
      u_host.write(lba, 1);
      written++;
    end
  end
  drain(400_000);
  expect_threshold_reached();

  // Superblock 0 is never erased, and its kept LBAs still read back
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == 0) begin
      report_error($sformatf("tb: superblock 0 erased while it is held: %s",
                             chan_events[index].describe()));
    end
  end
  $display("tb: %0d victims picked, %0d erased", gc_model.picks.size(),
           gc_model.victims_erased());
  read_all(capacity);
  gc_checkpoint(capacity);
  if (bench_check.kept_lbas != SectorsPerPage) begin
    report_error($sformatf("tb: %0d LBAs stay on the failed page, expected %0d",
                           bench_check.kept_lbas, SectorsPerPage));
  end
endtask
