// Garbage collection tests, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Proof build: 160 LBAs on eight superblocks of 84 units. Default build:
// four superblocks of two dies (4,092 units each) and 2,048 LBAs.
function automatic int unsigned gc_capacity();
  return NumBlocks > 8 ? 2048 : 160;
endfunction

function automatic int unsigned gc_usable();
  return NumBlocks > 8 ? 4 : NumBlocks;
endfunction

task automatic gc_bring_up(int unsigned erase_counts[int unsigned]);
  if (NumBlocks > 8) begin
    bring_up_scaled(gc_usable(), erase_counts);
  end else if (erase_counts.num() != 0) begin
    bit none[int unsigned];
    bring_up_loaded(erase_counts, none);
  end else begin
    bring_up();
  end
endtask

// Write LBAs in order, four at a time
task automatic write_range(int unsigned first, int unsigned count);
  for (int unsigned lba = first; lba < first + count; lba += 4) begin
    u_host.write(lba, first + count - lba < 4 ? first + count - lba : 4);
  end
endtask

// Fill to the GC threshold and overwrite at random for several drive writes
task automatic test_gc_fill();
  int unsigned drive_writes;
  int unsigned capacity;
  int unsigned written;
  int unsigned empty[int unsigned];
  longint unsigned start_cycle;
  longint unsigned start_units;
  longint unsigned start_programmed;
  longint unsigned start_relocated;
  if (!$value$plusargs("drive_writes=%d", drive_writes)) begin
    drive_writes = NumBlocks > 8 ? 3 : 5;
  end
  capacity = gc_capacity();

  // Keep GC_START below the free count of the compacted proof drive. Its 160
  // LBAs fill two closed superblocks, and with both streams open that leaves
  // four free, so a GC_START of 4 would relocate full victims for ever.
  gc_world(capacity, 2, 3);
  gc_bring_up(empty);
  u_host.quiet = 1'b1;

  // Fill the drive once
  $display("tb: filling %0d LBAs", capacity);
  write_range(0, capacity);
  drain(NumBlocks > 8 ? 4_000_000 : 400_000);
  read_all(capacity);

  // Overwrite at random, reading as we go
  start_cycle = mdn_tb_pkg::cycle;
  start_units = model.host_units_written;
  start_programmed = gc_model.host_units_programmed + gc_model.relocated_units;
  start_relocated = gc_model.relocated_units;
  written = 0;
  while (written < drive_writes * capacity) begin
    int unsigned count;
    int unsigned lba;
    count = $urandom_range(4, 1);
    lba = $urandom_range(capacity - count);
    if ($urandom_range(99) < 30) begin
      u_host.read(lba, count);
    end else begin
      u_host.write(lba, count);
      written += count;
    end
    if (written % (capacity / 2) < count) begin
      $display("tb: cycle %0d, %0d units overwritten, %0d victims, %0d units relocated",
               mdn_tb_pkg::cycle, written, gc_model.picks.size(), gc_model.relocated_units);
    end
  end
  drain(NumBlocks > 8 ? 4_000_000 : 400_000);
  expect_threshold_reached();
  gc_report(NumBlocks > 8 ? "gc_fill_def" : "gc_fill_proof", mdn_tb_pkg::cycle - start_cycle,
            model.host_units_written - start_units,
            gc_model.host_units_programmed + gc_model.relocated_units - start_programmed,
            gc_model.relocated_units - start_relocated);
  if (stripes.gc_checked == 0) begin
    report_error("tb: no stripe of the GC stream was checked against its parity");
  end
  read_all(capacity);
  gc_checkpoint(capacity);
endtask

// Superblock 0 of the proof build full of LBAs 0 to 83, then LBAs past it
// overwritten so that only the given LBAs stay valid in it
task automatic victim_with(int unsigned keep[$]);
  int unsigned per_sb;
  per_sb = units_per_superblock();
  write_range(0, per_sb);
  drain();
  for (int unsigned lba = 0; lba < per_sb; lba++) begin
    if (!(lba inside {keep})) begin
      u_host.write(lba, 1);
    end
  end
  u_host.flush();
  drain();
  if (block_of(keep[0]) != 0) begin
    report_error($sformatf("tb: lba %0d is not in superblock 0", keep[0]));
  end
endtask

