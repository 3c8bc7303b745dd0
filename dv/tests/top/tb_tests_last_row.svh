// Failed pages of a data row of the host stream's last superblock and the space that GC frees
// for the writes behind them, included in the bench module after every other test's processes

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Cycles in which no command is taken or completed at the host ports, with commands outstanding,
// after which the test reports a hang. The limit lies above the PAD_IDLE of the test, so that a
// page waiting for its idle pad never counts as a hang.
localparam longint unsigned LastRowHangCycles = 100_000;

// Host data programs that the test fails, and the writes whose units they carry
mdn_tb_chan_event last_row_failed[$];
mdn_ref_cmd last_row_writes[$];
bit last_row_armed;

// Superblocks that must be erased, for the hang report
int unsigned last_row_erase_first;
int unsigned last_row_erase_count;

// Named STATUS bits of the waits and of GC, for the reports
function automatic string last_row_status_text(logic [31:0] status);
  string text;
  text = (status & StatusIdle) != 0 ? "IDLE " : "";
  if ((status & StatusCreditWait) != 0) begin
    text = {text, "CREDIT_WAIT "};
  end
  if ((status & StatusSbWait) != 0) begin
    text = {text, "SB_WAIT "};
  end
  if ((status & StatusCreditHeld) != 0) begin
    text = {text, "CREDIT_HELD "};
  end
  if ((status & StatusSbHeld) != 0) begin
    text = {text, "SB_HELD "};
  end
  text = {text, (status & StatusGcNoSpace) != 0 ? "GC_NO_SPACE" : "GC_NO_SPACE clear"};
  return $sformatf("%08h (%s)", status, text);
endfunction

// Erases of one block reported ok on the channel ports since a cycle
function automatic int unsigned last_row_erases(int unsigned block, longint unsigned since);
  int unsigned count;
  count = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == block &&
        chan_events[index].issue_cycle >= since && chan_events[index].done &&
        chan_events[index].status == CST_OK) begin
      count++;
    end
  end
  return count;
endfunction

// Fail the host data programs of one page of one superblock on the first and the last of its
// data dies. Every die keeps its role for the whole superblock, so the data dies are those that
// took host data programs of the earlier rows. They are chosen when the first program of the page
// is seen at the channel port, before its completion is presented.
task automatic last_row_fail_watch(int unsigned block, int unsigned page);
  last_row_failed.delete();
  last_row_writes.delete();
  last_row_armed = 1'b1;
  fork
    begin
      int unsigned seen;
      bit data_die[int unsigned];
      int unsigned targets[$];
      seen = 0;
      while (last_row_armed) begin
        while (seen < chan_events.size() && last_row_armed) begin
          mdn_tb_chan_event entry;
          bit target;
          entry = chan_events[seen];
          seen++;
          if (entry.kind != mdn_tb_chan_event::KIND_DATA || entry.cmd.op != CH_PROGRAM ||
              entry.cmd.block != block || entry.cmd.page > page) begin
            continue;
          end
          if (entry.cmd.page < page) begin
            data_die[entry.die] = 1'b1;
            continue;
          end

          // Choose the first and the last data die at the page's first program
          if (targets.size() == 0) begin
            int unsigned first;
            int unsigned last;
            void'(data_die.first(first));
            void'(data_die.last(last));
            targets = '{first};
            if (last != first) begin
              targets.push_back(last);
            end
            foreach (targets[index]) begin
              flash.program_fail_at[mdn_tb_nand::key(targets[index], block, page)] = 1'b1;
            end
            $display("tb: cycle %0d, superblock %0d has %0d data dies, the programs of page %0d on dies %0d and %0d will fail",
                     mdn_tb_pkg::cycle, block, data_die.num(), page, first, last);
          end
          target = 1'b0;
          foreach (targets[index]) begin
            target |= entry.die == targets[index];
          end
          if (!target) begin
            continue;
          end
          last_row_failed.push_back(entry);

          // Note the writes whose units the page carries
          for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
            mdn_ref_cmd writer;
            bit known;
            if (!u_host.write_of_handle.exists(entry.cmd.handle[sector])) begin
              continue;
            end
            writer = u_host.write_of_handle[entry.cmd.handle[sector]];
            known = 1'b0;
            foreach (last_row_writes[index]) begin
              known |= last_row_writes[index] == writer;
            end
            if (!known) begin
              last_row_writes.push_back(writer);
            end
          end
          $display("tb: cycle %0d, program of die %0d block %0d page %0d issued (handles %05h to %05h)",
                   entry.issue_cycle, entry.die, block, page, entry.cmd.handle[0],
                   entry.cmd.handle[SectorsPerPage-1]);
          if (last_row_failed.size() == targets.size()) begin
            last_row_armed = 1'b0;
          end
        end
        step();
      end
    end
  join_none
