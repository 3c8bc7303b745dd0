// Port-level fault cases, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Last cycle in which the host command or completion port moved
longint unsigned ports_last_move;

always @(posedge clk) begin
  if (!rst_n || (host_cmd_valid && host_cmd_ready) || (host_cpl_valid && host_cpl_ready)) begin
    ports_last_move <= mdn_tb_pkg::cycle;
  end
end

// End the test once no command is taken or completed for the given cycles
// while commands are outstanding
task automatic ports_watch_stall(longint unsigned limit);
  fork
    forever begin
      step();
      if (u_host.outstanding() != 0 && mdn_tb_pkg::cycle - ports_last_move > limit) begin
        logic [31:0] status;
        logic [31:0] free_count;
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegFreeCount, free_count);
        report_error($sformatf(
                     "tb: stall, no command taken or completed since cycle %0d, %0d commands outstanding, STATUS %08h, FREE_COUNT %0d, %s",
                     ports_last_move, u_host.outstanding(), status, free_count,
                     host_cmd_valid ? $sformatf("%s of LBA %0d offered and not taken",
                                                host_cmd.op.name(), host_cmd.lba) :
                                      "no command offered"));
        finish_test();
      end
    end
  join_none
endtask

// Wait until fewer than the given number of commands are outstanding
task automatic ports_wait_below(int unsigned most);
  while (u_host.outstanding() >= most) begin
    step();
  end
endtask

// Every tag in flight with single-unit reads and writes, each tag sent again
// as soon as its completion is taken
task automatic test_fence_many_tags();
  int unsigned commands;
  int unsigned writes;
  if (!$value$plusargs("commands=%d", commands)) begin
    commands = 1000;
  end
  gc_world(128, 4, 8);
  chan_knobs.latency(1000, 2000, 2000, 6000);
  bring_up();
  u_host.quiet = 1'b1;

  // Map every LBA first
  write_range(0, 96);
  drain(400_000);
  $display("tb: cycle %0d, LBAs 0 to 95 written", mdn_tb_pkg::cycle);

  // Keep every tag busy
  ports_watch_stall(50_000);
  writes = 0;
  for (int unsigned index = 0; index < commands; index++) begin
    int unsigned lba;
    lba = $urandom_range(95);
    if ($urandom_range(99) < 80) begin
      u_host.read(lba, 1);
    end else begin
      u_host.write(lba, 1);
      writes++;
    end
    if (index % 100 == 99) begin
      $display("tb: cycle %0d, %0d commands sent (%0d writes), %0d outstanding",
               mdn_tb_pkg::cycle, index + 1, writes, u_host.outstanding());
    end
  end
  drain(400_000);
  read_all(96);
  gc_checkpoint(96);
endtask

// Rounds of random writes and trims, each ending with the stop sequence
// while writes may still wait for credits
task automatic test_quiesce_credit_wait();
  gc_world(96, 4, 8);
  bring_up();
  u_host.quiet = 1'b1;
  for (int unsigned round = 0; round < 3; round++) begin
    logic [31:0] status;
    longint unsigned quiesce_cycle;
    bit idle;
    bit credit_seen;

    // Random writes and trims, at most 24 outstanding
    for (int unsigned index = 0; index < 40; index++) begin
      int unsigned count;
      int unsigned lba;
      count = $urandom_range(8, 1);
      lba = $urandom_range(96 - count);
      ports_wait_below(24);
      if ($urandom_range(99) < 80) begin
        u_host.write(lba, count);
      end else begin
        u_host.trim(lba, count);
      end
    end

    // Stop sequence with commands still open
    quiesce_cycle = mdn_tb_pkg::cycle;
    u_fw.read_reg(RegFreeCount, status);
    $display("tb: round %0d, quiesce at cycle %0d with %0d commands outstanding, FREE_COUNT %0d",
             round, quiesce_cycle, u_host.outstanding(), status);
    u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
    repeat (2) step();
    quiesced = 1'b1;
    idle = 1'b0;
    credit_seen = 1'b0;
    while (!idle && mdn_tb_pkg::cycle - quiesce_cycle < 300_000) begin
      u_fw.read_reg(RegStatus, status);
      idle = (status & StatusIdle) != 0;
      if ((status & StatusCreditWait) != 0 && !credit_seen) begin
        credit_seen = 1'b1;
        $display("tb: round %0d, writes wait for credits at cycle %0d after the quiesce", round,
                 mdn_tb_pkg::cycle);
      end
      repeat (8) step();
    end
    if (!idle) begin
      report_error($sformatf(
                   "tb: round %0d, STATUS.IDLE not set %0d cycles after CTRL.QUIESCE, STATUS %08h, %0d commands outstanding, last completion at cycle %0d",
                   round, mdn_tb_pkg::cycle - quiesce_cycle, status, u_host.outstanding(),
                   ports_last_move));
      u_fw.read_reg(RegFreeCount, status);
      $display("tb: FREE_COUNT %0d", status);
      drain(0);
      return;
    end
    $display("tb: round %0d, idle %0d cycles after the quiesce", round,
             mdn_tb_pkg::cycle - quiesce_cycle);
    drain(1000);
    u_fw.map_clean();
    u_fw.write_reg(RegCtrl, CtrlEnable);
    quiesced = 1'b0;
    repeat (2) step();
  end
  read_all(96);
  gc_checkpoint(96);
endtask

// End the test at the first entry of the error log, which no test here expects
task automatic ports_watch_log(longint unsigned interval);
  fork
    forever begin
      logic [31:0] count;
      repeat (interval) step();
      u_fw.read_reg(RegErrLogCount, count);
      if (count != 0) begin
        report_error($sformatf("tb: cycle %0d, the error log holds %0d entries", mdn_tb_pkg::cycle,
                               count));
        finish_test();
      end
    end
  join_none