// A host write racing relocation of the same LBA in both orders, and a trim
// of an LBA whose relocation is in flight, both before and after the GC
// program
task automatic test_gc_race();
  int unsigned keep[$];
  logic [63:0] seeds[int unsigned];
  bit ok;
  bit host_after_gc;
  bit trim_after_gc;
  longint unsigned start;
  gc_world(256, 0, 0);
  bring_up();
  keep = '{5, 17, 40, 60, 70};
  victim_with(keep);
  foreach (keep[index]) begin
    void'(model.expect_lba(keep[index], seeds[keep[index]]));
  end

  // Slow source reads leave time for the host to come first
  chan_knobs.latency(3000, 3000, 200, 400);
  start = mdn_tb_pkg::cycle;
  flag_by_read(70);
  wait_pick(0, start, 100_000, ok);
  u_host.write(5, 1);
  u_host.trim(40, 1);

  // Once a GC program carries lba 17 or 60, the host follows it
  chan_knobs.latency(20, 60, 4000, 4000);
  host_after_gc = 1'b0;
  trim_after_gc = 1'b0;
  while ((!host_after_gc || !trim_after_gc) && mdn_tb_pkg::cycle - start < 200_000) begin
    step();
    foreach (chan_events[index]) begin
      if (chan_events[index].kind != mdn_tb_chan_event::KIND_GC_DATA || chan_events[index].done) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        if (!host_after_gc && buffer.holds_seed(chan_events[index].cmd.handle[sector], seeds[17])) begin
          host_after_gc = 1'b1;
          u_host.write(17, 1);
        end
        if (!trim_after_gc && buffer.holds_seed(chan_events[index].cmd.handle[sector], seeds[60])) begin
          trim_after_gc = 1'b1;
          u_host.trim(60, 1);
        end
      end
    end
  end
  if (!host_after_gc || !trim_after_gc) begin
    report_error("tb: no GC program of lba 17 or 60 was seen");
  end
  chan_knobs.latency(20, 60, 60, 200);
  drain();
  wait_erased(0, start, 300_000, ok);
  read_all(96);
  gc_checkpoint(96);
endtask

// A read translated to a victim waits on a busy die while GC empties the
// victim; the erase of that die must wait for the read
task automatic test_gc_erase_fence();
  int unsigned keep[$];
  mdn_tb_nand::location_t held;
  mdn_tb_nand::location_t flagged;
  int unsigned blockers[$];
  longint unsigned start;
  longint unsigned read_done;
  bit ok;
  gc_world(256, 0, 0);
  cfg.read_burst = 8'd1;
  bring_up();

  // Lba 10 stays valid in superblock 0; lba 2 on another die marks it
  keep = '{10, 2};
  victim_with(keep);
  void'(lba_where(10, held));
  void'(lba_where(2, flagged));
  if (held.die == flagged.die) begin
    report_error($sformatf("tb: lbas 10 and 2 share die %0d", held.die));
  end

  // Three reads of other superblocks on the held die go first
  write_range(100, 60);
  u_host.flush();
  drain();
  for (int unsigned lba = 100; lba < 160 && blockers.size() < 3; lba++) begin
    mdn_tb_nand::location_t where;
    if (lba_where(lba, where) && where.die == held.die && where.block != 0) begin
      blockers.push_back(lba);
    end
  end
  chan_knobs.die_read_latency[held.die] = 6000;
  start = mdn_tb_pkg::cycle;
  foreach (blockers[index]) begin
    u_host.read(blockers[index], 1);
  end
  u_host.read(10, 1);
  u_host.write(10, 1);
  flag_by_read(keep[1]);
  wait_erased(0, start, 200_000, ok);
  drain();
  chan_knobs.die_read_latency.delete();

  // The NAND read of lba 10's old page must have reported before the erase
  read_done = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].die == held.die &&
        chan_events[index].cmd.block == 0 && chan_events[index].cmd.page == held.page &&
        chan_events[index].issue_cycle > start) begin
      read_done = chan_events[index].done_cycle;
    end
  end
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].die == held.die &&
        chan_events[index].cmd.block == 0 && chan_events[index].issue_cycle > start &&
        read_done != 0 && chan_events[index].issue_cycle < read_done) begin
      report_error($sformatf(
                   "tb: erase of die %0d block 0 at cycle %0d, before the held read reported at %0d",
                   held.die, chan_events[index].issue_cycle, read_done));
    end
  end
  read_all(160);
  gc_checkpoint(160);