endtask

// End the test once no command is taken or completed at the host ports for the given cycles while
// commands are outstanding, naming every command that has not completed
task automatic last_row_watch_hang(longint unsigned limit);
  fork
    forever begin
      step();
      if (u_host.outstanding() != 0 && mdn_tb_pkg::cycle - ports_last_move > limit) begin
        logic [31:0] status;
        logic [31:0] free_count;
        string erased;
        longint unsigned since;
        since = ports_last_move;

        // Read STATUS twice, so that the second read's held bits cover the cycles since the first
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegFreeCount, free_count);
        erased = "";
        for (int unsigned block = last_row_erase_first;
             block < last_row_erase_first + last_row_erase_count; block++) begin
          int pick;
          pick = pick_of(block);
          erased = {erased, erased == "" ? "" : ", ",
                    $sformatf("superblock %0d on %0d of %0d dies (%s)", block,
                              last_row_erases(block, 0), NumDies,
                              pick < 0 ? "not picked" :
                              $sformatf("picked at cycle %0d", gc_model.picks[pick].cycle))};
        end
        foreach (u_host.active[tag]) begin
          report_error($sformatf(
                       "tb: cycle %0d, hang, %s taken at cycle %0d never completed: no command taken or completed at the host ports for %0d cycles (since cycle %0d), STATUS %s, FREE_COUNT %0d, erased %s",
                       mdn_tb_pkg::cycle, u_host.active[tag].describe(),
                       u_host.active[tag].accept_cycle, limit, since,
                       last_row_status_text(status), free_count,
                       erased == "" ? "none" : erased));
        end
        finish_test();
      end
    end
  join_none
endtask

