// Overwrites whose programs fail before a reset without quiesce, included in the bench module
// after every other test's processes

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Cycles within which a MAP_CLEAN pass must end. The pass bound of the map cache unit guide
// (Clean passes) is about 37,000 cycles in the proof build, and the program wait it includes is
// below 10,000 cycles at the program times of the test.
localparam longint unsigned OverwriteCleanCycles = 100_000;

// Cycles allowed for GC to erase the failed superblock after the load
localparam longint unsigned OverwriteEraseCycles = 400_000;

// Programs of the overwrites, the ones chosen to fail, and the LBAs and writes these carry
mdn_tb_chan_event overwrite_programs[$];
mdn_tb_chan_event overwrite_failed[$];
int unsigned overwrite_failed_lbas[$];
mdn_ref_cmd overwrite_failed_writes[$];
int unsigned overwrite_units_seen;
bit overwrite_armed;

// Fail the first program of each overwrite unit's page when its bit in the mask is set, counting
// pages in issue order. A program that carries only units seen before is a rewrite and is left
// alone. Writes accepted at or after first_serial are the overwrites.
task automatic overwrite_fail_watch(longint unsigned first_serial, int unsigned first_event,
                                    logic [2:0] fail_mask);
  overwrite_programs.delete();
  overwrite_failed.delete();
  overwrite_failed_lbas.delete();
  overwrite_failed_writes.delete();
  overwrite_units_seen = 0;
  overwrite_armed = 1'b1;
  fork
    begin
      int unsigned seen;
      bit handle_seen[int unsigned];
      seen = first_event;
      while (overwrite_armed) begin
        while (seen < chan_events.size()) begin
          mdn_tb_chan_event entry;
          int unsigned lbas[$];
          mdn_ref_cmd writers[$];
          bit fresh;
          bit fail;
          int unsigned index;
          entry = chan_events[seen];
          seen++;
          if (entry.kind != mdn_tb_chan_event::KIND_DATA || entry.cmd.op != CH_PROGRAM) begin
            continue;
          end

          // Units of the overwrites on the page
          fresh = 1'b0;
          for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
            int unsigned handle;
            mdn_ref_cmd writer;
            bit known;
            handle = entry.cmd.handle[sector];
            if (!u_host.write_of_handle.exists(handle) ||
                u_host.write_of_handle[handle].serial < first_serial) begin
              continue;
            end
            writer = u_host.write_of_handle[handle];
            lbas.push_back(writer.cmd.lba + handle - writer.cmd.handle);
            known = 1'b0;
            foreach (writers[other]) begin
              known |= writers[other] == writer;
            end
            if (!known) begin
              writers.push_back(writer);
            end
            if (!handle_seen.exists(handle)) begin
              handle_seen[handle] = 1'b1;
              overwrite_units_seen++;
              fresh = 1'b1;
            end
          end
          if (!fresh) begin
            continue;
          end
          index = overwrite_programs.size();
          overwrite_programs.push_back(entry);
          fail = index < 3 && fail_mask[index];
          $display("tb: cycle %0d, page %0d of the overwrites issued to die %0d block %0d page %0d, LBAs %s%s",
                   entry.issue_cycle, index, entry.die, entry.cmd.block, entry.cmd.page,
                   overwrite_lba_text(lbas),
                   fail ? ", its program will fail" : "");
          if (!fail) begin
            continue;
          end
          flash.program_fail_at[mdn_tb_nand::key(entry.die, entry.cmd.block, entry.cmd.page)] = 1'b1;
          overwrite_failed.push_back(entry);
          foreach (lbas[unit]) begin
            overwrite_failed_lbas.push_back(lbas[unit]);
          end
          foreach (writers[unit]) begin
            bit known;
            known = 1'b0;
            foreach (overwrite_failed_writes[other]) begin
              known |= overwrite_failed_writes[other] == writers[unit];
            end
            if (!known) begin
              overwrite_failed_writes.push_back(writers[unit]);
            end
          end
        end
        step();
      end
    end
  join_none
endtask

// LBAs as a list of decimal numbers
function automatic string overwrite_lba_text(int unsigned lbas[$]);
  string text;
  text = "";
  foreach (lbas[index]) begin
    text = {text, index == 0 ? "" : " ", $sformatf("%0d", lbas[index])};
  end
  return text;
endfunction

// Whether every outstanding command is a write of a failed page
function automatic bit overwrite_only_failed_left();
  foreach (u_host.active[tag]) begin
    bit failed_write;
    failed_write = 1'b0;
    foreach (overwrite_failed_writes[index]) begin
      failed_write |= u_host.active[tag] == overwrite_failed_writes[index];
    end
    if (!failed_write) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

