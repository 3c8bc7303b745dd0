// Requests that meet, cases the other tests leave open, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// PAD_IDLE far above any program time, so that only a pad on demand ends a wait early
localparam int unsigned MeetLongPadIdle = 60_000;

// DRAM write responses this late leave a record write unanswered for a long time
localparam int unsigned MeetLateWrite = 12_000;

// Wait for a command to complete, up to a limit
task automatic meet_wait_done(mdn_ref_cmd entry, longint unsigned limit);
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (entry != null && !entry.completed && mdn_tb_pkg::cycle - start < limit) begin
    step();
  end
endtask

// A write into a superblock record that had its address handshake by a cycle and
// no response before it
function automatic bit meet_record_write_open(int unsigned sb, longint unsigned at);
  longint unsigned first;
  longint unsigned last;
  first = longint'(cfg.record_base) + longint'(sb) * SbRecordBytes;
  last  = first + SbRecordBytes;
  foreach (pair_record_write[addr]) begin
    if (addr < first || addr >= last) begin
      continue;
    end
    foreach (pair_record_write[addr][position]) begin
      if (pair_record_write[addr][position].start <= at &&
          pair_record_write[addr][position].stop > at) begin
        return 1'b1;
      end
    end
  end
  foreach (pair_dram_aw[id]) begin
    foreach (pair_dram_aw[id][position]) begin
      if (longint'(pair_dram_aw[id][position].addr) >= first &&
          longint'(pair_dram_aw[id][position].addr) < last &&
          pair_dram_aw[id][position].start <= at) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// Last response to a write into a superblock record, or 0
function automatic longint unsigned meet_record_write_done(int unsigned sb);
  longint unsigned first;
  longint unsigned found;
  first = longint'(cfg.record_base) + longint'(sb) * SbRecordBytes;
  found = 0;
  foreach (pair_record_write[addr]) begin
    if (addr < first || addr >= first + SbRecordBytes) begin
      continue;
    end
    foreach (pair_record_write[addr][position]) begin
      if (pair_record_write[addr][position].stop > found) begin
        found = pair_record_write[addr][position].stop;
      end
    end
  end
  return found;
endfunction

// A record write that had its address handshake at or after a cycle and its
// response at least half of the late latency later
function automatic bit meet_late_record_write(int unsigned sb, longint unsigned since);
  longint unsigned first;
  bit found;
  first = longint'(cfg.record_base) + longint'(sb) * SbRecordBytes;
  found = 1'b0;
  foreach (pair_record_write[addr]) begin
    if (addr < first || addr >= first + SbRecordBytes) begin
      continue;
    end
    foreach (pair_record_write[addr][position]) begin
      $display("tb: record write of superblock %0d at offset %0d from cycle %0d to %0d", sb,
               addr - first, pair_record_write[addr][position].start,
               pair_record_write[addr][position].stop);
      if (pair_record_write[addr][position].start >= since &&
          pair_record_write[addr][position].stop - pair_record_write[addr][position].start >=
          MeetLateWrite / 2) begin
        found = 1'b1;
      end
    end
  end
  return found;
endfunction

// A trim that meets a write in the window waits at the front end, and the host
// stream pads its open page so that the wait ends. With PAD_IDLE at 60,000
// cycles, a trim or a write still waiting after a quarter of that shows no such pad.
task automatic test_pr_trim_pad();
  mdn_ref_cmd write_entry;
  mdn_ref_cmd trim_entry;
  longint unsigned bound;
  int unsigned lbas[2];
  int unsigned counts[2];
  int unsigned trimmed[2];
  new_world(small_capacity());
  cfg.pad_idle = 16'(MeetLongPadIdle);
  bring_up();
  bound = MeetLongPadIdle / 4;

  // A lone unit and its trim, then a trim inside a write of three units
  lbas = '{3, 20};
  counts = '{1, 3};
  trimmed = '{3, 21};
  for (int unsigned round = 0; round < 2; round++) begin
    u_host.issue(HOST_WRITE, lbas[round], counts[round], write_entry);
    u_host.issue(HOST_TRIM, trimmed[round], 1, trim_entry);
    meet_wait_done(trim_entry, bound);
    if (!trim_entry.completed) begin
      report_error($sformatf(
                   "tb: the trim of LBA %0d behind a write in the window still waits after %0d cycles, PAD_IDLE %0d",
                   trimmed[round], bound, MeetLongPadIdle));
      meet_wait_done(trim_entry, 2 * MeetLongPadIdle);
    end else begin
      $display("tb: trim of LBA %0d completed %0d cycles after its acceptance, write %s",
               trimmed[round], trim_entry.complete_cycle - trim_entry.accept_cycle,
               write_entry.completed ? $sformatf(
                   "done after %0d cycles", write_entry.complete_cycle - write_entry.accept_cycle) :
                   "still open");
    end
    // The pad that ends the wait also lets the write's page program
    meet_wait_done(write_entry, bound);
    if (!write_entry.completed) begin
      report_error($sformatf(
                   "tb: the write of LBA %0d, met by a trim, still waits after %0d cycles, so its page was not padded",
                   lbas[round], bound));
      meet_wait_done(write_entry, 2 * MeetLongPadIdle);
    end
    u_host.read(lbas[round], counts[round]);
    drain();
  end
  read_all(32);
  checkpoint(cfg.capacity);
endtask