endtask

// Random reads, writes, trims and flushes of 1 to 8 units, at most the given
// number outstanding
task automatic ports_random_mix(int unsigned commands, int unsigned lba_count, int unsigned most);
  for (int unsigned index = 0; index < commands; index++) begin
    int unsigned count;
    int unsigned lba;
    int unsigned pick;
    count = $urandom_range(8, 1);
    lba = $urandom_range(lba_count - count);
    pick = $urandom_range(99);
    ports_wait_below(most);
    if (pick < 40) begin
      u_host.read(lba, count);
    end else if (pick < 80) begin
      u_host.write(lba, count);
    end else if (pick < 95) begin
      u_host.trim(lba, count);
    end else begin
      u_host.flush();
    end
    if (index % 200 == 199) begin
      $display("tb: cycle %0d, %0d commands sent, %0d victims picked, %0d erased",
               mdn_tb_pkg::cycle, index + 1, gc_model.picks.size(), gc_model.victims_erased());
    end
  end
endtask

// No superblock of the saved table is still relocating
function automatic void ports_expect_none_relocating();
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    sb_entry_t entry;
    entry = bench_check.read_table_entry(sb);
    if (entry.state == SB_RELOCATING) begin
      report_error($sformatf("tb: superblock %0d is left relocating with valid count %0d", sb,
                             entry.valid_count));
    end
  end
endfunction

// GC at its reset thresholds under random traffic, with DRAM reads and write
// responses of different IDs far apart and out of order
task automatic test_gc_record_race();
  int unsigned commands;
  if (!$value$plusargs("commands=%d", commands)) begin
    commands = 2000;
  end
  gc_world(128, 4, 8);
  bench_check.ordered_units = 1'b0;
  dram_knobs.latency(10, 200, 4, 40);
  bring_up();
  u_host.quiet = 1'b1;
  ports_watch_log(1000);
  ports_watch_stall(100_000);
  ports_random_mix(commands, 96, 24);
  drain(400_000);
  $display("tb: cycle %0d, %0d victims picked, %0d erased", mdn_tb_pkg::cycle,
           gc_model.picks.size(), gc_model.victims_erased());
  read_all(96);
  drain();
  quiesce_and_save();
  bench_check.check_checkpoint(96);
  ports_expect_none_relocating();
endtask

// A flush right behind a write whose last unit spills into the next
// superblock waits for that stripe's pad and parity
task automatic test_flush_spill_pad();
  mdn_ref_cmd flush_entry;
  mdn_tb_nand::location_t where;
  mdn_tb_chan_event parity;
  longint unsigned flushed;
  new_world(small_capacity());
  cfg.pad_idle = 16'd60000;
  bring_up();
  u_host.quiet = 1'b1;

  // 81 units, three short of superblock 0's data units
  write_range(0, 81);
  u_host.write(81, 4);
  u_host.issue(HOST_FLUSH, 0, 0, flush_entry);
  drain();
  flushed = flush_entry.complete_cycle;
  $display("tb: flush accepted at cycle %0d, completed at %0d", flush_entry.accept_cycle, flushed);

  // Parity of the stripe that holds LBA 84
  if (!lba_where(84, where)) begin
    report_error("tb: LBA 84 is on no programmed page");
    return;
  end
  $display("tb: LBA 84 on die %0d block %0d page %0d", where.die, where.block, where.page);
  parity = null;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].cmd.block == where.block && chan_events[index].cmd.page == where.page) begin
      parity = chan_events[index];
    end
  end
  for (int unsigned die = 0; die < NumDies; die++) begin
    bit programmed;
    programmed = 1'b0;
    foreach (chan_events[index]) begin
      if (chan_events[index].die == die && chan_events[index].cmd.op == CH_PROGRAM &&
          chan_events[index].cmd.block == where.block &&
          chan_events[index].cmd.page == where.page && chan_events[index].done &&
          chan_events[index].done_cycle <= flushed) begin
        programmed = 1'b1;
      end
    end
    if (!programmed) begin
      report_error($sformatf("tb: die %0d of block %0d row %0d was not programmed when the flush completed at cycle %0d",
                             die, where.block, where.page, flushed));
    end
  end
  if (parity == null) begin
    report_error($sformatf("tb: no parity program of block %0d row %0d", where.block, where.page));
  end else begin
    $display("tb: parity of block %0d row %0d: %s, done at cycle %0d", where.block, where.page,
             parity.describe(), parity.done_cycle);
    if (!parity.done || parity.done_cycle > flushed) begin
      report_error($sformatf("tb: the flush completed at cycle %0d before the parity program of block %0d row %0d",
                             flushed, where.block, where.page));
    end
  end
  read_all(85);
  checkpoint(85);
endtask

// Host NAND read of one page into a handle, or null
function automatic mdn_tb_chan_event ports_host_read(mdn_tb_nand::location_t where,
                                                     int unsigned handle);
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].die == where.die &&
        chan_events[index].cmd.block == where.block && chan_events[index].cmd.page == where.page &&
        chan_events[index].cmd.handle[where.sector] == handle) begin
      return chan_events[index];
    end
  end
  return null;
endfunction

// One read of the stripe loss case, with the page its NAND read must hit
typedef struct {
  int unsigned            lba;
  bit                     rebuilt;
  string                  what;
  mdn_tb_nand::location_t where;
  mdn_ref_cmd             entry;
  bit                     armed;
} ports_loss_read_t;