function automatic int unsigned overwrite_failed_waiting();
  int unsigned count;
  count = 0;
  foreach (overwrite_failed_writes[index]) begin
    count += !overwrite_failed_writes[index].completed;
  end
  return count;
endfunction

// Write MAP_CLEAN and wait for CLEAN_BUSY to clear, at most OverwriteCleanCycles. Returns the
// cycle before the write.
task automatic overwrite_map_clean(output longint unsigned clean_cycle);
  logic [31:0] status;
  clean_cycle = mdn_tb_pkg::cycle;
  $display("tb: cycle %0d, MAP_CLEAN with %0d writes of failed pages waiting", clean_cycle,
           overwrite_failed_waiting());
  u_fw.write_reg(RegCommand, CommandMapClean);
  step();
  do begin
    u_fw.read_reg(RegStatus, status);
    repeat (8) step();
  end while ((status & StatusCleanBusy) != 0 &&
             mdn_tb_pkg::cycle - clean_cycle < OverwriteCleanCycles);
  if ((status & StatusCleanBusy) != 0) begin
    report_error($sformatf("tb: CLEAN_BUSY still set %0d cycles after MAP_CLEAN was written at cycle %0d, while %0d writes of failed pages wait for a superblock. A pass ends within the bound of the map cache guide (Clean passes) and waits only for programs accepted before it (interface guide, Garbage collection).",
                           mdn_tb_pkg::cycle - clean_cycle, clean_cycle,
                           overwrite_failed_waiting()));
  end else begin
    $display("tb: cycle %0d, MAP_CLEAN ended", mdn_tb_pkg::cycle);
  end
endtask