// Sequential writes open the last superblock that the host stream may take, and the programs of
// two host data pages of its last data row fail. Their rewrites need a new superblock, so they
// wait (SB_WAIT) until GC frees one. Reads of the failed pages' LBAs are answered while the
// rewrites wait, and trims then leave the first three superblocks without valid data. GC must
// erase them once a write-back pass of the map cache has ended (interface guide, Garbage
// collection), the rewrites must take a new superblock, and every command must complete
// (interface guide, Host command port).
task automatic test_gc_failed_last_row();
  mdn_ref_cmd reads[$];
  mdn_ref_cmd trims[$];
  logic [31:0] status;
  logic [31:0] free_count;
  int unsigned per_superblock;
  int unsigned lba_end;
  int unsigned trim_end;
  int unsigned fail_block;
  int unsigned fail_page;
  longint unsigned trim_cycle;
  longint unsigned start;
  bit done;
  if (NumBlocks > 8) begin
    report_error("tb: gc_failed_last_row runs in the proof build only");
    return;
  end
  gc_world(600, 0, 4);
  cfg.pad_idle = 16'd60000;
  cfg.fail_threshold = 8'd100;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;

  // The host stream fills superblocks in index order on a new drive and never takes the last two
  // free ones, so its last superblock is the third from the end and its last data row is the row
  // before the summary row
  per_superblock = units_per_superblock();
  lba_end = (NumBlocks - 2) * per_superblock;
  trim_end = 3 * per_superblock;
  fail_block = NumBlocks - 3;
  fail_page = PagesPerBlock - 2;
  last_row_erase_first = 0;
  last_row_erase_count = 3;
  $display("tb: %0d units a superblock, writes of LBAs 0 to %0d, host data programs of superblock %0d page %0d fail on two dies",
           per_superblock, lba_end - 1, fail_block, fail_page);
  last_row_fail_watch(fail_block, fail_page);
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

  // Wait until only the writes of the failed pages are outstanding
  done = 1'b0;
  while (!done) begin
    int unsigned others;
    step();
    others = 0;
    foreach (u_host.active[tag]) begin
      bit failed_write;
      failed_write = 1'b0;
      foreach (last_row_writes[index]) begin
        failed_write |= u_host.active[tag] == last_row_writes[index];
      end
      others += !failed_write;
    end
    done = others == 0 && (!last_row_armed || u_host.outstanding() == 0);
  end
  last_row_armed = 1'b0;
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d programs chosen to fail, %0d writes outstanding, STATUS %08h, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, last_row_failed.size(), u_host.outstanding(), status, free_count);
  foreach (last_row_writes[index]) begin
    $display("tb: %s carries units of a failed page%s", last_row_writes[index].describe(),
             last_row_writes[index].completed ? " and has completed" : "");
  end
  if (last_row_failed.size() < 2 || last_row_writes.size() == 0) begin
    pair_not_reached($sformatf("%0d host data programs of superblock %0d page %0d were seen",
                               last_row_failed.size(), fail_block, fail_page));
    read_all(cfg.capacity);
    gc_checkpoint(cfg.capacity);
    return;
  end

  // Read the failed pages' LBAs while their rewrites wait
  foreach (last_row_writes[index]) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_READ, last_row_writes[index].cmd.lba, last_row_writes[index].cmd.count,
                 entry);
    reads.push_back(entry);
  end
  done = 1'b0;
  while (!done) begin
    step();
    done = 1'b1;
    foreach (reads[index]) begin
      done &= reads[index].completed;
    end
  end
  $display("tb: cycle %0d, the %0d reads of the failed pages' LBAs completed", mdn_tb_pkg::cycle,
           reads.size());

  // Trim the first three superblocks' worth of LBAs, which leaves them without valid data
  trim_cycle = mdn_tb_pkg::cycle;
  for (int unsigned lba = 0; lba < trim_end; lba += 4) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_TRIM, lba, 4, entry);
    trims.push_back(entry);
  end
  done = 1'b0;
  while (!done) begin
    step();
    done = 1'b1;
    foreach (trims[index]) begin
      done &= trims[index].completed;
    end
  end
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, the %0d trims of LBAs 0 to %0d completed, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, trims.size(), trim_end - 1, free_count);

  // Wait for both writes, which complete once GC has freed a superblock for their rewrites
  done = 1'b0;
  while (!done) begin
    step();
    done = 1'b1;
    foreach (last_row_writes[index]) begin
      done &= last_row_writes[index].completed;
    end
  end
  $display("tb: cycle %0d, the writes of the failed pages completed", mdn_tb_pkg::cycle);

  // Wait for the erases of every member of the three emptied superblocks
  start = mdn_tb_pkg::cycle;
  done = 1'b0;
  while (!done && mdn_tb_pkg::cycle - start < LastRowHangCycles) begin
    repeat (16) step();
    done = 1'b1;
    for (int unsigned block = 0; block < 3; block++) begin
      done &= last_row_erases(block, trim_cycle) >= NumDies;
    end
  end
  for (int unsigned block = 0; block < 3; block++) begin
    int unsigned erases;
    erases = last_row_erases(block, trim_cycle);
    $display("tb: cycle %0d, superblock %0d erased on %0d of %0d dies since the trims",
             mdn_tb_pkg::cycle, block, erases, NumDies);
    if (erases < NumDies) begin
      report_error($sformatf("tb: superblock %0d erased on %0d of %0d dies %0d cycles after the writes of the failed pages completed",
                             block, erases, NumDies, LastRowHangCycles));
    end
  end

  // Find the rewritten units in another superblock
  foreach (last_row_writes[index]) begin
    mdn_ref_cmd writer;
    writer = last_row_writes[index];
    for (int unsigned unit = 0; unit < writer.cmd.count; unit++) begin
      mdn_tb_nand::location_t where;
      if (flash.find_seed(writer.seeds[unit], where) == 0) begin
        report_error($sformatf("tb: unit %0d of %s is on no programmed page", unit,
                               writer.describe()));
      end else if (where.block == fail_block) begin
        report_error($sformatf("tb: unit %0d of %s was rewritten into superblock %0d, whose page failed",
                               unit, writer.describe(), fail_block));
      end else if (unit == 0) begin
        $display("tb: %s rewritten to die %0d block %0d page %0d", writer.describe(), where.die,
                 where.block, where.page);
      end
    end
  end
  foreach (last_row_failed[index]) begin
    if (!last_row_failed[index].done || last_row_failed[index].status != CST_PROG_FAIL) begin
      report_error($sformatf("tb: %s did not report a program failure",
                             last_row_failed[index].describe()));
    end
  end
  if (flash.program_failures != 2) begin
    report_error($sformatf("tb: %0d program failures, expected the two injected",
                           flash.program_failures));
  end

  // Check every LBA against the model and every stripe against its parity
  read_all(cfg.capacity);
  gc_checkpoint(cfg.capacity);