endtask

// A superblock closed early after a program failure is picked at once, with
// programs slow enough that an address read passing a queued program would
// find an erased page
task automatic test_gc_early_close();
  int unsigned die;
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 2000, 3000);
  bring_up();
  die = data_die_of_first_superblock(1);
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 2)] = 1'b1;
  start = mdn_tb_pkg::cycle;
  write_range(0, 40);
  drain(400_000);
  wait_pick(0, start, 200_000, ok);
  wait_erased(0, start, 400_000, ok);
  expect_logged(ERR_PROG_FAIL, "program failure");
  read_all(40);
  gc_checkpoint(40);
endtask

// A host read forwarded to a GC handle whose release comes long after the
// program reports; the handle stays out of the pool until then
task automatic test_gc_late_release();
  int unsigned keep[$];
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  cfg.gc_handle_count = 20'd8;
  bring_up();
  for (int unsigned lba = 0; lba < 40; lba++) begin
    keep.push_back(lba * 2);
  end
  victim_with(keep);
  u_host.release_delay = 60_000;
  chan_knobs.latency(20, 60, 6000, 6000);
  start = mdn_tb_pkg::cycle;
  flag_by_read(0);
  wait_pick(0, start, 100_000, ok);

  // Read the victim's LBAs until one is answered from a GC handle
  while (u_host.gc_forwards == 0 && mdn_tb_pkg::cycle - start < 300_000) begin
    for (int unsigned index = 0; index < keep.size(); index += 4) begin
      u_host.read(keep[index], 1);
    end
    repeat (200) step();
  end
  $display("tb: %0d reads answered from GC handles", u_host.gc_forwards);
  if (u_host.gc_forwards == 0) begin
    report_error("tb: no read was answered from a GC handle");
  end
  drain(400_000);
  repeat (u_host.release_delay + 1000) step();
  chan_knobs.latency(20, 60, 60, 200);
  wait_erased(0, start, 400_000, ok);
  read_all(84);
  gc_checkpoint(84);
endtask

// One relocated sector alone in the GC stream's open page still commits,
// and its victim is erased
task automatic test_gc_lone_sector();
  int unsigned keep[$];
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  bring_up();
  keep = '{33};
  victim_with(keep);
  start = mdn_tb_pkg::cycle;
  flag_by_read(33);
  wait_erased(0, start, 100_000, ok);
  if (ok) begin
    $display("tb: victim with one valid sector erased %0d cycles after its flag",
             gc_model.picks[pick_of(0, start)].erase_done_cycle - start);
  end
  if (block_of(33) == 0) begin
    report_error("tb: lba 33 is still only in its victim");
  end
  read_all(84);
  gc_checkpoint(84);
endtask