function automatic void ports_loss_case(output ports_loss_read_t read, input int unsigned lba,
                                        input bit rebuilt, input string what);
  read.lba = lba;
  read.rebuilt = rebuilt;
  read.what = what;
  read.where = '{default: 0};
  read.entry = null;
  read.armed = 1'b0;
endfunction

// Read LBAs whose NAND reads are made uncorrectable, all issued before any
// completes. A read with rebuilt set must complete from its stripe with
// loc 0, the others may also be uncorrectable. Each fault is cleared once
// the host's own NAND read of the page is done, so that GC never meets it.
task automatic ports_reads_rebuilt(ref ports_loss_read_t reads[3], input int unsigned block);
  longint unsigned start;
  bit pending;

  // Arm the faults and issue the reads
  foreach (reads[index]) begin
    if (!lba_where(reads[index].lba, reads[index].where) ||
        reads[index].where.block != block || reads[index].where.page != index) begin
      report_error($sformatf("tb: LBA %0d is not in superblock %0d row %0d, so the case is not reached",
                             reads[index].lba, block, index));
      return;
    end
    flash.read_uncorr_at[mdn_tb_nand::key(reads[index].where.die, block, index)] =
        4'b1 << reads[index].where.sector;
    reads[index].armed = 1'b1;
    if (!reads[index].rebuilt) begin
      model.unreadable[reads[index].lba] = 1'b1;
    end
  end
  foreach (reads[index]) begin
    u_host.issue(HOST_READ, reads[index].lba, 1, reads[index].entry);
  end

  // Clear each fault after its own NAND read, and wait for the completions
  start = mdn_tb_pkg::cycle;
  do begin
    step();
    pending = 1'b0;
    foreach (reads[index]) begin
      mdn_tb_chan_event read_event;
      read_event = ports_host_read(reads[index].where, reads[index].entry.cmd.handle);
      if (reads[index].armed && read_event != null && read_event.done) begin
        flash.read_uncorr_at.delete(mdn_tb_nand::key(reads[index].where.die, block, index));
        reads[index].armed = 1'b0;
      end
      pending |= !reads[index].entry.completed;
    end
  end while (pending && mdn_tb_pkg::cycle - start < 200_000);

  // Check each read against its case
  foreach (reads[index]) begin
    mdn_tb_chan_event read_event;
    string loc_text;
    string page_text;
    read_event = ports_host_read(reads[index].where, reads[index].entry.cmd.handle);
    loc_text = "no unit completion";
    if (reads[index].entry.unit_loc.exists(0)) begin
      loc_text = $sformatf("loc %0d", reads[index].entry.unit_loc[0]);
    end
    page_text = "its page not read";
    if (read_event != null) begin
      page_text = $sformatf("its page read at cycle %0d", read_event.issue_cycle);
    end
    $display("tb: read of LBA %0d (%s, die %0d page %0d sector %0d) completed %0d at cycle %0d: %s, %s",
             reads[index].lba, reads[index].what, reads[index].where.die, index,
             reads[index].where.sector, reads[index].entry.completed,
             reads[index].entry.complete_cycle, loc_text, page_text);
    if (reads[index].armed) begin
      flash.read_uncorr_at.delete(mdn_tb_nand::key(reads[index].where.die, block, index));
      reads[index].armed = 1'b0;
    end
    if (!reads[index].entry.completed) begin
      report_error($sformatf("tb: the read of LBA %0d did not complete", reads[index].lba));
    end else if (read_event == null) begin
      report_error($sformatf("tb: the read of LBA %0d never read its page, so the case is not reached",
                             reads[index].lba));
    end else if (reads[index].rebuilt &&
                 (!reads[index].entry.unit_loc.exists(0) ||
                  reads[index].entry.unit_loc[0] != LOC_OWN)) begin
      report_error($sformatf("tb: LBA %0d (%s) was not rebuilt from its stripe, %s",
                             reads[index].lba, reads[index].what, loc_text));
    end
  end
endtask