endtask

// Cycles for which STATUS must show GC_NO_SPACE with host writes waiting before the writes left
// are taken as waiting for space. The bit can also be set while the failed superblock still
// closes, before GC may pick it, and a page can wait PAD_IDLE for its pad before that close, so
// the window lies above the PAD_IDLE of the test. The hang limit lies above the window.
localparam longint unsigned MidRowSpaceCycles = 80_000;
localparam longint unsigned MidRowHangCycles = 200_000;

// Cycles within which the commands after the trims complete
localparam longint unsigned MidRowWriteCycles = 400_000;

// Whether every STATUS read of the poll in the last given cycles has shown GC_NO_SPACE with host
// writes waiting for a superblock or credits
function automatic bit mid_row_space_wanted(longint unsigned cycles);
  longint unsigned since;
  since = mdn_tb_pkg::cycle;
  for (int index = progress_status_reads.size() - 1; index >= 0; index--) begin
    logic [31:0] value;
    value = progress_status_reads[index].value;
    if ((value & StatusGcNoSpace) == 0 || (value & (StatusCreditWait | StatusSbWait)) == 0) begin
      break;
    end
    since = progress_status_reads[index].cycle;
  end
  return mdn_tb_pkg::cycle - since >= cycles;
endfunction

// Commands of a list that have not completed
function automatic int unsigned mid_row_open(ref mdn_ref_cmd commands[$]);
  int unsigned count;
  count = 0;
  foreach (commands[index]) begin
    count += !commands[index].completed;
  end
  return count;
endfunction

// Wait until every command of a list has completed, or the given cycles have passed
task automatic mid_row_wait(ref mdn_ref_cmd commands[$], input longint unsigned limit);
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (mid_row_open(commands) != 0 && mdn_tb_pkg::cycle - start < limit) begin
    repeat (16) step();
  end
endtask