// Cold full superblocks at the lowest erase count and a spread past
// WL_THRESHOLD while host writes wait for credits: writes keep going and no
// wear-leveling victim is picked while they wait
task automatic test_gc_wear_credit();
  int unsigned erase_counts[int unsigned];
  int unsigned cold;
  int unsigned hot;
  longint unsigned last_done;
  longint unsigned longest_gap;
  longint unsigned bound;
  int unsigned completed_before;
  int unsigned threshold;
  int unsigned start;
  int unsigned rounds;
  // One cold superblock and a hot set larger than a superblock, so that
  // writes outrun GC. Credits granted above GC_THRESHOLD are kept, and a
  // host stream throttled at a threshold of 2 waits for a superblock before
  // it can spend them, so in the proof build the threshold is 3 and the hot
  // set of 140 keeps the drive near it while the writes go on.
  cold = NumBlocks > 8 ? 4092 : 84;
  hot = NumBlocks > 8 ? 512 : 140;
  threshold = NumBlocks > 8 && !$test$plusargs("tight_credits") ? 2 : 3;
  start = $test$plusargs("tight_credits") || NumBlocks > 8 ? 3 : 4;
  rounds = NumBlocks > 8 ? 24 : 12;
  void'($value$plusargs("hot=%d", hot));
  void'($value$plusargs("threshold=%d", threshold));
  void'($value$plusargs("start=%d", start));
  void'($value$plusargs("rounds=%d", rounds));

  // With +tight_credits GC starts only at the threshold, so no credits are
  // saved up before writes are throttled and writes wait for every grant
  gc_world(cold + hot, threshold, start);
  cfg.wl_threshold = 14'd10;
  cfg.wl_ratio = 8'd1;
  for (int unsigned sb = 0; sb < (NumBlocks > 8 ? 5 : NumBlocks); sb++) begin
    erase_counts[sb] = sb < (NumBlocks > 8 ? 1 : 2) ? 0 : 20;
  end
  if (NumBlocks > 8) begin
    bring_up_scaled(5, erase_counts);
  end else begin
    gc_bring_up(erase_counts);
  end
  u_host.quiet = 1'b1;
  poll_status_start();

  // Cold data first, into the superblocks of erase count 0
  write_range(0, cold);
  drain(NumBlocks > 8 ? 4_000_000 : 400_000);

  // Hot data overwritten until the free count holds at the threshold
  bound = NumBlocks > 8 ? 400_000 : 60_000;
  longest_gap = 0;
  last_done = mdn_tb_pkg::cycle;
  completed_before = u_host.completed;
  for (int unsigned round = 0; round < rounds; round++) begin
    for (int unsigned lba = cold; lba < cold + hot; lba += 4) begin
      u_host.write(lba, 4);
      if (u_host.completed != completed_before) begin
        completed_before = u_host.completed;
        last_done = mdn_tb_pkg::cycle;
      end
      if (mdn_tb_pkg::cycle - last_done > longest_gap) begin
        longest_gap = mdn_tb_pkg::cycle - last_done;
      end
    end
    $display(
        "tb: cycle %0d round %0d, %0d victims (%0d in credit waits), spread %0d, longest write wait %0d, %0d cycles of credit wait",
        mdn_tb_pkg::cycle, round, gc_model.picks.size(), gc_model.picks_in_wait,
        gc_model.erase_spread(), longest_write_wait, credit_wait_cycles);
  end
  drain(NumBlocks > 8 ? 4_000_000 : 400_000);
  poll_status_stop();
  expect_threshold_reached();
  $display("MEASURE gc_wear_credit_longest_completion_gap=%0d", longest_gap);
  $display("tb: %0d cycles with host writes waiting for credits, %0d waiting for a superblock",
           credit_wait_cycles, sb_wait_cycles);
  if (credit_wait_cycles == 0) begin
    report_error("tb: host writes never waited for credits, so the test shows nothing");
  end
  $display("tb: %0d victims picked while host writes waited for credits", gc_model.picks_in_wait);
  if (credit_wait_cycles != 0 && gc_model.picks_in_wait == 0) begin
    report_error("tb: no victim was picked while host writes waited for credits");
  end
  if (longest_gap > bound) begin
    report_error($sformatf("tb: host writes made no progress for %0d cycles, bound %0d",
                           longest_gap, bound));
  end
  if (gc_model.wear_picks_in_wait != 0) begin
    report_error($sformatf("tb: %0d victims outside the normal order while writes waited",
                           gc_model.wear_picks_in_wait));
  end
  read_all(cold + hot);
  gc_checkpoint(cold + hot);
endtask

// A program failure on a GC destination page is rewritten like a host page
task automatic test_gc_prog_fail();
  int unsigned keep[$];
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  bring_up();
  for (int unsigned lba = 0; lba < 30; lba++) begin
    keep.push_back(lba * 2 + 1);
  end
  victim_with(keep);
  chan_knobs.gc_program_fails = 1;
  start = mdn_tb_pkg::cycle;
  flag_by_read(1);
  wait_erased(0, start, 300_000, ok);
  if (chan_knobs.gc_program_fails != 0) begin
    report_error("tb: no GC data page was programmed");
  end
  expect_logged(ERR_PROG_FAIL, "GC program failure");
  read_all(84);
  gc_checkpoint(84);
endtask