// The writes of an LBA that the rule allows after the load, from the model's history: the
// newest that completed before the clean was written and those accepted after it
function automatic string overwrite_allowed_text(int unsigned lba, longint unsigned clean_cycle);
  string text;
  int base;
  text = "";
  if (!model.history.exists(lba)) begin
    return "unmapped";
  end
  base = -1;
  for (int index = 0; index < model.history[lba].size(); index++) begin
    if (model.done_cycle(model.history[lba][index].serial) < clean_cycle) begin
      base = index;
    end
  end
  for (int index = base < 0 ? 0 : base; index < model.history[lba].size(); index++) begin
    mdn_ref_model::lba_event_t event_entry;
    longint unsigned done;
    event_entry = model.history[lba][index];
    done = model.done_cycle(event_entry.serial);
    text = {text, text == "" ? "" : ", ",
            $sformatf("%s serial %0d accepted at cycle %0d (%016h), %s",
                      event_entry.trimmed ? "trim" : "write", event_entry.serial,
                      event_entry.cycle, event_entry.seed,
                      done == '1 ? "not completed" : $sformatf("completed at cycle %0d", done))};
  end
  return text;
endfunction

// Read one LBA with one unit after the load and check it against the values the rule allows.
// Returns 0 for the value of the write completed before the clean, 1 for a later write, 2 for
// unmapped and 3 for a breach.
task automatic overwrite_read_check(int unsigned lba, longint unsigned clean_cycle,
                                    output int unsigned verdict);
  mdn_ref_cmd entry;
  logic [63:0] seeds[$];
  bit unmapped;
  int unsigned loc;
  string rule;
  rule = "After TABLE_LOAD each LBA reads as the newest write or trim that completed before MAP_CLEAN was written, or as one accepted after it, and a read never returns wrong data (interface guide, Requests that meet, reset without quiesce after MAP_CLEAN and TABLE_SAVE)";
  void'(model.clean_values(lba, clean_cycle, seeds, unmapped));
  u_host.issue(HOST_READ, lba, 1, entry);
  while (!entry.completed) begin
    step();
  end
  loc = entry.unit_loc.exists(0) ? entry.unit_loc[0] : 7;
  verdict = 3;
  case (loc)
    LOC_OWN: begin
      foreach (seeds[index]) begin
        if (buffer.holds_seed(entry.cmd.handle, seeds[index])) begin
          verdict = index == 0 && !unmapped ? 0 : 1;
        end
      end
      if (verdict == 3) begin
        mdn_tb_unit_data seen;
        seen = buffer.get_unit(entry.cmd.handle);
        report_error($sformatf("tb: lba %0d read at cycle %0d holds %s. Expected one of: %s. %s.",
                               lba, entry.accept_cycle, seen.describe(),
                               overwrite_allowed_text(lba, clean_cycle), rule));
      end
    end
    LOC_UNMAPPED: begin
      if (unmapped) begin
        verdict = 2;
      end else begin
        report_error($sformatf("tb: lba %0d read at cycle %0d completed unmapped (loc 3). Expected one of: %s. %s.",
                               lba, entry.accept_cycle, overwrite_allowed_text(lba, clean_cycle),
                               rule));
      end
    end
    default: begin
      report_error($sformatf("tb: lba %0d read at cycle %0d completed with loc %0d%s and no read fault injected. Expected one of: %s. %s.",
                             lba, entry.accept_cycle, loc,
                             loc == LOC_UNCORR ? " (uncorrectable)" : "",
                             overwrite_allowed_text(lba, clean_cycle), rule));
    end
  endcase
  $display("tb: cycle %0d, lba %0d read loc %0d, %s", mdn_tb_pkg::cycle, lba, loc,
           verdict == 0 ? "the data written before MAP_CLEAN" :
           verdict == 1 ? "the data of the failed overwrite" :
           verdict == 2 ? "unmapped" : "not an allowed value");
endtask

// Erases of a block reported since a cycle, on any die
function automatic int unsigned overwrite_erases(int unsigned block, longint unsigned since);
  int unsigned count;
  count = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == block &&
        chan_events[index].issue_cycle >= since && chan_events[index].done) begin
      count++;
    end
  end
  return count;
endfunction

// Sequential writes open the last superblock that the host stream may take, and overwrites of
// LBAs written long before land in its last data row. Programs of that row fail, so the
// overwrites wait for rewrites that need a superblock the host stream may not take. MAP_CLEAN
// and TABLE_SAVE run while they wait, and a reset without quiesce follows. After TABLE_LOAD
// each LBA of a failed page must read as its older write, which completed before MAP_CLEAN was
// written, or as the failed overwrite (interface guide, Requests that meet). With +fail_random
// the failed pages are a random choice of the row's pages, and with +lba_random the overwritten
// LBAs are a random choice of those written before.
task automatic test_reset_failed_overwrite();
  logic [31:0] status;
  logic [31:0] free_count;
  logic [2:0] fail_mask;
  int unsigned per_superblock;
  int unsigned row_units;
  int unsigned lba_end;
  int unsigned overwrite_lbas[$];
  longint unsigned first_serial;
  longint unsigned clean_cycle;
  longint unsigned load_cycle;
  longint unsigned start;
  int unsigned delay;
  int unsigned verdicts[4];
  int unsigned fail_block;
  int unsigned erases;
  bit done;
  if (NumBlocks > 8) begin
    report_error("tb: reset_failed_overwrite runs in the proof build only");
    return;
  end
  new_world(600);
  cfg.gc_threshold = 0;
  cfg.gc_start = 4;
  cfg.gc_handle_count = 20'd64;
  cfg.pad_idle = 16'd60000;
  cfg.fail_threshold = 8'd100;
  chan_knobs.latency(20, 60, 2000, 6000);
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  fail_mask = $test$plusargs("fail_random") ? 3'($urandom_range(7, 1)) : 3'b011;

  // The host stream fills superblocks in index order on a new drive and never takes the last two
  // free ones. The first writes leave one data row of its last superblock for the overwrites.
  per_superblock = units_per_superblock();
  row_units = per_superblock / (PagesPerBlock - 1);
  lba_end = (NumBlocks - 2) * per_superblock - row_units;
  if ($test$plusargs("lba_random")) begin
    while (overwrite_lbas.size() < row_units / 4) begin
      int unsigned lba;
      bit known;
      lba = 4 * $urandom_range(lba_end / 4 - 1);
      known = 1'b0;
      foreach (overwrite_lbas[index]) begin
        known |= overwrite_lbas[index] == lba;
      end
      if (!known) begin
        overwrite_lbas.push_back(lba);
      end
    end
  end else begin
    for (int unsigned lba = (NumBlocks - 3) * per_superblock;
         lba < (NumBlocks - 3) * per_superblock + row_units; lba += 4) begin
      overwrite_lbas.push_back(lba);
    end
  end
  $display("tb: %0d units a superblock, writes of LBAs 0 to %0d, then 4-unit overwrites of LBAs %s, pages %03b of their row fail",
           per_superblock, lba_end - 1, overwrite_lba_text(overwrite_lbas), fail_mask);
  last_row_erase_first = 0;
  last_row_erase_count = 0;
  last_row_watch_hang(LastRowHangCycles);

  // Write LBAs in order, four units a command and at most 12 outstanding
  for (int unsigned lba = 0; lba < lba_end; lba += 4) begin
    ports_wait_below(12);
    u_host.write(lba, 4);
    if (lba % per_superblock == per_superblock - 4) begin
      u_fw.read_reg(RegFreeCount, free_count);
      $display("tb: cycle %0d, LBAs up to %0d taken, %0d outstanding, FREE_COUNT %0d",
               mdn_tb_pkg::cycle, lba + 3, u_host.outstanding(), free_count);
    end
  end

  // Overwrites, with the watch that fails their pages
  first_serial = model.accepted + 1;
  overwrite_fail_watch(first_serial, chan_events.size(), fail_mask);
  foreach (overwrite_lbas[index]) begin
    ports_wait_below(12);
    u_host.write(overwrite_lbas[index], 4);
  end

  // Wait until every overwrite unit has been programmed once, the failed programs have reported
  // and only the writes of failed pages are outstanding
  done = 1'b0;
  while (!done) begin
    step();
    done = overwrite_units_seen == overwrite_lbas.size() * 4 && overwrite_only_failed_left();
    foreach (overwrite_failed[index]) begin
      done &= overwrite_failed[index].done;
    end
  end
  overwrite_armed = 1'b0;
  delay = $urandom_range(10_000);
  repeat (delay) step();
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d of %0d overwrite pages failed, %0d writes waiting, STATUS %s, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, overwrite_failed.size(), overwrite_programs.size(),
           overwrite_failed_waiting(), last_row_status_text(status), free_count);
  foreach (overwrite_failed[index]) begin
    $display("tb: %s reported status %0d at cycle %0d", overwrite_failed[index].describe(),
             overwrite_failed[index].status, overwrite_failed[index].done_cycle);
    if (overwrite_failed[index].status != CST_PROG_FAIL) begin
      report_error($sformatf("tb: %s did not report the injected program failure",
                             overwrite_failed[index].describe()));
    end
  end
  foreach (overwrite_failed_writes[index]) begin
    $display("tb: %s carries units of a failed page%s", overwrite_failed_writes[index].describe(),
             overwrite_failed_writes[index].completed ? " and has completed" : " and waits");
  end
  if (overwrite_failed.size() == 0 || overwrite_failed_waiting() == 0) begin
    pair_not_reached($sformatf("%0d overwrite pages failed and %0d of their writes wait at MAP_CLEAN",
                               overwrite_failed.size(), overwrite_failed_waiting()));
  end

  // Clean and save while the writes wait, then the reset
  overwrite_map_clean(clean_cycle);
  u_fw.table_save();
  $display("tb: cycle %0d, TABLE_SAVE ended, %0d writes of failed pages waiting",
           mdn_tb_pkg::cycle, overwrite_failed_waiting());
  delay = $urandom_range(3_000);
  repeat (delay) step();
  save_reset_reload(clean_cycle);
  load_cycle = mdn_tb_pkg::cycle;
  save_reset_show_map(cfg.capacity);

  // Single-unit reads of the failed pages' LBAs
  overwrite_failed_lbas.sort();
  foreach (overwrite_failed_lbas[index]) begin
    int unsigned verdict;
    overwrite_read_check(overwrite_failed_lbas[index], clean_cycle, verdict);
    verdicts[verdict]++;
  end
  $display("tb: cycle %0d, %0d LBAs of failed pages read: %0d older data, %0d failed overwrite, %0d unmapped, %0d not allowed",
           mdn_tb_pkg::cycle, overwrite_failed_lbas.size(), verdicts[0], verdicts[1], verdicts[2],
           verdicts[3]);

  // Again once GC has relocated and erased the superblock of the failed pages, which the load
  // takes as open
  fail_block = overwrite_failed.size() != 0 ? overwrite_failed[0].cmd.block : 0;
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (256) step();
    erases = overwrite_erases(fail_block, load_cycle);
  end while (erases < NumDies - overwrite_failed.size() &&
             mdn_tb_pkg::cycle - start < OverwriteEraseCycles);
  $display("tb: cycle %0d, block %0d erased on %0d dies since the load", mdn_tb_pkg::cycle,
           fail_block, erases);
  verdicts = '{default: 0};
  foreach (overwrite_failed_lbas[index]) begin
    int unsigned verdict;
    overwrite_read_check(overwrite_failed_lbas[index], clean_cycle, verdict);
    verdicts[verdict]++;
  end
  $display("tb: cycle %0d, read again: %0d older data, %0d failed overwrite, %0d unmapped, %0d not allowed",
           mdn_tb_pkg::cycle, verdicts[0], verdicts[1], verdicts[2], verdicts[3]);

  // Every LBA, then the map in DRAM after a clean stop
  read_all(cfg.capacity);
  quiesce_and_save();
  reload_check_l2p(cfg.capacity);
endtask
