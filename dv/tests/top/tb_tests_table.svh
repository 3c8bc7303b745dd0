// Table commands against running work, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Erases of one block seen at the channel ports since a cycle
function automatic void block_erases(int unsigned sb, longint unsigned after,
                                     output int unsigned issued, output int unsigned done,
                                     input int die = -1);
  issued = 0;
  done = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == sb &&
        chan_events[index].issue_cycle > after && (die < 0 || chan_events[index].die == die)) begin
      issued++;
      if (chan_events[index].done) begin
        done++;
      end
    end
  end
endfunction

function automatic int unsigned block_erases_ok(int unsigned sb, longint unsigned after);
  int unsigned good;
  good = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == sb &&
        chan_events[index].issue_cycle > after && chan_events[index].done &&
        chan_events[index].status == CST_OK) begin
      good++;
    end
  end
  return good;
endfunction

// Superblock entries held in a table image in DRAM
function automatic void read_image(ref logic [127:0] beats[$]);
  beats.delete();
  for (int unsigned beat = 0; beat < 2 * SbWords; beat++) begin
    beats.push_back(dram.read_beat(cfg.table_base + 40'(beat * 16)));
  end
endfunction

function automatic void write_image(ref logic [127:0] beats[$]);
  foreach (beats[beat]) begin
    dram.write_beat(cfg.table_base + 40'(beat * 16), beats[beat], '1);
  end
endfunction

function automatic int unsigned image_free(ref logic [127:0] beats[$]);
  int unsigned free;
  free = 0;
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    if (bench_check.read_table_entry(sb).state == SB_FREE) begin
      free++;
    end
  end
  return free;
endfunction

function automatic void expect_entry(string what, int unsigned sb, sb_state_e state,
                                     int unsigned erase_count, int unsigned valid_count);
  sb_entry_t entry;
  entry = bench_check.read_table_entry(sb);
  $display("tb: %s: superblock %0d is %s, erase count %0d, valid count %0d", what, sb,
           entry.state.name(), entry.erase_count, entry.valid_count);
  if (entry.state != state || entry.erase_count != EraseCountW'(erase_count) ||
      entry.valid_count != ValidCountW'(valid_count)) begin
    report_error($sformatf("tb: %s: expected superblock %0d %s with erase count %0d and valid count %0d",
                           what, sb, state.name(), erase_count, valid_count));
  end
endfunction

task automatic wait_free_count(int unsigned expected, longint unsigned limit, string what);
  logic [31:0] value;
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (64) step();
    u_fw.read_reg(RegFreeCount, value);
  end while (value != expected && mdn_tb_pkg::cycle - start < limit);
  if (value != expected) begin
    report_error($sformatf("tb: FREE_COUNT %0d %s, expected %0d", value, what, expected));
  end
endtask

// A table save while a victim's erase runs holds the victim as relocating with
// its old erase count, and one after the erase holds it free with the count
// raised. The image of the first save is then loaded after a reset, as if the
// erase had run before the reset but after the save: the victim is closed
// again, picked, erased a second time and counted once. With +erase_fail the
// erase of one member fails quickly and the save follows its report.
task automatic test_pr_save_erase();
  int unsigned keep[$];
  int unsigned per_sb;
  int unsigned first_issued;
  int unsigned first_ok;
  int unsigned issued;
  int unsigned done;
  int unsigned free_saved;
  int fail_die;
  longint unsigned start;
  longint unsigned load_cycle;
  logic [127:0] running_image[$];
  logic [127:0] scratch[$];
  new_world(256);
  cfg.gc_threshold = 0;
  cfg.gc_start = 0;
  cfg.gc_handle_count = 20'd64;
  bring_up();
  per_sb = units_per_superblock();

  // Superblock 0 keeps two valid LBAs and is flagged by a corrected read
  keep = '{10, 2};
  victim_with(keep);
  chan_knobs.erase_latency_min = 20_000;
  chan_knobs.erase_latency_max = 20_000;
  fail_die = -1;
  if ($test$plusargs("erase_fail")) begin
    fail_die = int'(NumDies) - 1;
    flash.erase_fail_at[mdn_tb_nand::key(fail_die, 0, 0)] = 1'b1;
    chan_knobs.die_erase_latency[fail_die] = 300;
    $display("tb: the erase of die %0d block 0 fails", fail_die);
  end
  start = mdn_tb_pkg::cycle;
  flag_by_read(keep[1]);
  drain();

  // Save while the victim's erases run
  do begin
    step();
    block_erases(0, start, first_issued, done);
  end while (first_issued == 0 && mdn_tb_pkg::cycle - start < 300_000);
  if (first_issued == 0) begin
    pair_not_reached("superblock 0 was never erased");
    return;
  end
  repeat (200) step();
  if (fail_die >= 0) begin
    do begin
      step();
      block_erases(0, start, issued, done, fail_die);
    end while (done == 0 && mdn_tb_pkg::cycle - start < 300_000);
    repeat (200) step();
  end
  $display("tb: cycle %0d, erase of superblock 0 running, clean and save", mdn_tb_pkg::cycle);
  u_fw.map_clean();
  u_fw.table_save();
  block_erases(0, start, first_issued, done);
  if (done != (fail_die >= 0 ? 1 : 0)) begin
    pair_not_reached($sformatf("%0d erases of superblock 0 reported before the save ended", done));
  end
  expect_entry("saved during the erase", 0, SB_RELOCATING, 0, 0);
  read_image(running_image);
  free_saved = image_free(running_image);

  // Save again once the erase has reported
  chan_knobs.erase_latency_min = 100;
  chan_knobs.erase_latency_max = 300;
  while (done < first_issued && mdn_tb_pkg::cycle - start < 400_000) begin
    step();
    block_erases(0, start, issued, done);
  end
  chan_knobs.die_erase_latency.delete();
  first_ok = block_erases_ok(0, start);
  wait_free_count(free_saved + 1, 20_000, "after the erase");
  u_fw.table_save();
  expect_entry("saved after the erase", 0, SB_FREE, 1, 0);

  // Load the image of the running erase after a reset
  write_image(running_image);
  reset_dut(20);
  step();
  u_fw.configure();
  u_fw.table_load();
  load_cycle = mdn_tb_pkg::cycle;
  wait_free_count(free_saved, 1_000, "after the load");
  enable_allowed = 1'b1;
  u_fw.enable();

  // The victim is taken again and its erase counted once
  do begin
    step();
    block_erases(0, load_cycle, issued, done);
  end while ((issued < first_ok || done < issued) && mdn_tb_pkg::cycle - load_cycle < 300_000);
  $display("tb: cycle %0d, %0d erases of superblock 0 after the load, %0d before it (%0d ok)",
           mdn_tb_pkg::cycle, done, first_issued, first_ok);
  if (done < first_ok) begin
    report_error("tb: superblock 0 was not erased again after the load");
  end
  wait_free_count(free_saved + 1, 20_000, "after the second erase");
  read_all(per_sb);
  drain();
  quiesce_and_save();
  expect_entry("saved after the second erase", 0, SB_FREE, 1, 0);
endtask

// TABLE_INIT and TABLE_LOAD while the block runs on its table are refused with
// pslverr and leave commands, GC and the table alone. With the block disabled
// and idle, a load runs.
task automatic test_pr_table_live();
  logic [31:0] value;
  bit stop;
  bit ok;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 32);
  u_host.flush();
  drain();
  u_fw.write_reg(RegIntStatus, IntTableDone | IntCleanDone);

  // Table commands refused while traffic runs
  pair_table_reads  = 0;
  pair_table_writes = 0;
  stop = 1'b0;
  fork
    begin
      random_traffic(200, 64, 4, 150);
      stop = 1'b1;
    end
    begin
      repeat (1500) step();
      $display("tb: cycle %0d, table init and load with %0d commands in flight",
               mdn_tb_pkg::cycle, u_host.outstanding());
      if (u_host.outstanding() == 0) begin
        pair_not_reached("no command in flight at the table writes");
      end
      table_write_refused(CommandTableInit, "init");
      table_write_refused(CommandTableLoad, "load");
      table_write_refused(CommandTableInit | CommandTableSave, "init and save");
      table_write_refused(CommandTableLoad | CommandMapClean, "load and clean");
      step();
      mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
      u_fw.read_reg(RegStatus, value);
      if ((value & (StatusTableReady | StatusTableBusy | StatusEnabled)) !=
          (StatusTableReady | StatusEnabled)) begin
        report_error($sformatf("tb: STATUS %08h after refused table writes, expected ENABLED and TABLE_READY without TABLE_BUSY",
                               value));
      end
      u_fw.read_reg(RegIntStatus, value);
      if ((value & (IntTableDone | IntCleanDone)) != IntCleanDone) begin
        report_error($sformatf("tb: INT_STATUS %08h after refused table writes and a clean",
                               value));
      end
    end
  join
  drain();
  if (pair_table_reads != 0 || pair_table_writes != 0) begin
    report_error($sformatf("tb: refused table writes moved %0d image beats in and %0d out",
                           pair_table_reads, pair_table_writes));
  end
  read_all(64);

  // Disabled and idle, a load runs and the drive goes on from it
  quiesce_and_save();
  u_fw.write_reg(RegCtrl, 32'h0);
  quiesced = 1'b0;
  u_fw.table_load();
  u_fw.enable();
  u_host.write(100, 8);
  read_all(64);
  u_host.flush();
  drain();
  read_all(112);
  checkpoint(cfg.capacity);
endtask

// A superblock left open by a reset without quiesce: a page of the stripe that
// was open at the reset, whose parity was never programmed, reads normally
// from NAND. With its NAND read failing, the read must not return wrong data.
task automatic test_pr_reset_open_stripe();
  mdn_tb_nand::location_t where;
  logic [63:0] seed;
  longint unsigned clean_cycle;
  int unsigned parity_programs;
  int unsigned stripe_lbas;
  bit after_save;
  after_save = $test$plusargs("after_save");
  stripe_lbas = (GroupWidth - 1) * SectorsPerPage;
  new_world(small_capacity());
  bring_up();
  u_host.quiet = 1'b1;

  // One full stripe with parity, then one page of the next stripe. With +after_save that page
  // is written after a save at rest, in which no stripe waits for its parity, and a second
  // clean puts its map entry in DRAM.
  if (after_save) begin
    write_range(0, stripe_lbas);
    drain();
    for (int unsigned poll = 0; poll < 20_000; poll++) begin
      if (count_programs(mdn_tb_chan_event::KIND_PARITY, 1'b0) == 1 &&
          count_programs(mdn_tb_chan_event::KIND_PARITY, 1'b1) == 0) begin
        break;
      end
      step();
    end
    if (count_programs(mdn_tb_chan_event::KIND_PARITY, 1'b1) != 0) begin
      pair_not_reached("the first stripe's parity is still being programmed at the save");
    end
    repeat (200) step();
    u_fw.map_clean();
    u_fw.table_save();
    $display("tb: cycle %0d, table saved with every stripe's parity programmed",
             mdn_tb_pkg::cycle);
    write_range(stripe_lbas, SectorsPerPage);
  end else begin
    write_range(0, stripe_lbas + SectorsPerPage);
  end
  drain();
  parity_programs = count_programs(mdn_tb_chan_event::KIND_PARITY, 1'b0);
  $display("tb: cycle %0d, %0d parity programs before the reset", mdn_tb_pkg::cycle,
           parity_programs);
  if (parity_programs != 1) begin
    pair_not_reached("the second stripe is not the one left without parity");
  end

  // Clean, save and reset without quiesce
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  if (!after_save) begin
    u_fw.table_save();
  end
  reset_dut(20);
  model.reset_without_quiesce(clean_cycle);
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();

  // The page of the open stripe reads from NAND
  read_all((GroupWidth - 1) * SectorsPerPage + SectorsPerPage);
  void'(model.expect_lba((GroupWidth - 1) * SectorsPerPage, seed));
  if (flash.find_seed(seed, where) == 0) begin
    report_error("tb: the first LBA of the open stripe is on no programmed page");
    return;
  end
  $display("tb: lba %0d on die %0d block %0d page %0d, stripe without parity", 
           (GroupWidth - 1) * SectorsPerPage, where.die, where.block, where.page);

  // A failed NAND read of it is rebuilt or reported, never answered wrong
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'hF;
  model.unreadable[(GroupWidth - 1) * SectorsPerPage] = 1'b1;
  u_host.read((GroupWidth - 1) * SectorsPerPage, 1);
  drain();
  flash.read_uncorr_at.delete();
  model.unreadable.delete();
endtask

// A die excluded by a program failure is let back in by CLEAR_EXCLUSION at a
// random point around the next open of the host stream. Each such superblock
// must hold every unretired die, or every one but the excluded die, and both
// must be seen. Every LBA must then read back.
task automatic test_pr_open_die_mask();
  int unsigned trials;
  int unsigned with_die;
  int unsigned without_die;
  int unsigned current;
  int unsigned opened_sb;
  int unsigned next_lba;
  int unsigned die;
  int unsigned delay;
  int unsigned seen;
  int unsigned row;
  longint unsigned start;
  longint unsigned failed_at;
  mdn_tb_chan_event::kind_e failed_kind;
  int unsigned skipped;
  logic [MaxDies-1:0] unretired;
  sb_record_t record;
  mdn_ref_layout layout;
  bit opened;
  new_world(small_capacity());
  dram_knobs.latency(30, 30, 10, 10);
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  if (!$value$plusargs("trials=%d", trials)) begin
    trials = 16;
  end
  write_range(0, 16);
  drain();
  next_lba = 16;
  with_die = 0;
  without_die = 0;
  skipped = 0;

  for (int unsigned trial = 0; trial < trials; trial++) begin
    // Fail the next row of a data die of group 0 in the host stream's superblock, the newest
    // one, because fresh superblocks open in ascending order here. A late page of an older
    // superblock can be the last data event seen.
    current = 0;
    row = 0;
    foreach (chan_events[index]) begin
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA) begin
        if (chan_events[index].cmd.block > current) begin
          current = chan_events[index].cmd.block;
          row = 0;
        end
        if (chan_events[index].cmd.block == current && chan_events[index].cmd.page >= row) begin
          row = chan_events[index].cmd.page + 1;
        end
      end
    end

    // A superblock opened by a rewrite has no programmed page yet, so start at its first row
    foreach (meta_record_reads[index]) begin
      if (meta_record_reads[index].sb > current) begin
        current = meta_record_reads[index].sb;
        row = 0;
      end
    end
    record = bench_check.read_record(current);
    layout = new();
    layout.build(record.member, record.rotation);
    die = GroupWidth;
    for (int unsigned offset = 0; offset < GroupWidth; offset++) begin
      int unsigned candidate;
      candidate = (trial + offset) % GroupWidth;
      if (record.member[candidate] && !record.retired[candidate] &&
          candidate != layout.parity_of_group[0] && die == GroupWidth) begin
        die = candidate;
      end
    end
    if (die == GroupWidth) begin
      report_error($sformatf("tb: superblock %0d has no data die in group 0", current));
      return;
    end
    // The die's page of the last row may still be open
    if (row > 0 && !flash.pages.exists(mdn_tb_nand::key(die, current, row - 1))) begin
      row--;
    end
    // Fail the die's next program wherever it lands. The stream can close its superblock
    // early and open another before the planned row is reached, so a fault kept to one page
    // can miss.
    flash.program_fails_on_die[die] = 1;
    u_fw.write_reg(RegDieSelect, die);
    seen = meta_record_reads.size();
    start = mdn_tb_pkg::cycle;
    // Write a row at a time until the die has taken its failed program
    failed_at = 0;
    failed_kind = mdn_tb_chan_event::KIND_DATA;
    for (int unsigned rows = 0; rows < 4 && failed_at == 0; rows++) begin
      write_range(next_lba, 4 * layout.data_per_row);
      next_lba += 4 * layout.data_per_row;
      drain();
      foreach (chan_events[index]) begin
        // A program already in flight at the planting can take the fault
        if (chan_events[index].status == CST_PROG_FAIL && chan_events[index].done_cycle > start)
        begin
          failed_at = chan_events[index].done_cycle;
          failed_kind = chan_events[index].kind;
          current = chan_events[index].cmd.block;
          row = chan_events[index].cmd.page;
        end
      end
    end
    flash.program_fails_on_die.delete();
    if (failed_at == 0) begin
      report_error($sformatf("tb: trial %0d, no program on die %0d failed", trial, die));
      return;
    end

    // Look for an open made by the rewrite of the failed page. The rewrite goes to another
    // superblock when the failure is reported after the stream has filled its last stripe, and
    // the clear then comes after the open. Fresh superblocks open in ascending order here.
    delay = $urandom_range(80);
    opened = 1'b0;
    for (int unsigned index = seen; index < meta_record_reads.size(); index++) begin
      if (meta_record_reads[index].cycle > failed_at && meta_record_reads[index].sb > current &&
          !opened) begin
        opened = 1'b1;
        opened_sb = meta_record_reads[index].sb;
        $display("tb: trial %0d, the rewrite opened superblock %0d at cycle %0d", trial, opened_sb,
                 meta_record_reads[index].cycle);
      end
    end

    // A failed pad or summary page of a closing superblock places no rewrite, and the stream
    // may have opened its next superblock before the failure reported. Such a trial has no
    // open to race the clear, so let the die back in and go on.
    if (!opened && failed_kind != mdn_tb_chan_event::KIND_DATA) begin
      $display("tb: trial %0d, die %0d failed on a %s page of the closing superblock %0d, skipped",
               trial, die, failed_kind.name(), current);
      u_fw.write_reg(RegDieCommand, DieCommandClearExclusion);
      drain();
      skipped++;
      continue;
    end

    // Otherwise a page of writes opens a new host superblock, and the clear follows its record read
    if (!opened) begin
      seen = meta_record_reads.size();
      write_range(next_lba, 4);
      next_lba += 4;
      start = mdn_tb_pkg::cycle;
      while (!opened && mdn_tb_pkg::cycle - start < 60_000) begin
        step();
        for (int unsigned index = seen; index < meta_record_reads.size(); index++) begin
          if (meta_record_reads[index].sb > current && !opened) begin
            opened = 1'b1;
            opened_sb = meta_record_reads[index].sb;
          end
        end
      end
    end
    if (!opened) begin
      report_error($sformatf("tb: trial %0d, no superblock opened after the failure on die %0d",
                             trial, die));
      return;
    end
    repeat (delay) step();
    u_fw.write_reg(RegDieCommand, DieCommandClearExclusion);

    // The mask is every unretired die, or that without the excluded die
    start = mdn_tb_pkg::cycle;
    do begin
      repeat (16) step();
      record = bench_check.read_record(opened_sb);
    end while (record.member == '0 && mdn_tb_pkg::cycle - start < 20_000);
    drain();
    unretired = ~record.retired & (MaxDies'({NumDies{1'b1}}));
    $display("tb: trial %0d, die %0d failed at block %0d row %0d, cleared %0d cycles after the record read of superblock %0d, members %h",
             trial, die, current, row, delay, opened_sb, record.member[NumDies-1:0]);
    if (!unretired[die]) begin
      $display("tb: trial %0d, die %0d is retired in superblock %0d", trial, die, opened_sb);
    end else if (record.member == unretired) begin
      with_die++;
    end else if (record.member == (unretired & ~(MaxDies'(1) << die))) begin
      without_die++;
    end else begin
      report_error($sformatf("tb: superblock %0d members %h, expected %h with or without die %0d",
                             opened_sb, record.member[NumDies-1:0], unretired[NumDies-1:0], die));
    end
  end
  $display("tb: %0d opens took the cleared die, %0d left it out, %0d trials skipped", with_die,
           without_die, skipped);
  if (with_die == 0 || without_die == 0) begin
    pair_not_reached("the clears did not fall on both sides of an open");
  end
  u_host.flush();
  drain();
  read_all(next_lba);
  drain();
endtask