// Three parity programs of superblock 0: the first succeeds, the next two
// fail, so one stripe keeps its slot and the next is unprotected. Reads of
// the other stripes must still be rebuilt.
task automatic test_parity_stripe_loss();
  mdn_ref_layout layout;
  int unsigned parity_die;
  longint unsigned start;
  ports_loss_read_t reads[3];
  new_world(small_capacity());
  cfg.fail_threshold = 8'd100;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 1)] = 1'b1;
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 2)] = 1'b1;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 48);

  // Wait for the unprotected stripe and read at once. The superblock is
  // flagged, so GC picks it whatever GC_START is, and once its rows are
  // relocated the reads no longer reach superblock 0.
  start = mdn_tb_pkg::cycle;
  while (u_fw.count_log(ERR_UNPROTECTED) == 0 && mdn_tb_pkg::cycle - start < 100_000) begin
    repeat (20) step();
    u_fw.read_log();
  end
  $display("tb: cycle %0d, parity die %0d, %0d parity failures held and %0d stripes unprotected",
           mdn_tb_pkg::cycle, parity_die, u_fw.count_log(ERR_PARITY_FAIL),
           u_fw.count_log(ERR_UNPROTECTED));
  if (u_fw.count_log(ERR_PARITY_FAIL) != 1 || u_fw.count_log(ERR_UNPROTECTED) != 1) begin
    report_error("tb: expected one error 11 and one error 9, so the case is not reached");
  end

  // Row 0 has its parity page and row 1 its parity in the held slot. Row 2
  // has lost its parity, so a second loss there may be uncorrectable.
  ports_loss_case(reads[0], 0, 1'b1, "row 0, parity programmed");
  ports_loss_case(reads[1], 12, 1'b1, "row 1, parity held in a slot");
  ports_loss_case(reads[2], 24, 1'b0, "row 2, unprotected");
  ports_reads_rebuilt(reads, 0);

  // Flush, and check that no other parity failure was logged
  u_host.flush();
  drain();
  u_fw.read_log();
  if (u_fw.count_log(ERR_PARITY_FAIL) != 1 || u_fw.count_log(ERR_UNPROTECTED) != 1) begin
    report_error($sformatf("tb: after the flush %0d errors 11 and %0d errors 9, expected one of each",
                           u_fw.count_log(ERR_PARITY_FAIL), u_fw.count_log(ERR_UNPROTECTED)));
  end
  read_all(48);
endtask

// Row of a superblock's record list, whether it names a row of group 0
function automatic bit ports_row_listed(int unsigned block, int unsigned row);
  sb_record_t record;
  record = recon_model.read_record(block);
  for (int unsigned index = 0; index < UnprotListMax; index++) begin
    if (record.unprot_count > index && record.unprot_list[index].row == PageW'(row) &&
        record.unprot_list[index].group == '0) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Parity programs of superblock 0 rows 0 to 2 fail as in the stripe loss
// case, so rows 1 and 2 become unprotected one after the other. DRAM reads
// take 1,500 cycles, so row 2's failure is taken while row 1's record update
// is still being read back, and row 2's own record read takes as long. A row
// 2 sector whose NAND read fails is read every 200 cycles until row 2 is
// listed in the record. Row 2's failed parity page reads back blank, so a read
// rebuilt from it would return wrong data. Every read must complete
// uncorrectable, and some NAND reads must finish in the second half of the
// time between the list entries of rows 1 and 2, which holds row 2's record
// read.
task automatic test_parity_unprot_pair();
  mdn_ref_layout layout;
  int unsigned parity_die;
  int unsigned lba;
  mdn_tb_nand::location_t where;
  mdn_ref_cmd entry;
  longint unsigned start;
  longint unsigned row1_listed;
  longint unsigned row2_listed;
  longint unsigned next_read;
  longint unsigned half;
  int unsigned issued;
  int unsigned in_window;
  new_world(small_capacity());
  recon_model = new(model);
  // The injected read faults must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  for (int unsigned row = 0; row < 3; row++) begin
    flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, row)] = 1'b1;
  end
  flash.program_fail_blank_at[mdn_tb_nand::key(parity_die, 0, 2)] = 1'b1;
  bring_up();
  u_host.quiet = 1'b1;
  dram_knobs.latency(1500, 1500, 2, 12);
  write_range(0, 48);
  lba = 24;
  start = mdn_tb_pkg::cycle;
  while (!lba_where(lba, where) && mdn_tb_pkg::cycle - start < 100_000) begin
    step();
  end
  if (!lba_where(lba, where) || where.block != 0 || where.page != 2) begin
    report_error($sformatf("tb: LBA %0d is not in superblock 0 row 2, so the case is not reached",
                           lba));
    return;
  end
  $display("tb: cycle %0d, parity die %0d, LBA %0d on die %0d sector %0d of row 2",
           mdn_tb_pkg::cycle, parity_die, lba, where.die, where.sector);

  // Fail the sector's NAND reads and read it until row 2 is listed
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, 0, 2)] = 4'(1 << where.sector);
  model.lost[lba] = 1'b1;
  row1_listed = 0;
  row2_listed = 0;
  issued = 0;
  start = mdn_tb_pkg::cycle;
  next_read = start;
  while (row2_listed == 0 && mdn_tb_pkg::cycle - start < 100_000) begin
    if (mdn_tb_pkg::cycle >= next_read) begin
      u_host.issue(HOST_READ, lba, 1, entry);
      issued++;
      next_read = mdn_tb_pkg::cycle + 200;
      // Empty the error log as it fills, because each read logs an entry
      u_fw.read_log();
    end
    step();
    if (row1_listed == 0 && ports_row_listed(0, 1)) begin
      row1_listed = mdn_tb_pkg::cycle;
    end
    if (ports_row_listed(0, 2)) begin
      row2_listed = mdn_tb_pkg::cycle;
    end
  end
  drain();
  flash.read_uncorr_at.delete();
  model.lost.delete(lba);
  model.unreadable[lba] = 1'b1;

  // Count the NAND reads of the sector's page that finished in the window
  in_window = 0;
  half = row1_listed + (row2_listed - row1_listed) / 2;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].die == where.die &&
        chan_events[index].cmd.block == 0 && chan_events[index].cmd.page == 2 &&
        chan_events[index].done && chan_events[index].done_cycle > half &&
        chan_events[index].done_cycle < row2_listed) begin
      in_window++;
    end
  end
  u_fw.read_log();
  $display("tb: row 1 listed at cycle %0d, row 2 at %0d, %0d reads issued, %0d NAND reads after cycle %0d",
           row1_listed, row2_listed, issued, in_window, half);
  if (u_fw.count_log(ERR_PARITY_FAIL) != 1 || u_fw.count_log(ERR_UNPROTECTED) != 2) begin
    report_error($sformatf("tb: %0d errors 11 and %0d errors 9, expected one and two",
                           u_fw.count_log(ERR_PARITY_FAIL), u_fw.count_log(ERR_UNPROTECTED)));
  end
  if (row1_listed == 0 || row2_listed == 0 || in_window == 0) begin
    report_error("tb: no NAND read of row 2 finished before its list entry, so the case is not reached");
  end
  dram_knobs.latency(4, 16, 2, 12);
  read_all(48);
endtask