// A victim's erase fails on one die: the block is retired and the
// superblock comes back without it
task automatic test_gc_erase_fail();
  int unsigned keep[$];
  int unsigned die;
  longint unsigned start;
  longint unsigned erased_at;
  sb_record_t record;
  bit reopened;
  bit ok;
  // The writes below fill more than the drive, so GC must free space
  gc_world(256, 2, 3);
  bring_up();
  keep = '{3, 50};
  victim_with(keep);
  die = data_die_of_first_superblock(2);
  flash.erase_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;
  start = mdn_tb_pkg::cycle;
  flag_by_read(3);
  wait_erased(0, start, 200_000, ok);
  erased_at = mdn_tb_pkg::cycle;

  // Give the erase result time to reach the log and the record
  record = bench_check.read_record(0);
  while (!record.retired[die] && mdn_tb_pkg::cycle - erased_at < 20_000) begin
    repeat (100) step();
    record = bench_check.read_record(0);
  end
  $display("tb: record of superblock 0 read %0d cycles after its last erase reported",
           mdn_tb_pkg::cycle - erased_at);
  if (!record.retired[die]) begin
    report_error($sformatf("tb: die %0d is not retired in the record of superblock 0", die));
  end
  expect_logged(ERR_ERASE_FAIL, "erase failure");

  // Write on until superblock 0 opens again
  reopened = 1'b0;
  for (int unsigned round = 0; round < 12 && !reopened; round++) begin
    write_range(100, 84);
    drain();
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.block == 0 &&
          chan_events[index].issue_cycle > erased_at) begin
        reopened = 1'b1;
        if (chan_events[index].die == die) begin
          report_error($sformatf("tb: program on retired die %0d of superblock 0: %s", die,
                                 chan_events[index].describe()));
        end
      end
    end
  end
  if (!reopened) begin
    report_error("tb: superblock 0 was never used again after its erase");
  end else begin
    record = bench_check.read_record(0);
    if (record.member[die]) begin
      report_error($sformatf("tb: superblock 0 opened again with retired die %0d as a member", die));
    end
  end
  read_all(184);
  gc_checkpoint(184);
endtask

// An uncorrectable source read. Without reconstruction the sector becomes
// lost and reads as uncorrectable; with +recon it is rebuilt from its stripe.
task automatic test_gc_uncorr_source();
  int unsigned keep[$];
  mdn_tb_nand::location_t where;
  longint unsigned start;
  logic [31:0] entry;
  bit ok;
  gc_world(256, 0, 0);
  bring_up();
  keep = '{12, 13, 45};
  victim_with(keep);
  void'(lba_where(13, where));
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  if (!gc_recon_present) begin
    model.mark_unreadable(13);
  end
  start = mdn_tb_pkg::cycle;
  flag_by_read(45);
  wait_erased(0, start, 200_000, ok);
  flash.read_uncorr_at.delete();
  read_all(84);
  drain();
  if (!gc_recon_present) begin : lost_entry
    bit found;
    expect_logged(ERR_LOST, "lost sector");
    found = 1'b0;
    foreach (u_fw.log_entries[index]) begin
      if (u_fw.log_entries[index].code == ERR_LOST && u_fw.log_entries[index].info == 13) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      report_error("tb: no lost-sector entry names lba 13");
    end
  end
  gc_checkpoint(84);
  entry = bench_check.l2p_entry(13);
  if (!gc_recon_present && entry != L2pLost) begin
    report_error($sformatf("tb: L2P of lba 13 is %08h after an unrecoverable relocation, expected lost",
                           entry));
  end
  if (gc_recon_present && (entry == L2pLost || entry == L2pUnmapped)) begin
    report_error($sformatf("tb: L2P of lba 13 is %08h, expected the rebuilt sector", entry));
  end
endtask

// Every page of one data die of the victim reads uncorrectable while slow
// host reads crowd the dies, so that many GC source reads wait for
// reconstruction at once beside a read pool full of host reads. The victim
// must still be relocated and erased, and every read must return its data.
task automatic test_gc_uncorr_many();
  int unsigned keep[$];
  int unsigned per_sb;
  int unsigned bad_die;
  int unsigned flag_lba;
  mdn_tb_nand::location_t where;
  longint unsigned start;
  bit ok;
  gc_world(256, 0, 0);
  // Every read of the die fails, which must not declare it failed here
  cfg.fail_threshold = 8'd0;
  bring_up();
  per_sb = units_per_superblock();
  for (int unsigned lba = 0; lba < per_sb; lba++) begin
    keep.push_back(lba);
  end
  victim_with(keep);

  // Make one data die of the victim unreadable
  void'(lba_where(0, where));
  bad_die = where.die;
  for (int unsigned page = 0; page < PagesPerBlock; page++) begin
    flash.read_uncorr_at[mdn_tb_nand::key(bad_die, 0, page)] = '1;
  end
  flag_lba = 0;
  for (int unsigned lba = 0; lba < per_sb; lba++) begin
    void'(lba_where(lba, where));
    if (where.die != bad_die) begin
      flag_lba = lba;
      break;
    end
  end
  $display("tb: die %0d of superblock 0 reads uncorrectable, lba %0d flags it", bad_die,
           flag_lba);

  // Slow reads keep the host reads at the dies while the victim relocates
  chan_knobs.latency(3000, 6000, 200, 400);
  start = mdn_tb_pkg::cycle;
  flag_by_read(flag_lba);
  for (int unsigned index = 0; index < 240; index++) begin
    u_host.read($urandom_range(per_sb - 1), 1);
  end
  wait_erased(0, start, 1_000_000, ok);
  $display("tb: %0d GC source reads and host reads waited for reconstruction at most at once",
           max_held_reads);
  flash.read_uncorr_at.delete();
  chan_knobs.latency(20, 60, 200, 400);
  read_all(per_sb);
  drain();
  gc_checkpoint(per_sb);
