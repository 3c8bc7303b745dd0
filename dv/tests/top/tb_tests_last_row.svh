// Failed pages of a last data row and the superblocks that GC frees for their rewrites, included
// in the bench module after every other test's processes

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
                       "tb: cycle %0d, hang, %s taken at cycle %0d never completed: no command taken or completed at the host ports for %0d cycles (since cycle %0d), STATUS %08h, FREE_COUNT %0d, erased %s",
                       mdn_tb_pkg::cycle, u_host.active[tag].describe(),
                       u_host.active[tag].accept_cycle, limit, since, status, free_count,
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