// Sequential writes that run into GC_NO_SPACE with the write queue full of
// writes waiting for credits, then a read and trims that must be taken
task automatic test_no_space_trims();
  mdn_ref_cmd read_entry;
  logic [31:0] status;
  longint unsigned start;
  int unsigned lba;
  bit waiting;
  bit trims_done;
  gc_world(600, 4, 8);
  cfg.pad_idle = 16'd60000;
  bring_up();
  u_host.quiet = 1'b1;
  ports_watch_stall(100_000);

  // Writes of four units, at most 16 outstanding, until GC has no space to give
  lba = 0;
  waiting = 1'b0;
  while (!waiting && lba < 600) begin
    ports_wait_below(16);
    u_fw.read_reg(RegStatus, status);
    waiting = (status & StatusGcNoSpace) != 0;
    if (!waiting) begin
      u_host.write(lba, 4);
      lba += 4;
    end
  end
  $display("tb: cycle %0d, STATUS.GC_NO_SPACE with writes of LBAs 0 to %0d taken",
           mdn_tb_pkg::cycle, lba - 1);

  // Go on with at most nine writes outstanding until they wait for credits. Eight
  // then fill the write queue and one waits between the queue and the
  // allocator, and a write is only offered while the port has room for it.
  waiting = 1'b0;
  start = mdn_tb_pkg::cycle;
  while (!waiting && lba < 600 && mdn_tb_pkg::cycle - start < 200_000) begin
    if (u_host.outstanding() < 9) begin
      u_host.write(lba, 4);
      lba += 4;
    end else begin
      repeat (2000) step();
      u_fw.read_reg(RegStatus, status);
      waiting = (status & StatusCreditWait) != 0 && u_host.outstanding() >= 9;
    end
  end
  u_fw.read_reg(RegStatus, status);
  $display("tb: cycle %0d, writes of LBAs 0 to %0d taken, %0d outstanding, STATUS %08h",
           mdn_tb_pkg::cycle, lba - 1, u_host.outstanding(), status);
  if ((status & StatusCreditWait) == 0) begin
    report_error("tb: the writes do not wait for credits, so the case is not reached");
  end

  // A read must be taken while the writes wait
  start = mdn_tb_pkg::cycle;
  read_entry = null;
  // Copy each entry out of a local, because Verilator drops a task's
  // output to a variable of this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, 0, 1, entry);
      read_entry = entry;
    end
  join_none
  while (read_entry == null && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  if (read_entry == null) begin
    u_fw.read_reg(RegStatus, status);
    report_error($sformatf(
                 "tb: the read of LBA 0 was not taken within %0d cycles while %0d writes were outstanding, STATUS %08h",
                 SpecPortHold, u_host.outstanding(), status));
    return;
  end

  // Trims that let GC make space
  trims_done = 1'b0;
  fork
    begin
      for (int unsigned lba = 0; lba < 200; lba += 4) begin
        u_host.trim(lba, 4);
      end
      trims_done = 1'b1;
    end
  join_none
  drain(600_000);
  if (!trims_done) begin
    report_error("tb: the trims of LBAs 0 to 199 were not all taken");
    return;
  end
  read_all(360);
  gc_checkpoint(360);
endtask

// Handles of the parity unit's buffer reads in flight by ID, and the cycle of
// the last beat of each read
typedef struct {
  int unsigned     handle;
  longint unsigned cycle;
} ports_beat_t;

int unsigned ports_parity_reads[int unsigned][$];
ports_beat_t ports_parity_beats[$];

always @(posedge clk) begin
  if (!rst_n) begin
    ports_parity_reads.delete();
  end else begin
    if (buf_arvalid && buf_arready && buf_arid[AxiIdW-1-:AxiPortW] == BUF_PORT_PARITY &&
        buf_araddr >= cfg.buffer_base) begin
      ports_parity_reads[int'(buf_arid)].push_back(int'((buf_araddr - cfg.buffer_base) >> 12));
    end
    if (buf_rvalid && buf_rready && buf_rlast && ports_parity_reads.exists(int'(buf_rid)) &&
        ports_parity_reads[int'(buf_rid)].size() != 0) begin
      ports_parity_beats.push_back('{handle: ports_parity_reads[int'(buf_rid)].pop_front(),
                                     cycle: mdn_tb_pkg::cycle});
    end
  end
end

// Last parity-port read beat of a handle before a cycle, or 0
function automatic longint unsigned ports_last_beat(int unsigned handle, longint unsigned limit);
  for (int index = ports_parity_beats.size() - 1; index >= 0; index--) begin
    if (ports_parity_beats[index].cycle < limit && ports_parity_beats[index].handle == handle) begin
      return ports_parity_beats[index].cycle;
    end
  end
  return 0;
endfunction

// Erase of a block on any die between two cycles
function automatic bit ports_erased_between(int unsigned block, longint unsigned first,
                                            longint unsigned last);
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].cmd.block == block &&
        chan_events[index].issue_cycle > first && chan_events[index].issue_cycle < last) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Parity program of every stripe timed from the last buffer read beat of its