endtask

// Quiesce while a victim is relocating: the stop sequence must still reach
// STATUS.IDLE, and the saved map and table must match the model
task automatic test_gc_quiesce();
  int unsigned keep[$];
  int unsigned opened[int unsigned];
  logic [31:0] status;
  longint unsigned start;
  longint unsigned quiesce_cycle;
  bit ok;
  bit idle;
  gc_world(256, 0, 0);
  bring_up();
  for (int unsigned lba = 0; lba < 40; lba++) begin
    keep.push_back(lba * 2);
  end
  victim_with(keep);

  // Slow source reads keep the relocation in flight at the quiesce
  chan_knobs.latency(1500, 2500, 200, 400);
  start = mdn_tb_pkg::cycle;
  flag_by_read(0);
  wait_pick(0, start, 100_000, ok);
  drain();
  quiesce_cycle = mdn_tb_pkg::cycle;
  $display("tb: quiesce at cycle %0d, %0d units relocated so far", quiesce_cycle,
           gc_model.relocated_units);
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;

  // Wait for IDLE, then list the superblocks programmed since the quiesce
  idle = 1'b0;
  while (!idle && mdn_tb_pkg::cycle - quiesce_cycle < 300_000) begin
    u_fw.read_reg(RegStatus, status);
    idle = (status & StatusIdle) != 0;
    repeat (8) step();
  end
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].issue_cycle > quiesce_cycle) begin
      opened[chan_events[index].cmd.block] = 1'b1;
    end
  end
  $display("tb: %0d superblocks programmed after the quiesce, %0d victims erased",
           opened.num(), gc_model.victims_erased());
  if (!idle) begin
    report_error($sformatf("tb: STATUS.IDLE not set %0d cycles after CTRL.QUIESCE (STATUS %08h)",
                           mdn_tb_pkg::cycle - quiesce_cycle, status));
    return;
  end
  $display("tb: idle %0d cycles after the quiesce", mdn_tb_pkg::cycle - quiesce_cycle);
  u_fw.map_clean();
  u_fw.table_save();
  bench_check.check_checkpoint(84);
endtask

// Pad units in the stripes of the GC stream, from the die models. A stripe
// is padded while GC still has data to place when a later GC stripe holds
// relocated data.
task automatic count_gc_stripe_pads(output int unsigned data_stripes,
                                    output int unsigned early_pads, output int unsigned last_pads);
  bit gc_block[int unsigned];
  longint unsigned first_cycle[longint unsigned];
  int unsigned data_units[longint unsigned];
  int unsigned pad_units[longint unsigned];
  longint unsigned last_data_cycle;
  data_stripes = 0;
  early_pads = 0;
  last_pads = 0;
  last_data_cycle = 0;

  // Find the superblocks of the GC stream
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      gc_block[chan_events[index].cmd.block] = 1'b1;
    end
  end

  // Count data and pad units of each stripe, keyed by block, row and group
  foreach (chan_events[index]) begin
    mdn_tb_chan_event event_entry;
    longint unsigned stripe;
    int unsigned pads;
    event_entry = chan_events[index];
    if (!gc_block.exists(event_entry.cmd.block) ||
        !(event_entry.kind inside {mdn_tb_chan_event::KIND_GC_DATA,
                                   mdn_tb_chan_event::KIND_PAD})) begin
      continue;
    end
    stripe = (longint'(event_entry.cmd.block) << 32) | (longint'(event_entry.cmd.page) << 16) |
        longint'(event_entry.die / GroupWidth);
    pads = 0;
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (event_entry.kind == mdn_tb_chan_event::KIND_PAD ||
          event_entry.cmd.handle[sector] == cfg.pad_handle) begin
        pads++;
      end
    end
    if (!first_cycle.exists(stripe) || event_entry.issue_cycle < first_cycle[stripe]) begin
      first_cycle[stripe] = event_entry.issue_cycle;
    end
    data_units[stripe] = (data_units.exists(stripe) ? data_units[stripe] : 0) + SectorsPerPage -
        pads;
    pad_units[stripe] = (pad_units.exists(stripe) ? pad_units[stripe] : 0) + pads;
  end

  // The last stripe with relocated data may be padded, no earlier one
  foreach (first_cycle[stripe]) begin
    if (data_units[stripe] != 0) begin
      data_stripes++;
      if (first_cycle[stripe] > last_data_cycle) begin
        last_data_cycle = first_cycle[stripe];
      end
    end
  end
  foreach (first_cycle[stripe]) begin
    if (first_cycle[stripe] < last_data_cycle) begin
      early_pads += pad_units[stripe];
    end else begin
      last_pads += pad_units[stripe];
    end
  end