// A write completes only once every read accepted before its program reported
// has completed, also a read of another LBA that was not forwarded to it
task automatic test_pr_write_waits_read();
  int unsigned by_die[int unsigned][$];
  mdn_ref_cmd write_entry;
  mdn_ref_cmd read_entry;
  mdn_tb_chan_event page_program;
  int read_die;
  new_world(small_capacity());
  chan_knobs.latency(20, 60, 3000, 3000);
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();
  lbas_by_die(16, by_die);

  // A full page of writes, on its die
  u_host.issue(HOST_WRITE, 40, 4, write_entry);
  page_program = null;
  for (int unsigned waited = 0; waited < 20_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  end
  if (page_program == null) begin
    report_error("tb: the page of LBAs 40 to 43 was never programmed");
    drain();
    return;
  end

  // A slow read of a unit on another die while that program runs
  read_die = -1;
  foreach (by_die[die]) begin
    if (die != page_program.die && read_die < 0) begin
      read_die = die;
    end
  end
  if (read_die < 0) begin
    report_error("tb: LBAs 0 to 15 sit on no other die than the program");
    drain();
    return;
  end
  chan_knobs.die_read_latency[read_die] = 9000;
  u_host.issue(HOST_READ, by_die[read_die][0], 1, read_entry);
  drain(60_000);
  chan_knobs.die_read_latency.delete();
  $display("tb: program on die %0d from cycle %0d to %0d, read of LBA %0d on die %0d from %0d to %0d, write done at %0d",
           page_program.die, page_program.issue_cycle, page_program.done_cycle,
           by_die[read_die][0], read_die, read_entry.accept_cycle, read_entry.complete_cycle,
           write_entry.complete_cycle);
  if (read_entry.accept_cycle >= page_program.done_cycle ||
      read_entry.complete_cycle <= page_program.done_cycle) begin
    pair_not_reached("the read was not in flight when the write's program reported");
  end else if (write_entry.complete_cycle < read_entry.complete_cycle) begin
    report_error($sformatf(
                 "tb: the write of LBAs 40 to 43 completed at cycle %0d, before the read of LBA %0d accepted at %0d completed at %0d",
                 write_entry.complete_cycle, by_die[read_die][0], read_entry.accept_cycle,
                 read_entry.complete_cycle));
  end
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// MAP_CLEAN written while a clean runs is ignored: no second clean runs after
// the first, so CLEAN_BUSY stays clear and CLEAN_DONE is not set again. A
// MAP_CLEAN written while a save runs runs beside it.
task automatic test_pr_clean_busy();
  logic [31:0] value;
  logic [31:0] busy_before;
  logic [31:0] busy_after;
  logic [31:0] unused;
  int unsigned save_beats;
  bit slverr;
  bit ok;
  new_world(small_capacity());
  bring_up();

  // One unit in each of 32 map lines, all dirty
  for (int unsigned line = 0; line < 32; line++) begin
    u_host.write(line * 8, 1);
  end
  u_host.flush();
  drain();
  dram_knobs.latency(4, 16, 3000, 4000);
  u_fw.write_reg(RegIntStatus, IntCleanDone | IntTableDone);

  // A clean, and a second one written while the first runs
  u_fw.write_reg(RegCommand, CommandMapClean);
  u_fw.read_reg(RegStatus, busy_before);
  u_fw.access(1'b1, RegCommand, CommandMapClean, unused, slverr);
  u_fw.read_reg(RegStatus, busy_after);
  $display("tb: cycle %0d, STATUS %08h before and %08h after the second MAP_CLEAN", mdn_tb_pkg::cycle,
           busy_before, busy_after);
  if (slverr) begin
    report_error("tb: MAP_CLEAN written while a clean runs was answered with pslverr");
  end
  if (!(busy_before & StatusCleanBusy) || !(busy_after & StatusCleanBusy)) begin
    pair_not_reached("the first clean was not running around the second MAP_CLEAN");
  end
  mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
  u_fw.read_reg(RegIntStatus, value);
  if (!(value & IntCleanDone)) begin
    report_error($sformatf("tb: INT_STATUS %08h after the clean, CLEAN_DONE clear", value));
  end
  u_fw.write_reg(RegIntStatus, IntCleanDone);

  // Nothing runs after it
  for (int unsigned poll = 0; poll < 100; poll++) begin
    repeat (60) step();
    u_fw.read_reg(RegStatus, value);
    if (value & StatusCleanBusy) begin
      report_error($sformatf("tb: cycle %0d, STATUS %08h shows a clean running after the first ended",
                             mdn_tb_pkg::cycle, value));
      break;
    end
  end
  u_fw.read_reg(RegIntStatus, value);
  if (value & IntCleanDone) begin
    report_error($sformatf("tb: INT_STATUS %08h, CLEAN_DONE set again by a clean written while one ran",
                           value));
  end
  dram_knobs.latency(4, 16, 2, 12);

  // A lone save gives the size of the image
  pair_table_writes = 0;
  u_fw.table_save();
  save_beats = pair_table_writes;
  u_fw.write_reg(RegIntStatus, IntCleanDone | IntTableDone);

  // A clean written while a save runs: both run, and each sets its own bit
  for (int unsigned line = 0; line < 32; line += 2) begin
    u_host.write(line * 8 + 1, 1);
  end
  u_host.flush();
  drain();
  pair_table_writes = 0;
  u_fw.write_reg(RegCommand, CommandTableSave);
  u_fw.read_reg(RegStatus, busy_before);
  u_fw.write_reg(RegCommand, CommandMapClean);
  u_fw.read_reg(RegStatus, busy_after);
  $display("tb: cycle %0d, STATUS %08h before and %08h after a MAP_CLEAN written during a save",
           mdn_tb_pkg::cycle, busy_before, busy_after);
  if (!(busy_before & StatusTableBusy)) begin
    pair_not_reached("the save was not running when MAP_CLEAN was written");
  end
  step();
  wait_table_idle("table save done");
  mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
  u_fw.read_reg(RegIntStatus, value);
  if ((value & (IntTableDone | IntCleanDone)) != (IntTableDone | IntCleanDone) ||
      pair_table_writes != save_beats) begin
    report_error($sformatf(
                 "tb: a clean written during a save left INT_STATUS %08h and %0d beats saved, expected TABLE_DONE, CLEAN_DONE and %0d beats",
                 value, pair_table_writes, save_beats));
  end
  read_all(256);
  checkpoint(cfg.capacity);
endtask

// CTRL.QUIESCE with a victim relocating: the victim is finished (relocated and
// its erase results taken) before STATUS.IDLE rises, and no new victim is
// picked, because no host write waits and no rebuild runs
task automatic test_pr_quiesce_victim();
  int unsigned keep[$];
  int pick;
  int unsigned picks_before;
  logic [31:0] status;
  longint unsigned start;
  longint unsigned quiesce_cycle;
  longint unsigned idle_cycle;
  bit ok;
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
  pick = pick_of(0, start);
  if (pick < 0 || gc_model.picks[pick].erase_done_cycle != 0) begin
    pair_not_reached("the victim was not relocating at the quiesce");
    return;
  end
  picks_before = gc_model.picks.size();
  quiesce_cycle = mdn_tb_pkg::cycle;
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;

  // The first read that finds IDLE
  idle_cycle = 0;
  while (idle_cycle == 0 && mdn_tb_pkg::cycle - quiesce_cycle < 300_000) begin
    u_fw.read_reg(RegStatus, status);
    if (status & StatusIdle) begin
      idle_cycle = mdn_tb_pkg::cycle;
    end
  end
  $display("tb: quiesce at cycle %0d, IDLE read at %0d, victim 0 erased at %0d, %0d picks before and %0d after",
           quiesce_cycle, idle_cycle, gc_model.picks[pick].erase_done_cycle, picks_before,
           gc_model.picks.size());
  if (idle_cycle == 0) begin
    report_error($sformatf("tb: STATUS.IDLE not set %0d cycles after CTRL.QUIESCE", 300_000));
    return;
  end
  if (gc_model.picks[pick].erase_done_cycle == 0 || gc_model.picks[pick].erase_done_cycle > idle_cycle) begin
    report_error("tb: STATUS.IDLE rose before the victim picked before the quiesce was erased");
  end
  if (gc_model.picks.size() != picks_before) begin
    report_error($sformatf("tb: %0d victims picked after the quiesce, with no write waiting",
                           gc_model.picks.size() - picks_before));
  end

  // The table saved at rest holds the victim free, erased once
  u_fw.map_clean();
  u_fw.table_save();
  expect_entry("saved after IDLE", 0, SB_FREE, 1, 0);
  ports_expect_none_relocating();
  bench_check.check_checkpoint(84);
endtask

// CTRL.ENABLE cleared while GC relocates a victim: the port closes, the victim
// is still relocated and erased, and setting ENABLE again opens the port
task automatic test_pr_disable_gc();
  int unsigned keep[$];
  mdn_ref_cmd waiting;
  int pick;
  longint unsigned start;
  longint unsigned ready_cycles;
  bit ok;
  gc_world(256, 0, 0);
  bring_up();
  for (int unsigned lba = 0; lba < 40; lba++) begin
    keep.push_back(lba * 2);
  end
  victim_with(keep);
  chan_knobs.latency(1500, 2500, 200, 400);
  start = mdn_tb_pkg::cycle;
  flag_by_read(0);
  wait_pick(0, start, 100_000, ok);
  drain();
  pick = pick_of(0, start);
  if (pick < 0 || gc_model.picks[pick].erase_done_cycle != 0) begin
    pair_not_reached("the victim was not relocating when ENABLE was cleared");
    return;
  end

  // Clear ENABLE and offer a read that must wait at the closed port
  u_fw.write_reg(RegCtrl, 32'h0);
  step();
  enable_allowed = 1'b0;
  waiting = null;
  // Copy the entry out of a local, because Verilator drops a task's output to a variable of
  // this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, 2, 2, entry);
      waiting = entry;
    end
  join_none
  ready_cycles = 0;
  ok = 1'b0;
  while (!ok && mdn_tb_pkg::cycle - start < 300_000) begin
    step();
    if (host_cmd_ready === 1'b1) begin
      ready_cycles++;
    end
    ok = gc_model.picks[pick].erase_done_cycle != 0;
  end
  $display("tb: cycle %0d, victim 0 %s with ENABLE clear, command port ready in %0d cycles",
           mdn_tb_pkg::cycle, ok ? "erased" : "not erased", ready_cycles);
  if (!ok) begin
    report_error("tb: the victim was not relocated and erased with CTRL.ENABLE clear");
  end
  if (ready_cycles != 0 || waiting != null) begin
    report_error("tb: the command port took a command with CTRL.ENABLE clear");
  end

  // ENABLE again opens the port
  enable_allowed = 1'b1;
  u_fw.enable();
  start = mdn_tb_pkg::cycle;
  while (waiting == null && mdn_tb_pkg::cycle - start < 5000) begin
    step();
  end
  if (waiting == null) begin
    report_error("tb: the read offered while disabled was not taken after ENABLE was set again");
  end
  drain();
  read_all(84);
  gc_checkpoint(84);
endtask

// CTRL.ENABLE cleared while the rebuild of a failed die runs: the rebuild goes
// on and completes with the port closed. Before that, TABLE_INIT and TABLE_LOAD
// written while enabled are refused and a MAP_CLEAN beside them runs.
task automatic test_pr_disable_rebuild();
  int unsigned die;
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  longint unsigned ready_cycles;
  bit ok;
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  repeat (200) step();
  read_rebuild(status, checkpoint_value, progress);
  if (!status[0]) begin
    pair_not_reached("the rebuild was not busy when ENABLE was cleared");
    return;
  end

  // Table commands written while enabled are refused and leave the rebuild alone
  table_write_refused(CommandTableLoad | CommandMapClean, "load and clean during a rebuild");
  table_write_refused(CommandTableInit, "init during a rebuild");
  step();
  mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
  u_fw.read_reg(RegStatus, value);
  if ((value & (StatusTableReady | StatusTableBusy)) != StatusTableReady) begin
    report_error($sformatf("tb: STATUS %08h after refused table writes during a rebuild", value));
  end
  u_fw.write_reg(RegCtrl, 32'h0);
  step();
  enable_allowed = 1'b0;
  fork
    begin
      ready_cycles = 0;
      while (!enable_allowed) begin
        step();
        if (host_cmd_ready === 1'b1) begin
          ready_cycles++;
        end
      end
    end
  join_none
  wait_rebuilds(1, rebuild_limit(), ok);
  read_rebuild(status, checkpoint_value, progress);
  $display("tb: cycle %0d, rebuild status %08h with ENABLE clear, port ready in %0d cycles",
           mdn_tb_pkg::cycle, status, ready_cycles);
  if (!ok) begin
    report_error("tb: the rebuild did not complete with CTRL.ENABLE clear");
  end
  if (ready_cycles != 0) begin
    report_error($sformatf("tb: command port ready in %0d cycles with CTRL.ENABLE clear",
                           ready_cycles));
  end
  enable_allowed = 1'b1;
  u_fw.enable();
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// DECLARE_FAILED of a die with reads queued on it and writes in flight: the
// queued reads are rebuilt from their stripes, programs that land on the die
// are placed again, and every command completes with its data
task automatic test_pr_declare_queued();
  int unsigned die;
  int unsigned on_die[$];
  mdn_ref_cmd reads[$];
  longint unsigned declared;
  int unsigned outstanding_reads;
  int unsigned outstanding_writes;
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  recon_model.lbas_on_die(die, rebuild_lbas(), on_die);
  if (on_die.size() < 8) begin
    report_error($sformatf("tb: only %0d LBAs on die %0d", on_die.size(), die));
    return;
  end

  // Reads pile up on the slow die while writes of other LBAs come in
  chan_knobs.die_read_latency[die] = 2000;
  for (int unsigned index = 0; index < 8; index++) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_READ, on_die[index], 1, entry);
    rebuild_commands.push_back(entry);
    reads.push_back(entry);
  end
  for (int unsigned lba = 200; lba < 248; lba += 4) begin
    rebuild_issue(HOST_WRITE, lba, 4);
  end
  repeat (1000) step();
  outstanding_reads = open_commands(reads);
  outstanding_writes = 0;
  foreach (rebuild_commands[index]) begin
    if (rebuild_commands[index].cmd.op == HOST_WRITE && !rebuild_commands[index].completed) begin
      outstanding_writes++;
    end
  end
  declared = mdn_tb_pkg::cycle;
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  $display("tb: cycle %0d, die %0d declared failed with %0d of its reads and %0d writes outstanding",
           declared, die, outstanding_reads, outstanding_writes);
  if (outstanding_reads < 2) begin
    pair_not_reached("fewer than two reads of the die were outstanding, so none was queued");
  end
  drain(200_000);
  chan_knobs.die_read_latency.delete();
  foreach (reads[index]) begin
    if (reads[index].unit_loc.exists(0) && reads[index].unit_loc[0] != LOC_OWN) begin
      report_error($sformatf("tb: %s completed with loc %0d, expected its data rebuilt (loc 0)",
                             reads[index].describe(), reads[index].unit_loc[0]));
    end
  end
  read_all(248);
  report_completion_bound("top_pr_declare_queued");
  rebuild_final_check(rebuild_lbas(), 1'b0);
endtask

// A degraded read of a superblock whose record write at open is still
// unanswered reads the record as written at open, so the sector is rebuilt
task automatic test_pr_record_open_late();
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  mdn_ref_cmd write_entry;
  mdn_ref_cmd read_entry;
  mdn_tb_chan_event page_program;
  longint unsigned answered;
  int unsigned met;
  new_world(small_capacity());
  pair_record_write.delete();
  pair_record_reads.delete();
  bring_up();
  dram_knobs.latency(2, 8, MeetLateWrite, MeetLateWrite);

  // Three full pages open superblock 0 and fill the first stripe
  u_host.issue(HOST_WRITE, 0, 4 * (GroupWidth - 1), write_entry);
  page_program = null;
  void'(model.expect_lba(1, seed));
  for (int unsigned waited = 0; waited < 20_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
    if (page_program != null && !page_program.done) begin
      page_program = null;
    end
  end
  if (page_program == null || flash.find_seed(seed, where) == 0) begin
    report_error("tb: the page of LBA 1 was never programmed");
    drain(100_000);
    return;
  end

  // Its sector cannot be corrected, so the read needs the stripe and the record. Wait a
  // little first, so that the map update of the page has surely been applied.
  repeat (200) step();
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  u_host.issue(HOST_READ, 1, 1, read_entry);
  $display("tb: cycle %0d, read of LBA 1 on die %0d block %0d page %0d accepted, record write of superblock %0d %s",
           read_entry.accept_cycle, where.die, where.block, where.page, where.block,
           meet_record_write_open(where.block, read_entry.accept_cycle) ? "unanswered" : "answered");
  if (!meet_record_write_open(where.block, read_entry.accept_cycle)) begin
    pair_not_reached("the record write at open was answered before the degraded read");
  end
  drain(100_000);
  flash.read_uncorr_at.delete();
  dram_knobs.latency(4, 16, 2, 12);

  // How the record read of the reconstruction met the write
  met = 0;
  foreach (pair_record_reads[index]) begin
    if (pair_record_reads[index].sb == where.block &&
        pair_record_reads[index].cycle >= read_entry.accept_cycle &&
        meet_record_write_open(where.block, pair_record_reads[index].cycle)) begin
      met++;
    end
  end
  answered = meet_record_write_done(where.block);
  $display("tb: read completed at cycle %0d, record write answered at %0d, %0d record reads while it was unanswered",
           read_entry.complete_cycle, answered, met);
  if (u_host.loc_count[LOC_UNCORR] != 0) begin
    report_error("tb: the read of LBA 1 completed uncorrectable, though its stripe can rebuild it");
  end
  if (!read_entry.unit_loc.exists(0) || read_entry.unit_loc[0] != LOC_OWN) begin
    pair_not_reached("the read was answered without a NAND read, so nothing was rebuilt");
  end
  u_host.flush();
  drain(100_000);
  read_all(16);
  checkpoint(cfg.capacity);
endtask

// A victim picked while the record write at its close is unanswered reads the
// record as written at close, so every valid sector is relocated. Only the
// last row is written with late responses, because the bench's stripe check
// reads the record at open from DRAM.
task automatic test_pr_record_close_late();
  int unsigned per_sb;
  int pick;
  longint unsigned start;
  longint unsigned closed;
  bit ok;
  gc_world(256, 0, 0);
  pair_record_write.delete();
  bring_up();
  per_sb = units_per_superblock();

  // Every row of superblock 0 but the last, and a flag on it
  start = mdn_tb_pkg::cycle;
  write_range(0, per_sb - 4 * (GroupWidth - 1));
  drain();
  flag_by_read(5);
  drain();

  // The last row closes it, with late write responses
  dram_knobs.latency(2, 8, MeetLateWrite, MeetLateWrite);
  write_range(per_sb - 4 * (GroupWidth - 1), 4 * (GroupWidth - 1));
  wait_pick(0, start, 400_000, ok);
  pick = pick_of(0, start);
  closed = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_SUMMARY &&
        chan_events[index].cmd.block == 0 && chan_events[index].done &&
        chan_events[index].done_cycle > closed) begin
      closed = chan_events[index].done_cycle;
    end
  end
  if (pick >= 0) begin
    $display("tb: summary row of superblock 0 programmed at cycle %0d, victim 0 picked at %0d, record write %s then, last record write answered at %0d",
             closed, gc_model.picks[pick].cycle,
             meet_record_write_open(0, gc_model.picks[pick].cycle) ? "unanswered" : "answered",
             meet_record_write_done(0));
    if (closed == 0 || !meet_late_record_write(0, closed)) begin
      pair_not_reached("no record write of superblock 0 at its close was answered late");
    end
  end
  drain(400_000);
  dram_knobs.latency(4, 16, 2, 12);
  wait_erased(0, start, 400_000, ok);
  read_all(per_sb);
  gc_checkpoint(per_sb);
endtask

// A die declared failed while a parity slot is held and parity programs to that
// die wait: the held stripe keeps its slot and its one error 11, and the
// stripes whose parity goes to the failed die free their slots without a
// hold and log nothing, and none of their parity programs is dispatched
task automatic test_pr_held_declare_logs();
  mdn_ref_layout layout;
  int unsigned data_die;
  int unsigned waiting;
  bit parity_seen[longint unsigned];
  bit data_seen[longint unsigned];
  longint unsigned declared;
  test_rb_parity_held();
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  data_die = layout.data_dies[0];
  declared = first_failure_cycle;

  // Stripes with data on NAND and no parity program at the declaration, whose parity die failed
  foreach (chan_events[index]) begin
    longint unsigned stripe;
    if (chan_events[index].issue_cycle >= declared || chan_events[index].cmd.op != CH_PROGRAM) begin
      continue;
    end
    stripe = (longint'(chan_events[index].cmd.block) << 32) |
        (longint'(chan_events[index].cmd.page) << 8) | longint'(chan_events[index].die / GroupWidth);
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
      parity_seen[stripe] = 1'b1;
    end else if (chan_events[index].kind inside {mdn_tb_chan_event::KIND_DATA,
                                                 mdn_tb_chan_event::KIND_GC_DATA}) begin
      data_seen[stripe] = 1'b1;
    end
  end
  waiting = 0;
  foreach (data_seen[stripe]) begin
    sb_record_t record;
    mdn_ref_layout stripe_layout;
    int unsigned block;
    int unsigned group;
    int parity_die;
    block = int'(stripe >> 32);
    group = int'(stripe[7:0]);
    if (parity_seen.exists(stripe)) begin
      continue;
    end
    record = bench_check.read_record(block);
    stripe_layout = new();
    stripe_layout.build(record.member, record.rotation);
    parity_die = stripe_layout.parity_of_group[group];
    if (parity_die == int'(data_die)) begin
      waiting++;
    end
  end
  u_fw.read_log();
  $display("tb: die %0d declared at cycle %0d with %0d stripes waiting for their parity on it; log holds %0d of error 11 and %0d of error 9",
           data_die, declared, waiting, u_fw.count_log(ERR_PARITY_FAIL),
           u_fw.count_log(ERR_UNPROTECTED));
  if (waiting == 0) begin
    pair_not_reached("no stripe waited for its parity program on the failed die");
  end
  if (u_fw.count_log(ERR_PARITY_FAIL) != 1) begin
    report_error($sformatf("tb: %0d entries of error 11, expected the one of the held stripe",
                           u_fw.count_log(ERR_PARITY_FAIL)));
  end
  if (u_fw.count_log(ERR_UNPROTECTED) != 0) begin
    report_error($sformatf("tb: %0d entries of error 9, expected none for stripes whose parity die failed",
                           u_fw.count_log(ERR_UNPROTECTED)));
  end
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].die == data_die && chan_events[index].issue_cycle > declared) begin
      report_error($sformatf("tb: parity program dispatched to failed die %0d: %s", data_die,
                             chan_events[index].describe()));
    end
  end
endtask

// A trim of units whose write is in the window or on the die: every read accepted
// after the trim returns unmapped, while the trim waits, once it has completed and
// while the write's program still runs
task automatic test_pr_trim_pending_program();
  mdn_ref_cmd write_entry;
  mdn_ref_cmd trim_entry;
  mdn_ref_cmd read_entry;
  mdn_tb_chan_event page_program;
  int unsigned met;
  new_world(small_capacity());
  chan_knobs.latency(20, 60, 4000, 4000);
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();
  met = 0;

  // A lone unit in the window and its trim, read at once and after the trim
  u_host.issue(HOST_WRITE, 40, 1, write_entry);
  u_host.issue(HOST_TRIM, 40, 1, trim_entry);
  u_host.read(40, 1);
  meet_wait_done(trim_entry, 20_000);
  page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  u_host.issue(HOST_READ, 40, 1, read_entry);
  if (page_program != null && !page_program.done) begin
    met++;
  end
  $display("tb: trim of LBA 40 done at cycle %0d, read at %0d, its write's program %s",
           trim_entry.complete_cycle, read_entry.accept_cycle,
           page_program == null ? "not issued" : page_program.done ? "reported" : "running");

  // The same once the write's program is on the die
  for (int unsigned waited = 0; waited < 20_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  end
  if (page_program != null && !page_program.done) begin
    u_host.read(40, 1);
    met++;
  end
  drain();
  u_host.read(40, 1);

  // A full page on the die, and a trim of one of its units
  u_host.issue(HOST_WRITE, 44, 4, write_entry);
  page_program = null;
  for (int unsigned waited = 0; waited < 20_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  end
  if (page_program == null) begin
    report_error("tb: the page of LBAs 44 to 47 was never programmed");
  end else begin
    repeat (500) step();
    u_host.issue(HOST_TRIM, 45, 1, trim_entry);
    u_host.read(44, 4);
    meet_wait_done(trim_entry, 20_000);
    u_host.issue(HOST_READ, 44, 4, read_entry);
    $display("tb: page of LBAs 44 to 47 programmed from cycle %0d to %0d, trim of 45 accepted at %0d and done at %0d, read at %0d",
             page_program.issue_cycle, page_program.done_cycle, trim_entry.accept_cycle,
             trim_entry.complete_cycle, read_entry.accept_cycle);
    if (!page_program.done || page_program.done_cycle > read_entry.accept_cycle) begin
      met++;
    end
  end
  drain();
  u_host.read(40, 8);
  drain();
  $display("tb: %0d reads after a trim met a running program of the trimmed unit", met);
  if (met == 0) begin
    pair_not_reached("no read after a trim met the running program of the trimmed write");
  end
  u_host.flush();
  drain();
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// Writes, trims and reads of a few LBAs with program times from 100 to 8,000
// cycles, so that pages of older writes report after those of newer ones
task automatic test_pr_overwrite_spread();
  int unsigned commands;
  int unsigned reordered;
  new_world(small_capacity());
  cfg.pad_idle = 16'd200;
  chan_knobs.latency(20, 400, 100, 8000);
  bring_up();
  if (!$value$plusargs("commands=%d", commands)) begin
    commands = 240;
  end
  for (int unsigned index = 0; index < commands; index++) begin
    int unsigned pick;
    int unsigned count;
    int unsigned lba;
    count = $urandom_range(4, 1);
    lba = $urandom_range(16 - count);
    pick = $urandom_range(99);
    if (pick < 45) begin
      u_host.write(lba, count);
    end else if (pick < 85) begin
      u_host.read(lba, count);
    end else if (pick < 97) begin
      u_host.trim(lba, count);
    end else begin
      u_host.flush();
    end
    if (index % 60 == 59) begin
      $display("tb: cycle %0d, %0d commands sent, %0d units forwarded, %0d answered by later writes",
               mdn_tb_pkg::cycle, index + 1, u_host.loc_count[LOC_WRITE], u_host.later_answers);
    end
  end
  drain(400_000);
  read_all(16);
  u_host.flush();
  drain();
  read_all(16);
  reordered = meet_reordered_programs();
  $display("tb: %0d pairs of writes of one LBA whose pages reported in the opposite order",
           reordered);
  if (reordered == 0) begin
    pair_not_reached("no older write of an LBA reported its program after a newer one");
  end
  checkpoint(cfg.capacity);
endtask

// Pairs of successive writes of one LBA whose data pages reported in the
// opposite order, from the NAND contents and the program reports
function automatic int unsigned meet_reordered_programs();
  longint unsigned done_of[logic [63:0]];
  int unsigned found;
  foreach (chan_events[index]) begin
    mdn_tb_nand_page page;
    if (chan_events[index].kind != mdn_tb_chan_event::KIND_DATA || !chan_events[index].done) begin
      continue;
    end
    page = flash.get_page(chan_events[index].die, chan_events[index].cmd.block,
                          chan_events[index].cmd.page);
    if (page == null) begin
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (page.sector[sector] != null && page.sector[sector].is_pattern) begin
        done_of[page.sector[sector].seed] = chan_events[index].done_cycle;
      end
    end
  end
  found = 0;
  foreach (model.history[lba]) begin
    for (int index = 0; index + 1 < model.history[lba].size(); index++) begin
      logic [63:0] older;
      logic [63:0] newer;
      older = model.history[lba][index].seed;
      newer = model.history[lba][index+1].seed;
      if (!model.history[lba][index].trimmed && !model.history[lba][index+1].trimmed &&
          done_of.exists(older) && done_of.exists(newer) && done_of[older] > done_of[newer]) begin
        found++;
      end
    end
  end
  return found;
endfunction

// Releases of handles that no loc 2 completion named, inside and outside the
// GC handle range, are each ignored and logged as error 14 with the handle
task automatic test_pr_stray_release();
  int unsigned strays[$];
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();
  strays = '{cfg.gc_handle_base + cfg.gc_handle_count - 1, cfg.gc_handle_base + cfg.gc_handle_count,
             host_handle_base + 5, 20'hFFFFF};
  foreach (strays[index]) begin
    u_host.releases.push_back(strays[index]);
    repeat (100) step();
  end
  if (u_host.releases.size() != 0) begin
    report_error($sformatf("tb: %0d stray releases were never taken", u_host.releases.size()));
  end
  u_fw.read_log();
  foreach (strays[index]) begin
    if (pair_log_count(ERR_GC_PINNED, strays[index]) != 1) begin
      report_error($sformatf("tb: %0d entries of error 14 for the stray release of handle %05h, expected 1",
                             pair_log_count(ERR_GC_PINNED, strays[index]), strays[index]));
    end
  end
  random_traffic(120, 32, 4, 80);
  drain();
  read_all(32);
  checkpoint(cfg.capacity);
endtask

// CLEAR_EXCLUSION written after the host stream has opened a superblock without
// the excluded die: that superblock keeps its mask, and the next open holds
// the die again. The checkpoint's mask check knows no clears, so the test
// reads every LBA back instead.
task automatic test_pr_late_clear();
  int unsigned die;
  int unsigned lba;
  int unsigned seen;
  int first_open;
  int next_open;
  logic [31:0] value;
  sb_record_t record;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  bring_up();
  die = data_die_of_first_superblock(1);
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;

  // The failure excludes the die, and the stream opens a superblock without it
  seen = meta_record_reads.size();
  write_range(0, 16);
  u_host.flush();
  drain();
  first_open = -1;
  lba = 16;
  while (first_open < 0 && lba < 120) begin
    write_range(lba, 8);
    lba += 8;
    drain();
    for (int unsigned index = seen; index < meta_record_reads.size(); index++) begin
      if (meta_record_reads[index].sb != 0 && first_open < 0) begin
        first_open = meta_record_reads[index].sb;
      end
    end
  end
  read_die_status(die, value);
  if (flash.program_failures != 1 || first_open < 0) begin
    pair_not_reached("the program failure did not lead to a new superblock");
    drain();
    return;
  end
  record = bench_check.read_record(first_open);
  $display("tb: die %0d failed a program, DIE_STATUS %08h, superblock %0d opened with members %h",
           die, value, first_open, record.member[NumDies-1:0]);
  if (!(value & DieStatusExcluded) || record.member[die]) begin
    pair_not_reached("the die was not left out of the superblock opened after its failure");
  end

  // A late clear lets the die back in from the next open on
  u_fw.write_reg(RegDieSelect, die);
  u_fw.write_reg(RegDieCommand, DieCommandClearExclusion);
  read_die_status(die, value);
  if (value & DieStatusExcluded) begin
    report_error($sformatf("tb: DIE_STATUS %08h of die %0d still excluded after CLEAR_EXCLUSION",
                           value, die));
  end
  seen = meta_record_reads.size();
  next_open = -1;
  while (next_open < 0 && lba < 240) begin
    write_range(lba, 8);
    lba += 8;
    for (int unsigned index = seen; index < meta_record_reads.size(); index++) begin
      if (meta_record_reads[index].sb != first_open && next_open < 0) begin
        next_open = meta_record_reads[index].sb;
      end
    end
  end
  drain();
  if (next_open < 0) begin
    report_error($sformatf("tb: no superblock opened after superblock %0d up to LBA %0d", first_open,
                           lba));
  end else begin
    repeat (200) step();
    record = bench_check.read_record(first_open);
    if (record.member[die]) begin
      report_error($sformatf("tb: superblock %0d took die %0d into its mask after its open",
                             first_open, die));
    end
    record = bench_check.read_record(next_open);
    $display("tb: superblock %0d opened after the clear with members %h", next_open,
             record.member[NumDies-1:0]);
    if (!record.member[die]) begin
      report_error($sformatf("tb: superblock %0d, opened after CLEAR_EXCLUSION, leaves die %0d out",
                             next_open, die));
    end
  end
  u_host.flush();
  drain();
  read_all(lba);
endtask

// TABLE_LOAD and TABLE_INIT written while a save runs with the block disabled
// are ignored: no image beat is read, TABLE_READY stays set, and no table
// command runs after the save
task automatic test_pr_table_busy_disabled();
  logic [31:0] value;
  logic [31:0] unused;
  int unsigned save_beats;
  bit slverr;
  bit ok;
  new_world(small_capacity());
  bring_up();
  write_range(0, 64);
  u_host.flush();
  drain();
  quiesce_and_save();
  bench_check.check_checkpoint(cfg.capacity);
  u_fw.write_reg(RegCtrl, 32'h0);
  quiesced = 1'b0;
  enable_allowed = 1'b0;

  // A lone save gives the size of the image
  pair_table_reads  = 0;
  pair_table_writes = 0;
  u_fw.table_save();
  save_beats = pair_table_writes;

  // A load and an init written while a save runs, which slow write responses keep long
  pair_table_reads  = 0;
  pair_table_writes = 0;
  dram_knobs.latency(4, 16, 3000, 4000);
  u_fw.write_reg(RegIntStatus, IntTableDone);
  u_fw.write_reg(RegCommand, CommandTableSave);
  u_fw.access(1'b1, RegCommand, CommandTableLoad, unused, slverr);
  if (slverr) begin
    report_error("tb: TABLE_LOAD written during a save with the block disabled was answered with pslverr");
  end
  u_fw.access(1'b1, RegCommand, CommandTableInit, unused, slverr);
  if (slverr) begin
    report_error("tb: TABLE_INIT written during a save with the block disabled was answered with pslverr");
  end
  u_fw.read_reg(RegStatus, value);
  if (!(value & StatusTableBusy)) begin
    pair_not_reached($sformatf("STATUS %08h shows no TABLE_BUSY after the load and init writes",
                               value));
  end
  if (!(value & StatusTableReady)) begin
    report_error($sformatf("tb: STATUS %08h lost TABLE_READY to a command written during a save",
                           value));
  end
  wait_table_idle("table save done");
  dram_knobs.latency(4, 16, 2, 12);

  // Nothing runs after the save
  for (int unsigned poll = 0; poll < 50; poll++) begin
    repeat (40) step();
    u_fw.read_reg(RegStatus, value);
    if ((value & StatusTableBusy) || !(value & StatusTableReady)) begin
      report_error($sformatf("tb: cycle %0d, STATUS %08h, a table command ran after the save",
                             mdn_tb_pkg::cycle, value));
      break;
    end
  end
  $display("tb: save with a load and an init written under it wrote %0d beats and read %0d, a lone save wrote %0d",
           pair_table_writes, pair_table_reads, save_beats);
  if (pair_table_reads != 0 || pair_table_writes != save_beats) begin
    report_error($sformatf("tb: %0d image beats read and %0d written, expected none read and %0d written",
                           pair_table_reads, pair_table_writes, save_beats));
  end

  // The drive goes on from its table
  enable_allowed = 1'b1;
  u_fw.enable();
  u_host.write(100, 8);
  read_all(64);
  u_host.flush();
  drain();
  read_all(112);
  checkpoint(cfg.capacity);
endtask

// One process for each test, after every other process of the bench
`define MDN_TB_MEET_TEST(NAME) \
  initial begin \
    wait (test_chosen); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`MDN_TB_MEET_TEST(pr_trim_pad)
`MDN_TB_MEET_TEST(pr_write_waits_read)
`MDN_TB_MEET_TEST(pr_clean_busy)
`MDN_TB_MEET_TEST(pr_quiesce_victim)
`MDN_TB_MEET_TEST(pr_disable_gc)
`MDN_TB_MEET_TEST(pr_disable_rebuild)
`MDN_TB_MEET_TEST(pr_declare_queued)
`MDN_TB_MEET_TEST(pr_record_open_late)
`MDN_TB_MEET_TEST(pr_record_close_late)
`MDN_TB_MEET_TEST(pr_held_declare_logs)
`MDN_TB_MEET_TEST(pr_trim_pending_program)
`MDN_TB_MEET_TEST(pr_overwrite_spread)
`MDN_TB_MEET_TEST(pr_stray_release)
`MDN_TB_MEET_TEST(pr_late_clear)
`MDN_TB_MEET_TEST(pr_table_busy_disabled)

`undef MDN_TB_MEET_TEST