// data units, less the cycles in which the parity die was busy. Stripes with
// pad units are left out, because their last unit is a pad unit that the
// parity unit takes without a buffer read, at a time the ports do not show.
task automatic test_parity_gc_host_latency();
  longint unsigned since;
  longint unsigned worst;
  int unsigned measured;
  string worst_text;
  string worst_members;
  string members;
  if (NumBlocks > 8) begin
    report_error("tb: parity_gc_host_latency runs in the proof build only");
    return;
  end
  gc_world(128, 4, 8);
  parity_conditions();

  // Pad only on flush, so that no stripe waits for the idle pad
  cfg.pad_idle = 16'hFFFF;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 96);
  drain();

  // Random writes while GC relocates
  since = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < 80; index++) begin
    int unsigned count;
    count = $urandom_range(8, 1);
    ports_wait_below(24);
    u_host.write($urandom_range(96 - count), count);
  end
  u_host.flush();
  drain(400_000);
  $display("tb: cycle %0d, 80 writes done, %0d victims picked", mdn_tb_pkg::cycle,
           gc_model.picks.size());

  // Pair each parity program with the data programs of its row
  worst = 0;
  measured = 0;
  worst_text = "";
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    longint unsigned start;
    longint unsigned idle;
    int unsigned group;
    bit padded;
    parity = chan_events[index];
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || parity.issue_cycle < since) begin
      continue;
    end
    group = parity.die / GroupWidth;
    start = 0;
    padded = 1'b0;
    members = "";
    foreach (chan_events[other]) begin
      mdn_tb_chan_event member;
      member = chan_events[other];
      if (!(member.kind inside {mdn_tb_chan_event::KIND_DATA, mdn_tb_chan_event::KIND_GC_DATA,
                                mdn_tb_chan_event::KIND_PAD}) ||
          member.cmd.block != parity.cmd.block || member.cmd.page != parity.cmd.page ||
          member.die / GroupWidth != group ||
          ports_erased_between(parity.cmd.block,
                               member.issue_cycle < parity.issue_cycle ? member.issue_cycle :
                                                                          parity.issue_cycle,
                               member.issue_cycle < parity.issue_cycle ? parity.issue_cycle :
                                                                          member.issue_cycle)) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned beat;
        if (member.cmd.handle[sector] == cfg.pad_handle) begin
          padded = 1'b1;
        end
        beat = ports_last_beat(member.cmd.handle[sector], parity.issue_cycle);
        if (beat > start) begin
          start = beat;
        end
      end
      members = {members, $sformatf("; %s", member.describe())};
    end
    if (start == 0 || padded) begin
      continue;
    end
    measured++;
    idle = (parity.issue_cycle - start) - bench_check.busy_cycles(parity.die, start,
                                                                  parity.issue_cycle);
    if (idle > worst) begin
      worst = idle;
      worst_text = $sformatf("block %0d row %0d, last data beat at cycle %0d, parity issued at %0d",
                             parity.cmd.block, parity.cmd.page, start, parity.issue_cycle);
      worst_members = {parity.describe(), members};
    end
  end
  $display("tb: %0d stripes measured, worst %0d cycles (%s)", measured, worst, worst_text);
  $display("tb: worst stripe: %s", worst_members);
  $display("MEASURE top_parity_gc_host_latency_max=%0d", worst);
  if (measured == 0 || gc_model.picks.size() == 0) begin
    report_error("tb: no stripe measured or no victim picked, so the case is not reached");
  end
  if (worst > ParityTarget) begin
    report_error($sformatf("tb: parity program %0d cycles after its stripe's last data beat with the die idle (%s), target %0d",
                           worst, worst_text, ParityTarget));
  end
  read_all(96);
endtask

// Cycles from CTRL.QUIESCE to STATUS.IDLE in the stop sequence with writes
// waiting behind a trim
localparam longint unsigned PortsQuiesceDeadline = 150_000;