endtask

// Wide build: a victim with six full stripes of group width 32 fills the GC
// stream's stripes with relocated data, because GC handles return once their
// page has programmed rather than when their stripe commits
task automatic test_gc_wide_stripes();
  int unsigned die;
  int unsigned lba_count;
  int unsigned stripes_full;
  int unsigned data_stripes;
  int unsigned early_pads;
  int unsigned last_pads;
  longint unsigned start;
  bit ok;
  mdn_ref_layout layout;
  if (GroupWidth < 32) begin
    report_error($sformatf("tb: gc_wide_stripes needs group width 32, the build has %0d",
                           GroupWidth));
    return;
  end
  stripes_full = 6;
  lba_count = stripes_full * (GroupWidth - 1) * SectorsPerPage;
  gc_world(lba_count + 64, 0, 0);
  cfg.gc_handle_count = 20'd64;
  bench_check.ordered_units = 1'b0;
  bring_up();

  // Fail a data page of the sixth group in row 0, which closes superblock 0
  // early and flags it, so GC relocates the five groups ahead of it at once
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  die = layout.data_dies[(stripes_full - 1) * (GroupWidth - 1) + 3];
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;
  $display("tb: the program of die %0d block 0 page 0 will fail", die);
  start = mdn_tb_pkg::cycle;
  write_range(0, lba_count);
  drain(2_000_000);
  wait_pick(0, start, 2_000_000, ok);
  wait_erased(0, start, 4_000_000, ok);
  expect_logged(ERR_PROG_FAIL, "program failure");

  // Count the pad units of the GC stream's stripes
  count_gc_stripe_pads(data_stripes, early_pads, last_pads);
  $display("tb: %0d GC stripes with relocated data, %0d pad units before the last, %0d in it",
           data_stripes, early_pads, last_pads);
  $display("MEASURE gc_wide_stripes_early_pad_units=%0d", early_pads);
  if (data_stripes < stripes_full - 2) begin
    report_error($sformatf("tb: only %0d GC stripes hold relocated data", data_stripes));
  end
  if (early_pads != 0) begin
    report_error($sformatf("tb: %0d pad units in GC stripes while GC still had data to place",
                           early_pads));
  end
  read_all(lba_count);
  gc_checkpoint(lba_count);
endtask

// Read STATUS and INT_STATUS and compare the want of space that no victim can
// give with what the model expects
task automatic check_no_space(string label, bit expected);
  logic [31:0] status;
  logic [31:0] causes;
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegIntStatus, causes);
  $display("tb: %s: STATUS %08h, INT_STATUS %08h, interrupt %b", label, status, causes, irq);
  if (((status & StatusGcNoSpace) != 0) != expected) begin
    report_error($sformatf("tb: %s: STATUS.GC_NO_SPACE is %0d, expected %0d", label,
                           (status & StatusGcNoSpace) != 0, expected));
  end
  if (((causes & IntGcNoSpace) != 0) != expected || irq !== expected) begin
    report_error($sformatf("tb: %s: INT_STATUS.GC_NO_SPACE %0d and interrupt %b, expected %0d",
                           label, (causes & IntGcNoSpace) != 0, irq, expected));
  end