// Sequential writes open the last superblock that the host stream may take, and two host data
// programs of a middle data row fail. The superblock closes early with its rewrites and is a
// flagged victim, whose valid units fill more than two of the superblocks that leave the failed
// dies out, and the writes behind the failure need a new superblock. Every accepted write must
// complete, and the port may hold queued writes only while STATUS.GC_NO_SPACE tells you to make
// space, refusing with status no space a write that finds no room (interface guide, Host command
// port). GC_NO_SPACE stays clear while a victim is relocated or erased (Garbage collection), so
// such a victim must end. No trim is sent until the writes have completed or wait for space in
// this way. Trims of the first three superblocks' LBAs then make space, and the writes still
// waiting, the refused writes sent again and overwrites of the failed pages' LBAs must complete.
task automatic test_gc_failed_mid_row();
  mdn_ref_cmd writes[$];
  mdn_ref_cmd trims[$];
  mdn_ref_cmd later[$];
  logic [31:0] status;
  logic [31:0] free_count;
  int unsigned per_superblock;
  int unsigned lba_end;
  int unsigned trim_end;
  int unsigned fail_block;
  int unsigned fail_page;
  int unsigned waiting;
  int unsigned refused;
  int pick;
  if (NumBlocks > 8) begin
    report_error("tb: gc_failed_mid_row runs in the proof build only");
    return;
  end
  gc_world(600, 0, 4);
  cfg.pad_idle = 16'd60000;
  cfg.fail_threshold = 8'd100;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  model.no_space_allowed = 1'b1;
  progress_status_reads.delete();
  progress_poll_status();

  // The host stream's last superblock is the third from the end, and the failed row leaves two
  // data rows after it
  per_superblock = units_per_superblock();
  lba_end = (NumBlocks - 2) * per_superblock;
  trim_end = 3 * per_superblock;
  fail_block = NumBlocks - 3;
  fail_page = PagesPerBlock - 4;
  last_row_erase_first = 0;
  last_row_erase_count = fail_block + 1;
  $display("tb: %0d units a superblock, writes of LBAs 0 to %0d, host data programs of superblock %0d page %0d fail on two dies",
           per_superblock, lba_end - 1, fail_block, fail_page);
  last_row_fail_watch(fail_block, fail_page);
  last_row_watch_hang(MidRowHangCycles);

  // Write LBAs in order, four units a command and at most 12 outstanding
  for (int unsigned lba = 0; lba < lba_end; lba += 4) begin
    mdn_ref_cmd entry;
    ports_wait_below(12);
    u_host.issue(HOST_WRITE, lba, 4, entry);
    writes.push_back(entry);
    if (lba % per_superblock == per_superblock - 4) begin
      u_fw.read_reg(RegFreeCount, free_count);
      $display("tb: cycle %0d, LBAs up to %0d taken, %0d outstanding, %0d refused, FREE_COUNT %0d",
               mdn_tb_pkg::cycle, lba + 3, u_host.outstanding(),
               u_host.no_space_refusals.size(), free_count);
    end
  end

  // Wait until every write has completed or been refused, or the writes left wait for space
  // with GC_NO_SPACE set. The hang watch ends the test on any other wait.
  while (mid_row_open(writes) != 0 && !mid_row_space_wanted(MidRowSpaceCycles)) begin
    step();
  end
  last_row_armed = 1'b0;
  waiting = mid_row_open(writes);
  refused = u_host.no_space_refusals.size();
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  pick = pick_of(fail_block);
  $display("tb: cycle %0d, %0d programs chosen to fail, %0d writes waiting, %0d refused, STATUS %s, FREE_COUNT %0d, superblock %0d %s",
           mdn_tb_pkg::cycle, last_row_failed.size(), waiting, refused,
           last_row_status_text(status), free_count, fail_block,
           pick < 0 ? "not picked" : $sformatf("picked at cycle %0d", gc_model.picks[pick].cycle));
  foreach (writes[index]) begin
    if (!writes[index].completed) begin
      $display("tb: %s taken at cycle %0d waits for space", writes[index].describe(),
               writes[index].accept_cycle);
    end
  end
  foreach (last_row_writes[index]) begin
    $display("tb: %s carries units of a failed page%s", last_row_writes[index].describe(),
             last_row_writes[index].completed ? " and has completed" : "");
  end
  if (last_row_failed.size() < 2 || last_row_writes.size() == 0) begin
    pair_not_reached($sformatf("%0d host data programs of superblock %0d page %0d were seen",
                               last_row_failed.size(), fail_block, fail_page));
    progress_polling = 1'b0;
    model.no_space_allowed = 1'b0;
    read_all(cfg.capacity);
    gc_checkpoint(cfg.capacity);
    return;
  end

  // Trim the first three superblocks' worth of LBAs, which leaves them without valid data
  for (int unsigned lba = 0; lba < trim_end; lba += 4) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_TRIM, lba, 4, entry);
    trims.push_back(entry);
  end
  mid_row_wait(trims, MidRowWriteCycles);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d of the %0d trims of LBAs 0 to %0d completed, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, trims.size() - mid_row_open(trims), trims.size(), trim_end - 1,
           free_count);
  foreach (trims[index]) begin
    if (!trims[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d did not complete within %0d cycles",
                             trims[index].describe(), trims[index].accept_cycle,
                             MidRowWriteCycles));
    end
  end

  // The writes that waited complete once the trims have made space
  mid_row_wait(writes, MidRowWriteCycles);
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  foreach (writes[index]) begin
    if (!writes[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d did not complete within %0d cycles of the trims that made space, STATUS %s, FREE_COUNT %0d",
                             writes[index].describe(), writes[index].accept_cycle,
                             MidRowWriteCycles, last_row_status_text(status), free_count));
    end
  end
  $display("tb: cycle %0d, %0d of the %0d waiting writes completed after the trims, STATUS %s, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, waiting - mid_row_open(writes), waiting,
           last_row_status_text(status), free_count);

  // Each refusal comes at once, while GC_NO_SPACE is set and writes wait
  foreach (u_host.no_space_refusals[index]) begin
    mdn_ref_cmd entry;
    entry = u_host.no_space_refusals[index];
    if (entry.complete_cycle - entry.accept_cycle > ProgressRefuseCycles) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, not at once",
                             entry.describe(), entry.accept_cycle, entry.complete_cycle));
    end
    if (!progress_no_space_between(entry.accept_cycle - 16, entry.complete_cycle + 64)) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, and STATUS did not show GC_NO_SPACE with writes waiting then",
                             entry.describe(), entry.accept_cycle, entry.complete_cycle));
    end
  end

  // Send the refused writes of LBAs that were not trimmed again, then overwrite the failed
  // pages' LBAs. At most eight outstanding leave room in the write queue, so none of them may be
  // refused, and the space left after the trims holds them all.
  model.no_space_allowed = 1'b0;
  refused = u_host.no_space_refusals.size();
  for (int unsigned index = 0; index < refused; index++) begin
    mdn_ref_cmd entry;
    if (u_host.no_space_refusals[index].cmd.lba < trim_end) begin
      continue;
    end
    ports_wait_below(8);
    u_host.issue(HOST_WRITE, u_host.no_space_refusals[index].cmd.lba,
                 u_host.no_space_refusals[index].cmd.count, entry);
    later.push_back(entry);
  end
  foreach (last_row_writes[index]) begin
    mdn_ref_cmd entry;
    ports_wait_below(8);
    u_host.issue(HOST_WRITE, last_row_writes[index].cmd.lba, last_row_writes[index].cmd.count,
                 entry);
    later.push_back(entry);
  end
  mid_row_wait(later, MidRowWriteCycles);
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  foreach (later[index]) begin
    if (!later[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d after the trims did not complete within %0d cycles, STATUS %s, FREE_COUNT %0d",
                             later[index].describe(), later[index].accept_cycle,
                             MidRowWriteCycles, last_row_status_text(status), free_count));
    end
  end
  $display("tb: cycle %0d, %0d of %0d writes after the trims completed (%0d sent again after a refusal), STATUS %s, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, later.size() - mid_row_open(later), later.size(),
           later.size() - last_row_writes.size(), last_row_status_text(status), free_count);
  progress_polling = 1'b0;

  // The failed programs report a program failure and nothing else fails
  foreach (last_row_failed[index]) begin
    if (!last_row_failed[index].done || last_row_failed[index].status != CST_PROG_FAIL) begin
      report_error($sformatf("tb: %s did not report a program failure",
                             last_row_failed[index].describe()));
    end
  end
  if (flash.program_failures != 2) begin
    report_error($sformatf("tb: %0d program failures, expected the two injected",
                           flash.program_failures));
  end

  // Check every LBA against the model and every stripe against its parity, then the flagged
  // superblock, which GC must have picked and erased
  read_all(cfg.capacity);
  gc_checkpoint(cfg.capacity);
  pick = pick_of(fail_block);
  if (pick < 0) begin
    report_error($sformatf("tb: superblock %0d, flagged by its failed programs, was never picked",
                           fail_block));
  end else if (gc_model.picks[pick].erase_done_cycle == 0) begin
    report_error($sformatf("tb: superblock %0d, picked at cycle %0d, was never erased",
                           fail_block, gc_model.picks[pick].cycle));
  end else begin
    $display("tb: superblock %0d picked at cycle %0d and erased at cycle %0d", fail_block,
             gc_model.picks[pick].cycle, gc_model.picks[pick].erase_done_cycle);
  end
endtask