// Stop sequence over writes that wait for credits or a free superblock once
// the host stream runs past its open superblock. Parity programs are slowed
// so that the parity slots run out and the write queue stands still for a
// while. The trim that empties superblock 0 waits in it behind an overwrite
// and only takes effect after CTRL.QUIESCE, because GC would pick superblock
// 0 at once otherwise. Before that no closed superblock can gain space.
task automatic ports_quiesce_behind_trim(bit superblock_wait);
  mdn_ref_cmd posted[$];
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned quiesce_cycle;
  longint unsigned idle_cycle;
  int unsigned filled;
  int unsigned picks_before;
  int unsigned commands;
  bit idle;
  bit waited;
  if (NumBlocks > 8) begin
    report_error("tb: the stop sequence behind a trim runs in the proof build only");
    return;
  end

  // Reset thresholds, or no credits at all when the wait is for a superblock
  gc_world(512, superblock_wait ? 0 : 4, 8);
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  ports_watch_log(1000);

  // Fill whole superblocks with LBAs written once, which leaves no victim
  filled = superblock_wait ? 5 * 84 : 2 * 84;
  write_range(0, filled);
  drain(400_000);
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  picks_before = gc_model.picks.size();
  $display("tb: cycle %0d, LBAs 0 to %0d written, FREE_COUNT %0d, STATUS %08h, %0d victims picked",
           mdn_tb_pkg::cycle, filled - 1, free_count, status, picks_before);

  // Three new writes of 16 units hold the parity slots, then an overwrite of
  // LBAs 0 to 7, the trim of superblock 0 behind it, and two new writes of
  // 16 units that run past the room left in the open superblock. Seven
  // commands fit the write queue, so all are taken however early it stands
  // still.
  chan_knobs.parity_program_latency = 20_000;
  commands = 7;
  for (int unsigned index = 0; index < commands; index++) begin
    automatic host_op_e op = index == 4 ? HOST_TRIM : HOST_WRITE;
    automatic int unsigned lba = index < 3 ? filled + 16 * index :
                                 index < 5 ? 0 : filled + 48 + 16 * (index - 5);
    automatic int unsigned count = index == 3 ? 8 : index == 4 ? 84 : 16;
    fork
      begin
        mdn_ref_cmd entry;
        u_host.issue(op, lba, count, entry);
        posted.push_back(entry);
      end
    join_none
    #0;
  end
  quiesce_cycle = mdn_tb_pkg::cycle;
  while (posted.size() < commands && mdn_tb_pkg::cycle - quiesce_cycle < SpecPortHold) begin
    step();
  end

  // Stop sequence at once
  quiesce_cycle = mdn_tb_pkg::cycle;
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  chan_knobs.parity_program_latency = 0;
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, CTRL.QUIESCE with %0d of %0d commands taken, %0d completed, FREE_COUNT %0d",
           quiesce_cycle, posted.size(), commands, u_host.completed, free_count);
  if (posted.size() < commands) begin
    report_error($sformatf("tb: %0d of %0d commands taken before the quiesce, so the case is not reached",
                           posted.size(), commands));
  end
  if (gc_model.picks.size() != picks_before) begin
    report_error("tb: a victim was picked before the quiesce, so the case is not reached");
  end

  // Wait for IDLE, noting the waits of the host stream
  idle = 1'b0;
  waited = 1'b0;
  idle_cycle = 0;
  while (!idle && mdn_tb_pkg::cycle - quiesce_cycle < PortsQuiesceDeadline) begin
    u_fw.read_reg(RegStatus, status);
    idle = (status & StatusIdle) != 0;
    if (!waited && (status & (superblock_wait ? StatusSbHeld : StatusCreditHeld)) != 0) begin
      waited = 1'b1;
      $display("tb: cycle %0d, the host stream waits for %s, STATUS %08h", mdn_tb_pkg::cycle,
               superblock_wait ? "a free superblock" : "credits", status);
    end
    repeat (16) step();
  end
  u_fw.read_reg(RegFreeCount, free_count);
  if (idle) begin
    idle_cycle = mdn_tb_pkg::cycle;
    $display("tb: cycle %0d, STATUS.IDLE %0d cycles after the quiesce, FREE_COUNT %0d",
             idle_cycle, idle_cycle - quiesce_cycle, free_count);
  end else begin
    report_error($sformatf(
                 "tb: STATUS.IDLE not set %0d cycles after CTRL.QUIESCE, STATUS %08h, FREE_COUNT %0d, %0d commands outstanding, last command completed at cycle %0d, %0d victims picked after the quiesce",
                 PortsQuiesceDeadline, status, free_count, u_host.outstanding(), ports_last_move,
                 gc_model.picks.size() - picks_before));
  end
  foreach (posted[index]) begin
    if (!posted[index].completed) begin
      report_error($sformatf("tb: %s accepted at cycle %0d, before the quiesce, has not completed",
                             posted[index].describe(), posted[index].accept_cycle));
    end else begin
      $display("tb: %s accepted at cycle %0d, completed at %0d", posted[index].describe(),
               posted[index].accept_cycle, posted[index].complete_cycle);
      if (posted[index].cmd.op == HOST_TRIM && posted[index].complete_cycle < quiesce_cycle) begin
        report_error("tb: the trim of superblock 0 completed before the quiesce, so the case is not reached");
      end
    end
  end

  // Clear the quiesce, which also lets a hung block go on, and check the data
  if (idle) begin
    u_fw.map_clean();
  end
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  repeat (2) step();
  drain(400_000);
  $display("tb: cycle %0d, every command completed, %0d victims picked after the quiesce",
           mdn_tb_pkg::cycle, gc_model.picks.size() - picks_before);
  read_all(filled + 80);
  gc_checkpoint(filled + 80);
endtask