endtask

// Four full superblocks with GC_START at 4: no victim gains space, so GC
// picks none and says so, until overwrites leave a victim worth relocating
task automatic test_gc_no_space();
  int unsigned per_sb;
  int unsigned capacity;
  int unsigned overwrite;
  int unsigned victim;
  int expected;
  logic [31:0] status;
  bit ok;
  longint unsigned mark;
  per_sb = units_per_superblock();
  capacity = 4 * per_sb;
  overwrite = per_sb / 2;
  gc_world(capacity, 2, 4);
  bring_up();
  u_host.quiet = 1'b1;
  u_fw.write_reg(RegIntEnable, IntGcNoSpace);

  // Fill four superblocks once, in order
  $display("tb: filling %0d LBAs, four superblocks of %0d units", capacity, per_sb);
  write_range(0, capacity);
  u_host.flush();
  drain();
  victim = block_of(0);
  repeat (100_000) step();
  expected = gc_model.expect_no_space(mdn_tb_pkg::cycle);
  $display("tb: cycle %0d, %0d victims, model expects GC_NO_SPACE %0d", mdn_tb_pkg::cycle,
           gc_model.picks.size(), expected);
  if (expected != 1) begin
    report_error("tb: the filled drive does not leave GC without a victim, so the test shows nothing");
  end
  if (gc_model.picks.size() != 0) begin
    report_error($sformatf("tb: %0d victims picked that gain no space", gc_model.picks.size()));
  end
  check_no_space("full drive", 1'b1);

  // Clear the cause, then overwrite half of the first superblock
  u_fw.write_reg(RegIntStatus, IntGcNoSpace);
  step();
  u_fw.read_reg(RegIntStatus, status);
  if ((status & IntGcNoSpace) != 0 || irq !== 1'b0) begin
    report_error($sformatf("tb: INT_STATUS %08h and interrupt %b after the clear", status, irq));
  end
  mark = mdn_tb_pkg::cycle;
  $display("tb: overwriting LBAs 0 to %0d of superblock %0d", overwrite - 1, victim);
  write_range(0, overwrite);
  u_host.flush();
  wait_pick(victim, mark, 400_000, ok);
  if (ok) begin
    u_fw.read_reg(RegStatus, status);
    if ((status & StatusGcNoSpace) != 0) begin
      report_error($sformatf("tb: STATUS %08h still shows GC_NO_SPACE after victim %0d", status,
                             victim));
    end
    wait_erased(victim, mark, 400_000, ok);
  end
  drain();
  wait_gc_settled(400_000);
  repeat (20_000) step();
  expected = gc_model.expect_no_space(mdn_tb_pkg::cycle);
  $display("tb: cycle %0d, %0d victims, model expects GC_NO_SPACE %0d", mdn_tb_pkg::cycle,
           gc_model.picks.size(), expected);
  if (expected != 1) begin
    report_error("tb: the model expects a victim that gains space after the first one");
  end else begin
    check_no_space("after the victim", 1'b1);
  end
  if (gc_model.picks.size() != 1) begin
    report_error($sformatf("tb: %0d victims, expected superblock %0d alone",
                           gc_model.picks.size(), victim));
  end
  read_all(capacity);
  gc_checkpoint(capacity);
endtask

// The rebuild of a failed die with GC picking at a free count of 2. Victims
// written with every die fill more than one superblock of the narrower GC
// stream, so GC must keep room for all the victims in flight.
task automatic test_gc_failed_die();
  int unsigned die;
  logic [31:0] value;
  bit ok;
  bit stop;
  rebuild_world(small_capacity());
  cfg.gc_start = 2;
  if (NumBlocks <= 8) begin
    cfg.pad_idle = 16'd16384;
  end
  fill_and_pick_die(die);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  stop = 1'b0;
  fork
    light_traffic(rebuild_lbas(), NumBlocks > 8 ? 2000 : 600, NumBlocks > 8 ? 2 : 1, stop);
    begin
      wait_rebuilds(1, rebuild_limit(), ok);
      stop = 1'b1;
    end
  join
  drain();
  u_fw.read_reg(RegStatus, value);
  $display("tb: rebuild %s, STATUS %08h", ok ? "done" : "not done", value);
  predict_reads(rebuild_lbas(), 1'b0);
  rebuild_final_check(rebuild_lbas(), ok);
endtask