task automatic test_quiesce_credit_trim();
  ports_quiesce_behind_trim(1'b0);
endtask

task automatic test_quiesce_superblock_trim();
  ports_quiesce_behind_trim(1'b1);
endtask

// Parity-port buffer traffic for the sweep's report
string ports_parity_trace[$];
longint unsigned ports_parity_trace_cycle[$];

always @(posedge clk) begin
  if (rst_n && buf_arvalid && buf_arready && buf_arid[AxiIdW-1-:AxiPortW] == BUF_PORT_PARITY) begin
    ports_parity_trace.push_back($sformatf("AR id %0d handle %05h len %0d", buf_arid,
                                           (buf_araddr - cfg.buffer_base) >> 12, buf_arlen));
    ports_parity_trace_cycle.push_back(mdn_tb_pkg::cycle);
  end
  if (rst_n && buf_awvalid && buf_awready && buf_awid[AxiIdW-1-:AxiPortW] == BUF_PORT_PARITY) begin
    ports_parity_trace.push_back($sformatf("AW id %0d handle %05h len %0d", buf_awid,
                                           (buf_awaddr - cfg.buffer_base) >> 12, buf_awlen));
    ports_parity_trace_cycle.push_back(mdn_tb_pkg::cycle);
  end
  if (rst_n && buf_bvalid && buf_bready && buf_bid[AxiIdW-1-:AxiPortW] == BUF_PORT_PARITY) begin
    ports_parity_trace.push_back($sformatf("B id %0d", buf_bid));
    ports_parity_trace_cycle.push_back(mdn_tb_pkg::cycle);
  end
end

function automatic void ports_show_trace(longint unsigned first, longint unsigned last);
  foreach (ports_parity_trace[index]) begin
    if (ports_parity_trace_cycle[index] >= first && ports_parity_trace_cycle[index] <= last) begin
      $display("tb:   %0d %s", ports_parity_trace_cycle[index], ports_parity_trace[index]);
    end
  end
endfunction

// Parity program of every stripe timed from the last buffer read beat of its
// data and summary units, less the parity die's busy cycles. Pad units are not
// data units and are never read, so a stripe with pad units is timed from the
// later of that beat and the program of its last page with pad units, which
// can only go out once the page has been placed.
task automatic test_parity_padded_latency();
  longint unsigned since;
  int unsigned max_units;
  int unsigned most;
  int unsigned writes;
  int unsigned pad_idle;
  longint unsigned worst[2];
  int unsigned measured[2];
  string worst_text[2];
  if (!$value$plusargs("max_units=%d", max_units)) begin
    max_units = 8;
  end
  if (!$value$plusargs("most=%d", most)) begin
    most = 24;
  end
  if (!$value$plusargs("writes=%d", writes)) begin
    writes = 80;
  end
  if (!$value$plusargs("pad_idle=%d", pad_idle)) begin
    pad_idle = 16'hFFFF;
  end
  if (NumBlocks > 8) begin
    report_error("tb: parity_padded_latency runs in the proof build only");
    return;
  end
  gc_world(128, 4, 8);
  parity_conditions();
  cfg.pad_idle = pad_idle;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 96);
  drain();

  // Random writes while GC relocates
  since = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < writes; index++) begin
    int unsigned count;
    count = $urandom_range(max_units, 1);
    ports_wait_below(most);
    u_host.write($urandom_range(96 - count), count);
  end
  u_host.flush();
  drain(400_000);
  $display("tb: cycle %0d, %0d writes of up to %0d units, at most %0d outstanding, PAD_IDLE %0d, %0d victims picked",
           mdn_tb_pkg::cycle, writes, max_units, most, pad_idle, gc_model.picks.size());

  // Pair each parity program with the data, summary and pad programs of its row
  worst = '{0, 0};
  measured = '{0, 0};
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    longint unsigned data_beat;
    longint unsigned pad_issue;
    longint unsigned start;
    longint unsigned busy;
    longint unsigned idle;
    int unsigned group;
    bit padded;
    bit gc;
    string pads;
    string pads_detail;
    parity = chan_events[index];
    pads_detail = "";
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || parity.issue_cycle < since) begin
      continue;
    end
    group = parity.die / GroupWidth;
    data_beat = 0;
    pad_issue = 0;
    padded = 1'b0;
    gc = 1'b0;
    pads = "";
    foreach (chan_events[other]) begin
      mdn_tb_chan_event member;
      bit has_pad;
      member = chan_events[other];
      if (!(member.kind inside {mdn_tb_chan_event::KIND_DATA, mdn_tb_chan_event::KIND_GC_DATA,
                                mdn_tb_chan_event::KIND_PAD, mdn_tb_chan_event::KIND_SUMMARY}) ||
          member.cmd.block != parity.cmd.block || member.cmd.page != parity.cmd.page ||
          member.die / GroupWidth != group || member.issue_cycle > parity.issue_cycle ||
          ports_erased_between(parity.cmd.block, member.issue_cycle, parity.issue_cycle)) begin
        continue;
      end
      if (member.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        gc = 1'b1;
      end
      has_pad = 1'b0;
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned beat;
        if (member.cmd.handle[sector] == cfg.pad_handle) begin
          has_pad = 1'b1;
          continue;
        end
        beat = ports_last_beat(member.cmd.handle[sector], parity.issue_cycle);
        if (beat > data_beat) begin
          data_beat = beat;
        end
      end
      pads_detail = {pads_detail, $sformatf("\n    %s", member.describe())};
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        if (member.cmd.handle[sector] != cfg.pad_handle) begin
          pads_detail = {pads_detail, $sformatf(" beat %0d", ports_last_beat(member.cmd.handle[sector], parity.issue_cycle))};
        end
      end
      if (has_pad) begin
        padded = 1'b1;
        pads = {pads, $sformatf(" %0d (die %0d)", member.issue_cycle, member.die)};
        if (member.issue_cycle > pad_issue) begin
          pad_issue = member.issue_cycle;
        end
      end
    end
    start = data_beat > pad_issue ? data_beat : pad_issue;
    if (start == 0) begin
      continue;
    end
    busy = bench_check.busy_cycles(parity.die, start, parity.issue_cycle);
    idle = (parity.issue_cycle - start) - busy;
    measured[padded]++;
    if (idle > ParityTarget / 2) begin
      $display("tb: %s %s stripe block %0d row %0d group %0d: last data beat %0d, pad pages%s, parity die %0d issued %0d, busy %0d, %0d cycles",
               padded ? "padded" : "full", gc ? "GC" : "host", parity.cmd.block, parity.cmd.page,
               group, data_beat, padded ? pads : " none", parity.die, parity.issue_cycle, busy,
               idle);
      $display("tb: members:%s", pads_detail);
      if ($test$plusargs("trace_parity")) begin
        ports_show_trace(start - 3000, parity.issue_cycle);
      end
    end
    if (idle > worst[padded]) begin
      worst[padded] = idle;
      worst_text[padded] = $sformatf("%s block %0d row %0d, start %0d, parity %0d", gc ? "GC" : "host",
                                     parity.cmd.block, parity.cmd.page, start, parity.issue_cycle);
    end
  end
  $display("tb: %0d stripes without pad units, worst %0d cycles (%s)", measured[0], worst[0],
           worst_text[0]);
  $display("tb: %0d stripes with pad units, worst %0d cycles (%s)", measured[1], worst[1],
           worst_text[1]);
  $display("MEASURE top_parity_padded_latency_full=%0d", worst[0]);
  $display("MEASURE top_parity_padded_latency_padded=%0d", worst[1]);
  if (measured[0] == 0 || measured[1] == 0 || gc_model.picks.size() == 0) begin
    report_error("tb: no stripe of one kind measured or no victim picked, so the case is not reached");
  end
  for (int kind = 0; kind < 2; kind++) begin
    if (worst[kind] > ParityTarget) begin
      report_error($sformatf("tb: parity program %0d cycles after its stripe's last unit with the die idle (%s), target %0d",
                             worst[kind], worst_text[kind], ParityTarget));
    end
  end
  read_all(96);
endtask
