// Requests that meet on one address or resource, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Fail a test whose stimulus did not bring the two requests together
function automatic void pair_not_reached(string what);
  report_error($sformatf("tb: case not reached: %s", what));
endfunction

// LBAs whose data sits on each die, from the NAND model
function automatic void lbas_by_die(int unsigned lba_count, ref int unsigned by_die[int unsigned][$]);
  by_die.delete();
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [63:0] seed;
    mdn_tb_nand::location_t where;
    if (model.expect_lba(lba, seed) == 1 && flash.find_seed(seed, where) != 0) begin
      by_die[where.die].push_back(lba);
    end
  end
endfunction

// First program since a cycle that takes a sector from a handle, or null
function automatic mdn_tb_chan_event program_of_handle(int unsigned handle, longint unsigned since);
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op != CH_PROGRAM || chan_events[index].issue_cycle < since) begin
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (chan_events[index].cmd.handle[sector] == handle) begin
        return chan_events[index];
      end
    end
  end
  return null;
endfunction

// DRAM writes of L2P lines and superblock records, from address handshake
// to response
typedef struct {
  logic [AxiAddrW-1:0] addr;
  longint unsigned     start;
} pair_aw_t;

typedef struct {
  longint unsigned start;
  longint unsigned stop;
} pair_span_t;

pair_aw_t   pair_dram_aw   [int unsigned][$];
pair_span_t pair_line_write[longint unsigned][$];
pair_span_t pair_record_write[longint unsigned][$];
int unsigned pair_l2p_writes;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    pair_dram_aw.delete();
  end else begin
    if (dram_awvalid && dram_awready) begin
      pair_dram_aw[int'(dram_awid)].push_back('{addr: dram_awaddr, start: mdn_tb_pkg::cycle});
    end
    if (dram_bvalid && dram_bready && pair_dram_aw.exists(int'(dram_bid)) &&
        pair_dram_aw[int'(dram_bid)].size() != 0) begin
      pair_aw_t write;
      write = pair_dram_aw[int'(dram_bid)].pop_front();
      if (write.addr >= cfg.l2p_base && write.addr < cfg.l2p_base + 40'(cfg.capacity) * 4) begin
        pair_line_write[longint'(write.addr)].push_back('{start: write.start,
                                                          stop: mdn_tb_pkg::cycle});
        pair_l2p_writes++;
      end
      if (write.addr >= cfg.record_base &&
          write.addr < cfg.record_base + 40'(NumBlocks * SbRecordBytes)) begin
        pair_record_write[longint'(write.addr)].push_back('{start: write.start,
                                                            stop: mdn_tb_pkg::cycle});
      end
    end
  end
end

// A read and a trim of one LBA: the trim accepted after the read never
// changes what the read returns, and a trim and a write take effect in
// acceptance order
task automatic test_pr_read_trim();
  mdn_ref_cmd read_entry;
  mdn_ref_cmd trim_entry;
  new_world(small_capacity());
  chan_knobs.latency(1500, 1500, 100, 300);
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();

  // Trim units of a read that is still on NAND
  u_host.issue(HOST_READ, 0, 4, read_entry);
  u_host.issue(HOST_TRIM, 1, 2, trim_entry);
  u_host.read(0, 4);
  drain();
  $display("tb: read accepted at cycle %0d, trim at %0d, read done at %0d", read_entry.accept_cycle,
           trim_entry.accept_cycle, read_entry.complete_cycle);
  if (read_entry.complete_cycle <= trim_entry.accept_cycle) begin
    pair_not_reached("the read completed before the trim was accepted");
  end

  // Write, trim and read in the write window, then trim, write and read
  u_host.write(20, 4);
  u_host.trim(21, 2);
  u_host.read(20, 4);
  u_host.trim(8, 4);
  u_host.write(9, 2);
  u_host.read(8, 4);
  drain();

  // The same results once everything is on NAND
  u_host.flush();
  drain();
  read_all(32);
  checkpoint(cfg.capacity);
endtask

// Several reads of one LBA at once: on NAND, with an uncorrectable sector,
// in the write window and with its program pending. Each read returns the data.
task automatic test_pr_two_reads();
  mdn_ref_cmd entries[$];
  mdn_ref_cmd write_entry;
  mdn_tb_chan_event page_program;
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  longint unsigned last_accept;
  longint unsigned first_done;
  int unsigned forwarded_before;
  new_world(small_capacity());
  chan_knobs.latency(1200, 1200, 3000, 3000);
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();

  // Reads of one LBA on NAND, alone and in overlapping ranges
  for (int unsigned index = 0; index < 4; index++) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_READ, 5, 1, entry);
    entries.push_back(entry);
    u_host.issue(HOST_READ, 4, 4, entry);
    entries.push_back(entry);
    u_host.issue(HOST_READ, 2, 6, entry);
    entries.push_back(entry);
  end
  drain();
  last_accept = 0;
  first_done = '1;
  foreach (entries[index]) begin
    if (entries[index].accept_cycle > last_accept) begin
      last_accept = entries[index].accept_cycle;
    end
    if (entries[index].complete_cycle < first_done) begin
      first_done = entries[index].complete_cycle;
    end
  end
  if (first_done <= last_accept) begin
    pair_not_reached("a read of lba 5 completed before the last one was accepted");
  end

  // An uncorrectable sector read by several commands at once is rebuilt for each
  void'(model.expect_lba(9, seed));
  if (flash.find_seed(seed, where) == 0) begin
    report_error("tb: lba 9 is on no programmed page");
    return;
  end
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  for (int unsigned index = 0; index < 4; index++) begin
    u_host.read(9, 1);
    u_host.read(8, 4);
  end
  drain();
  flash.read_uncorr_at.delete();
  if (u_host.loc_count[LOC_UNCORR] != 0) begin
    report_error("tb: a read of lba 9 completed uncorrectable, though its stripe can rebuild it");
  end

  // Reads of one LBA in the write window
  forwarded_before = u_host.loc_count[LOC_WRITE];
  u_host.write(40, 1);
  u_host.read(40, 1);
  u_host.read(40, 1);

  // Reads of one page whose program is on the die
  u_host.issue(HOST_WRITE, 44, 4, write_entry);
  page_program = null;
  for (int unsigned waited = 0; waited < 20_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  end
  if (page_program == null) begin
    report_error("tb: the write of lba 44 to 47 was never programmed");
  end
  for (int unsigned index = 0; index < 3; index++) begin
    u_host.read(44, 4);
  end
  drain();
  $display("tb: %0d units forwarded to a write handle", u_host.loc_count[LOC_WRITE] -
           forwarded_before);
  if (page_program != null && page_program.done_cycle <= u_host.last_accept_cycle) begin
    pair_not_reached("the program of lba 44 to 47 reported before the reads were accepted");
  end
  u_host.flush();
  drain();
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// Configuration registers written while traffic runs are refused and keep
// their value; clearing CTRL.ENABLE closes the port while accepted commands
// complete
task automatic test_pr_config_live();
  logic [11:0] config_regs[$];
  bit stop;
  int unsigned refused;
  int unsigned accepted_before;
  longint unsigned ready_cycles;
  bit batch_done;
  logic [31:0] value;
  config_regs = '{RegCapacity, RegL2pBaseLo, RegL2pBaseHi, RegRecordBaseLo, RegRecordBaseHi,
                  RegStagingBaseLo, RegStagingBaseHi, RegTableBaseLo, RegTableBaseHi,
                  RegBufferBaseLo, RegBufferBaseHi, RegParityHandle, RegPadHandle,
                  RegSummaryHandle, RegGcHandle, RegGcHandleCount, RegReconHandle, RegPadIdle,
                  RegReadBurst, RegFailThreshold, RegGcThreshold, RegWlThreshold, RegGcStart,
                  RegWlRatio};
  new_world(small_capacity());
  chan_knobs.latency(100, 400, 400, 1200);
  bring_up();
  u_host.write(0, 32);
  u_host.flush();
  drain();

  // Write every configuration register while commands run
  stop = 1'b0;
  refused = 0;
  fork
    begin
      random_traffic(160, 64, 4, 120);
      stop = 1'b1;
    end
    begin
      foreach (config_regs[index]) begin
        logic [31:0] old_value;
        logic [31:0] new_value;
        logic [31:0] unused;
        bit slverr;
        u_fw.read_reg(config_regs[index], old_value);
        u_fw.access(1'b1, config_regs[index], ~old_value, unused, slverr);
        u_fw.read_reg(config_regs[index], new_value);
        if (!slverr) begin
          report_error($sformatf("tb: write to %03h while enabled was not answered with pslverr",
                                 config_regs[index]));
        end
        if (new_value != old_value) begin
          report_error($sformatf("tb: register %03h changed from %08h to %08h while enabled",
                                 config_regs[index], old_value, new_value));
        end
        if (slverr && new_value == old_value) begin
          refused++;
        end
        repeat ($urandom_range(60, 10)) step();
      end
      $display("tb: cycle %0d, %0d of %0d configuration writes refused, %0d commands in flight",
               mdn_tb_pkg::cycle, refused, config_regs.size(), u_host.outstanding());
      if (u_host.outstanding() == 0 && !stop) begin
        pair_not_reached("no command was in flight during the configuration writes");
      end
    end
  join
  drain();

  // Clear ENABLE with commands in flight, and set it again
  batch_done = 1'b0;
  accepted_before = u_host.sent;
  fork
    begin
      for (int unsigned index = 0; index < 40; index++) begin
        if (index % 3 == 0) begin
          u_host.write($urandom_range(60), $urandom_range(4, 1));
        end else begin
          u_host.read($urandom_range(60), $urandom_range(4, 1));
        end
      end
      batch_done = 1'b1;
    end
  join_none
  while (u_host.sent < accepted_before + 12) begin
    step();
  end
  u_fw.write_reg(RegCtrl, 32'h0);
  step();
  $display("tb: cycle %0d, ENABLE cleared with %0d commands in flight", mdn_tb_pkg::cycle,
           u_host.outstanding());
  if (u_host.outstanding() == 0) begin
    pair_not_reached("no command in flight when ENABLE was cleared");
  end
  u_fw.read_reg(RegStatus, value);
  if (value & StatusEnabled) begin
    report_error($sformatf("tb: STATUS %08h shows ENABLED after CTRL.ENABLE was cleared", value));
  end

  // Accepted commands complete while the port stays closed
  ready_cycles = 0;
  for (int unsigned waited = 0; waited < 100_000 && u_host.outstanding() != 0; waited++) begin
    step();
    if (host_cmd_ready === 1'b1) begin
      ready_cycles++;
    end
  end
  if (u_host.outstanding() != 0) begin
    report_error($sformatf("tb: %0d accepted commands did not complete after ENABLE was cleared",
                           u_host.outstanding()));
    u_host.report_stuck();
  end
  if (ready_cycles != 0) begin
    report_error($sformatf("tb: command port ready in %0d cycles with ENABLE clear", ready_cycles));
  end
  if (batch_done) begin
    pair_not_reached("every command of the batch was accepted before ENABLE was cleared");
  end
  u_fw.enable();
  while (!batch_done) begin
    step();
  end
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// Beats that one table command moves to or from the table image in DRAM
int unsigned pair_table_reads;
int unsigned pair_table_writes;

always @(posedge clk) begin
  if (rst_n && dram_arvalid && dram_arready && dram_araddr >= cfg.table_base &&
      dram_araddr < cfg.table_base + 40'h100_0000) begin
    pair_table_reads += dram_arlen + 1;
  end
  if (rst_n && dram_awvalid && dram_awready && dram_awaddr >= cfg.table_base &&
      dram_awaddr < cfg.table_base + 40'h100_0000) begin
    pair_table_writes += dram_awlen + 1;
  end
end

task automatic wait_table_idle(string what);
  bit ok;
  mdn_tb_fw_pkg::fw_api.wait_status(StatusTableBusy, '0, what, ok);
endtask

// Write a table command that the block must refuse with pslverr, because it runs on its table
task automatic table_write_refused(logic [31:0] command, string what);
  logic [31:0] unused;
  bit slverr;
  u_fw.access(1'b1, RegCommand, command, unused, slverr);
  if (!slverr) begin
    report_error($sformatf("tb: COMMAND write of %08h (%s) while enabled was not refused",
                           command, what));
  end
endtask

// Register commands against each other: table commands while one runs,
// several table bits in one write, a clean beside a save, and a save and a
// clean while traffic runs
task automatic test_pr_table_commands();
  logic [31:0] value;
  int unsigned save_beats;
  int unsigned load_beats;
  bit stop;
  bit ok;
  new_world(small_capacity());
  dram_knobs.latency(4, 16, 600, 900);
  bring_up();
  u_host.write(0, 32);
  u_host.flush();
  drain();

  // A lone save gives the size of the image
  pair_table_reads  = 0;
  pair_table_writes = 0;
  u_fw.table_save();
  save_beats = pair_table_writes;
  $display("tb: a lone table save wrote %0d beats and read %0d", save_beats, pair_table_reads);
  if (save_beats == 0) begin
    report_error("tb: the table save wrote nothing");
  end

  // Table commands written while a save runs are ignored
  pair_table_reads  = 0;
  pair_table_writes = 0;
  u_fw.write_reg(RegIntStatus, IntTableDone | IntCleanDone);
  u_fw.write_reg(RegCommand, CommandTableSave);
  u_fw.read_reg(RegStatus, value);
  if (!(value & StatusTableBusy)) begin
    pair_not_reached($sformatf("STATUS %08h shows no TABLE_BUSY right after a save", value));
  end
  u_fw.write_reg(RegCommand, CommandTableSave);
  table_write_refused(CommandTableLoad, "a load during a save");
  table_write_refused(CommandTableInit, "an init during a save");
  u_fw.read_reg(RegStatus, value);
  if (!(value & StatusTableReady)) begin
    report_error($sformatf("tb: STATUS %08h lost TABLE_READY to a command written during a save",
                           value));
  end
  wait_table_idle("table save done");
  u_fw.read_reg(RegStatus, value);
  if (pair_table_writes != save_beats || pair_table_reads != 0 || !(value & StatusTableReady)) begin
    report_error($sformatf(
                 "tb: save with three commands written under it wrote %0d beats and read %0d, STATUS %08h; expected %0d, 0 and TABLE_READY",
                 pair_table_writes, pair_table_reads, value, save_beats));
  end

  // A clean in the same write as a save runs beside it
  pair_table_writes = 0;
  u_fw.write_reg(RegIntStatus, IntTableDone | IntCleanDone);
  u_fw.write_reg(RegCommand, CommandTableSave | CommandMapClean);
  step();
  wait_table_idle("table save done");
  mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
  u_fw.read_reg(RegIntStatus, value);
  if ((value & (IntTableDone | IntCleanDone)) != (IntTableDone | IntCleanDone) ||
      pair_table_writes != save_beats) begin
    report_error($sformatf(
                 "tb: after a save and a clean in one write INT_STATUS %08h and %0d beats saved",
                 value, pair_table_writes));
  end
  u_fw.write_reg(RegIntStatus, IntTableDone | IntCleanDone);

  // A save and a clean while traffic runs leave the traffic alone
  stop = 1'b0;
  fork
    begin
      random_traffic(200, 64, 4, 150);
      stop = 1'b1;
    end
    begin
      repeat (2000) step();
      $display("tb: cycle %0d, save and clean with %0d commands in flight", mdn_tb_pkg::cycle,
               u_host.outstanding());
      if (u_host.outstanding() == 0) begin
        pair_not_reached("no command in flight at the save");
      end
      u_fw.write_reg(RegCommand, CommandTableSave);
      step();
      wait_table_idle("table save done");
      u_fw.write_reg(RegCommand, CommandMapClean);
      step();
      mdn_tb_fw_pkg::fw_api.wait_status(StatusCleanBusy, '0, "map clean done", ok);
    end
  join
  drain();
  read_all(64);

  // Several table bits in one write run the lowest alone: load before save
  quiesce_and_save();
  bench_check.check_checkpoint(cfg.capacity);
  u_fw.write_reg(RegCtrl, 32'h0);
  quiesced = 1'b0;
  pair_table_reads  = 0;
  pair_table_writes = 0;
  u_fw.write_reg(RegCommand, CommandTableLoad | CommandTableSave);
  step();
  wait_table_idle("table load done");
  mdn_tb_fw_pkg::fw_api.wait_status(StatusTableReady, StatusTableReady, "TABLE_READY", ok);
  load_beats = pair_table_reads;
  $display("tb: load and save in one write read %0d beats and wrote %0d", load_beats,
           pair_table_writes);
  if (load_beats != save_beats || pair_table_writes != 0) begin
    report_error($sformatf(
                 "tb: load and save in one write read %0d beats and wrote %0d, expected a load of %0d beats alone",
                 load_beats, pair_table_writes, save_beats));
  end
  u_fw.enable();
  u_host.write(100, 8);
  read_all(64);
  u_host.flush();
  drain();
  read_all(112);
  checkpoint(cfg.capacity);
endtask

// Register commands against a running rebuild: a checkpoint write is
// ignored, a second declaration of the same die changes nothing, and
// quiesce lets STATUS.IDLE rise with the rebuild still busy
task automatic test_pr_rebuild_registers();
  int unsigned die;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  logic [31:0] value;
  int unsigned jobs_before;
  bit ok;
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);

  // A checkpoint write while busy must not move the walk
  read_rebuild(status, checkpoint_value, progress);
  if (!status[0]) begin
    pair_not_reached("the rebuild was not busy after the declaration");
  end
  u_fw.write_reg(RegRebuildCheckpoint, NumBlocks - 1);
  u_fw.read_reg(RegRebuildCheckpoint, value);
  u_fw.read_reg(RegRebuildProgress, progress);
  $display("tb: checkpoint reads %0d after a write of %0d while busy, walk at %0d", value,
           NumBlocks - 1, progress);
  if (value > progress) begin
    report_error($sformatf("tb: checkpoint %0d is past the walk at %0d after a write while busy",
                           value, progress));
  end

  // The same die declared again
  u_fw.write_reg(RegDieSelect, die);
  u_fw.write_reg(RegDieCommand, DieCommandDeclareFailed);
  repeat (20) step();
  read_rebuild(status, checkpoint_value, progress);
  u_fw.read_reg(RegIntStatus, value);
  if (status[18:16] != 0 || (value & IntSecondFailure)) begin
    report_error($sformatf(
                 "tb: a second declaration of die %0d queued it: REBUILD_STATUS %08h, INT_STATUS %08h",
                 die, status, value));
  end

  // Quiesce in mid-rebuild
  u_fw.quiesce();
  quiesced = 1'b1;
  read_rebuild(status, checkpoint_value, progress);
  $display("tb: cycle %0d, IDLE with rebuild status %08h checkpoint %0d walk %0d",
           mdn_tb_pkg::cycle, status, checkpoint_value, progress);
  if (!status[0]) begin
    pair_not_reached("the rebuild ended before the quiesce");
  end
  jobs_before = rebuild_record_reads.size();
  repeat (NumBlocks > 8 ? 20_000 : 5000) step();
  read_rebuild(status, value, progress);
  if (rebuild_record_reads.size() != jobs_before || value != checkpoint_value || !status[0]) begin
    report_error($sformatf(
                 "tb: while quiesced the rebuild went on: %0d job records read, checkpoint %0d to %0d, status %08h",
                 rebuild_record_reads.size() - jobs_before, checkpoint_value, value, status));
  end

  // Clear quiesce and let it finish
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  wait_rebuilds(1, rebuild_limit(), ok);
  read_rebuild(status, checkpoint_value, progress);
  if (ok && status[31:24] != 1) begin
    report_error($sformatf("tb: REBUILD_STATUS %08h counts %0d rebuilds for one failed die", status,
                           status[31:24]));
  end
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// The completion port stalled while commands arrive: nothing is lost,
// repeated or reordered against the write rule once it opens again
task automatic test_pr_completion_stall();
  bit stop;
  int unsigned sent_before;
  int unsigned completed_before;
  longint unsigned valid_cycles;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 64);
  u_host.flush();
  drain();

  u_host.cpl_ready_pct = 0;
  repeat (4) step();
  sent_before = u_host.sent;
  completed_before = u_host.completed;
  stop = 1'b0;
  fork
    begin
      for (int unsigned index = 0; index < 200; index++) begin
        int unsigned pick;
        int unsigned count;
        int unsigned lba;
        count = $urandom_range(4, 1);
        lba = $urandom_range(64 - count);
        pick = $urandom_range(99);
        if (pick < 50) begin
          u_host.read(lba, count);
        end else if (pick < 85) begin
          u_host.write(lba, count);
        end else if (pick < 97) begin
          u_host.trim(lba, count);
        end else begin
          u_host.flush();
        end
      end
      stop = 1'b1;
    end
    begin
      valid_cycles = 0;
      repeat (NumBlocks > 8 ? 40_000 : 20_000) begin
        step();
        if (host_cpl_valid === 1'b1) begin
          valid_cycles++;
        end
      end
      $display("tb: cycle %0d, %0d commands accepted with the completion port stalled, %0d cycles of valid",
               mdn_tb_pkg::cycle, u_host.sent - sent_before, valid_cycles);
      if (u_host.completed != completed_before) begin
        report_error("tb: completions were taken while the port was stalled");
      end
      if (valid_cycles == 0) begin
        pair_not_reached("no completion waited at the stalled port");
      end
      u_host.cpl_ready_pct = 100;
    end
  join
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// L2P line write-backs answered slowly while reads of the same lines miss:
// a miss fill must never return a line older than its write-back
task automatic test_pr_l2p_writeback();
  int unsigned lines;
  int unsigned order[$];
  int unsigned met;
  new_world(NumBlocks > 8 ? 16384 : 4096);
  dram_knobs.latency(2, 8, 1500, 3000);
  pair_line_write.delete();
  pair_l2p_writes = 0;
  bring_up();
  lines = NumBlocks > 8 ? 1200 : 160;

  // One unit in each line, more lines than the map cache holds
  for (int unsigned line = 0; line < lines; line++) begin
    u_host.write(line * 8, 1);
    order.push_back(line);
  end
  u_host.flush();
  drain(400_000);

  // Read them back in another order, then overwrite, trim and read again
  order.shuffle();
  foreach (order[index]) begin
    u_host.read(order[index] * 8, 1);
  end
  drain(400_000);
  order.shuffle();
  foreach (order[index]) begin
    if (index % 4 == 0) begin
      u_host.trim(order[index] * 8, 1);
    end else if (index % 4 == 1) begin
      u_host.write(order[index] * 8, 1);
    end
    u_host.read(order[(index+lines/2)%lines] * 8, 1);

    // Read the first LBA of a line whose write-back is still unanswered
    if (index % 8 == 7) begin
      int pending_lba;
      pending_lba = -1;
      foreach (pair_dram_aw[id]) begin
        foreach (pair_dram_aw[id][position]) begin
          if (pair_dram_aw[id][position].addr >= cfg.l2p_base &&
              pair_dram_aw[id][position].addr < cfg.l2p_base + 40'(cfg.capacity) * 4) begin
            pending_lba = int'((pair_dram_aw[id][position].addr - cfg.l2p_base) >> 2);
          end
        end
      end
      if (pending_lba >= 0) begin
        u_host.read(pending_lba, 1);
      end
    end
  end
  u_host.flush();
  drain(400_000);
  foreach (order[index]) begin
    u_host.read(order[index] * 8, 1);
  end
  drain(400_000);

  // Reads accepted while a write-back of their line was unanswered
  met = 0;
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    longint unsigned line_addr;
    entry = model.commands[index];
    if (entry.rejected || entry.cmd.op != HOST_READ) begin
      continue;
    end
    line_addr = longint'(cfg.l2p_base) + ((longint'(entry.cmd.lba) * 4) & ~longint'(31));
    if (!pair_line_write.exists(line_addr)) begin
      continue;
    end
    foreach (pair_line_write[line_addr][position]) begin
      if (pair_line_write[line_addr][position].start <= entry.accept_cycle &&
          pair_line_write[line_addr][position].stop >= entry.accept_cycle) begin
        met++;
        break;
      end
    end
  end
  $display("tb: %0d L2P line write-backs answered, %0d reads accepted while their line's write-back was unanswered",
           pair_l2p_writes, met);
  if (met == 0) begin
    pair_not_reached("no read met a write-back of its line");
  end
  checkpoint(cfg.capacity);
endtask

// Reads and a program on one die: a waiting program goes after at most
// READ_BURST reads, and the die never has two commands outstanding
task automatic test_pr_read_burst();
  int unsigned by_die[int unsigned][$];
  mdn_ref_cmd write_entry;
  mdn_tb_chan_event page_program;
  longint unsigned queued_by;
  int unsigned reads_ahead;
  int unsigned reads_behind;
  new_world(small_capacity());
  cfg.read_burst = 8'd2;
  cfg.pad_idle = 16'd16384;
  chan_knobs.latency(1500, 1500, 200, 400);
  bring_up();
  u_host.write(0, 48);
  u_host.flush();
  drain();
  lbas_by_die(48, by_die);

  // Keep every data die busy with reads
  foreach (by_die[die]) begin
    $display("tb: die %0d holds %0d of the LBAs", die, by_die[die].size());
  end
  for (int unsigned round = 0; round < 30; round++) begin
    foreach (by_die[die]) begin
      u_host.read(by_die[die][$urandom_range(by_die[die].size() - 1)], 1);
    end
  end
  repeat (3000) step();

  // One page of writes lands on one of them
  u_host.issue(HOST_WRITE, 200, 4, write_entry);
  page_program = null;
  for (int unsigned waited = 0; waited < 200_000 && page_program == null; waited++) begin
    step();
    page_program = program_of_handle(write_entry.cmd.handle, write_entry.accept_cycle);
  end
  if (page_program == null) begin
    report_error("tb: the page of lba 200 to 203 was never programmed");
    drain();
    return;
  end

  // Reads on that die from a margin after the write to its program, and after it
  repeat (6000) step();
  queued_by = write_entry.accept_cycle + 300;
  reads_ahead = 0;
  reads_behind = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].die != page_program.die || chan_events[index].cmd.op != CH_READ) begin
      continue;
    end
    if (chan_events[index].issue_cycle > queued_by &&
        chan_events[index].issue_cycle < page_program.issue_cycle) begin
      reads_ahead++;
    end
    if (chan_events[index].issue_cycle > page_program.issue_cycle) begin
      reads_behind++;
    end
  end
  $display("tb: program on die %0d at cycle %0d after %0d reads there since cycle %0d; %0d reads after it",
           page_program.die, page_program.issue_cycle, reads_ahead, queued_by, reads_behind);
  if (reads_ahead > cfg.read_burst) begin
    report_error($sformatf("tb: %0d reads went ahead of a waiting program on die %0d, READ_BURST %0d",
                           reads_ahead, page_program.die, cfg.read_burst));
  end
  if (reads_behind == 0) begin
    pair_not_reached("no read was still waiting on the die when the program went");
  end
  drain();
  u_host.flush();
  drain();
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// Interrupt cause and clearing write in one cycle. The error log entry of a
// rejected command sets INT_STATUS.ERROR_LOGGED; a clearing write that lands
// in the same cycle must leave the bit set.
longint unsigned pair_fire_cycle;
longint unsigned pair_clear_cycle;
longint unsigned pair_irq_rise;
longint unsigned pair_irq_fall;
bit pair_irq_last;

always @(posedge clk) begin
  if (host_cmd_valid && host_cmd_ready && rst_n) begin
    pair_fire_cycle = mdn_tb_pkg::cycle;
  end
  if (apb_psel && apb_penable && apb_pready && apb_pwrite && rst_n &&
      (apb_paddr == RegIntStatus || apb_paddr == RegErrLogPop)) begin
    pair_clear_cycle = mdn_tb_pkg::cycle;
  end
  if (irq === 1'b1 && !pair_irq_last) begin
    pair_irq_rise = mdn_tb_pkg::cycle;
  end
  if (irq !== 1'b1 && pair_irq_last) begin
    pair_irq_fall = mdn_tb_pkg::cycle;
  end
  pair_irq_last = irq === 1'b1;
end

// Send a command that is rejected as a bad op; the clearing write starts
// a given number of cycles after the cycle before its handshake, or never
task automatic pair_rejected_with_clear(int clear_delay, logic [11:0] clear_addr = RegIntStatus,
                                        logic [31:0] clear_data = IntErrorLogged);
  mdn_ref_cmd entry;
  fork
    u_host.issue(host_op_e'(3'd5), 0, 1, entry, -1, 20'h0_2000);
    begin
      if (clear_delay >= 0) begin
        // Ready depends on the offered command, so look once the command is on the port
        wait (host_cmd_valid === 1'b1);
        #1;
        while (host_cmd_ready !== 1'b1) begin
          @(posedge clk);
          #1;
        end
        repeat (clear_delay) step();
        u_fw.write_reg(clear_addr, clear_data);
      end
    end
  join
  repeat (40) step();
endtask

task automatic test_pr_irq_same_cycle();
  logic [31:0] value;
  longint signed raise_latency;
  longint signed clear_latency;
  longint unsigned last_rise;
  int unsigned same_cycle;
  int unsigned trials;
  new_world(small_capacity());
  bring_up();
  u_fw.write_reg(RegIntStatus, 32'h7F);
  u_fw.write_reg(RegIntEnable, IntErrorLogged);
  repeat (10) step();

  // Cycles from the handshake to the interrupt, and from a clearing write to its fall
  last_rise = pair_irq_rise;
  pair_rejected_with_clear(-1);
  raise_latency = longint'(pair_irq_rise) - longint'(pair_fire_cycle);
  if (pair_irq_rise == last_rise || irq !== 1'b1) begin
    report_error("tb: a rejected command did not raise the interrupt");
    return;
  end
  u_fw.write_reg(RegIntStatus, IntErrorLogged);
  repeat (10) step();
  clear_latency = longint'(pair_irq_fall) - longint'(pair_clear_cycle);
  $display("tb: interrupt %0d cycles after the command handshake, low %0d cycles after the clear",
           raise_latency, clear_latency);
  u_fw.read_log();

  // Sweep the clearing write across the cycle in which the cause arrives
  same_cycle = 0;
  trials = 0;
  for (int unsigned round = 0; round < 2; round++) begin
    for (int delay = 0; delay < 12; delay++) begin
      longint signed set_cycle;
      bit expected;
      last_rise = pair_irq_rise;
      pair_rejected_with_clear(delay);
      trials++;
      set_cycle = longint'(pair_fire_cycle) + raise_latency - clear_latency;
      expected = longint'(pair_clear_cycle) <= set_cycle;
      if (longint'(pair_clear_cycle) == set_cycle) begin
        same_cycle++;
      end
      u_fw.read_reg(RegIntStatus, value);
      if (value[0] != expected) begin
        report_error($sformatf(
                     "tb: cause due in cycle %0d, clear in cycle %0d: ERROR_LOGGED reads %0d, expected %0d",
                     set_cycle, pair_clear_cycle, value[0], expected));
      end
      if (pair_irq_rise == last_rise && !(irq === 1'b1)) begin
        report_error($sformatf("tb: cause due in cycle %0d, clear in cycle %0d: interrupt never rose",
                               set_cycle, pair_clear_cycle));
      end
      u_fw.write_reg(RegIntStatus, IntErrorLogged);
      u_fw.read_log();
      repeat (10) step();
    end
  end
  $display("tb: %0d trials, %0d with the clear in the cycle of the cause", trials, same_cycle);
  if (same_cycle == 0) begin
    pair_not_reached("no clearing write landed in the cycle of its cause");
  end
  drain();
endtask

// Reset in mid-traffic, then in the first cycle after it an APB access and
// a release that no loc 2 completion named
int unsigned pair_rel_ready_early;
int unsigned pair_cycles_after_reset;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    pair_cycles_after_reset = 0;
  end else begin
    pair_cycles_after_reset++;
    if (pair_cycles_after_reset <= 2 && host_rel_ready === 1'b1) begin
      pair_rel_ready_early++;
    end
  end
end

function automatic int unsigned pair_log_count(logic [4:0] code, logic [31:0] info);
  int unsigned found;
  found = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].code == code && u_fw.log_entries[index].info == info) begin
      found++;
    end
  end
  return found;
endfunction

task automatic test_pr_reset_first_cycle();
  bit stop;
  logic [31:0] value;
  int unsigned stray;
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
      if (u_host.outstanding() == 0) begin
        pair_not_reached("no command in flight at the reset");
      end
      u_host.abort();
      reset_dut(20);
    end
  join
  u_host.resume();
  new_world(small_capacity());

  // Both accesses start in the first cycle after the reset
  stray = cfg.gc_handle_base + 3;
  pair_rel_ready_early = 0;
  u_host.releases.push_back(stray);
  u_fw.write_reg(RegCapacity, 32'h77);
  u_fw.read_reg(RegCapacity, value);
  expect_reg("CAPACITY written in the first cycle after a reset in traffic", value, 32'h77);
  if (pair_rel_ready_early != 0) begin
    report_error("tb: the release port was ready in the first cycles after reset");
  end
  repeat (50) step();
  if (u_host.releases.size() != 0) begin
    report_error("tb: the release sent after reset was never taken");
  end

  // The stray release is logged with its handle and changes nothing
  start_drive();
  u_fw.read_log();
  if (pair_log_count(ERR_GC_PINNED, stray) != 1) begin
    report_error($sformatf(
                 "tb: %0d error-log entries of code 14 for handle %05h, released in the first cycle after reset, expected 1",
                 pair_log_count(ERR_GC_PINNED, stray), stray));
  end

  // The same once the block is configured and enabled
  u_host.releases.push_back(stray + 1);
  repeat (200) step();
  u_fw.read_log();
  if (pair_log_count(ERR_GC_PINNED, stray + 1) != 1) begin
    report_error($sformatf(
                 "tb: %0d error-log entries of code 14 for handle %05h, released while enabled, expected 1",
                 pair_log_count(ERR_GC_PINNED, stray + 1), stray + 1));
  end
  random_traffic(200, 64, 4, 150);
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// Degraded reads of a failed die's LBAs while the rebuild relocates them:
// each read returns its data, and reads sent as a relocated page is
// programmed find its GC handle
task automatic test_pr_degraded_relocation();
  int unsigned die;
  int unsigned on_die[$];
  int unsigned forwards_before;
  int unsigned reads;
  bit stop;
  bit ok;
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  recon_model.lbas_on_die(die, rebuild_lbas(), on_die);
  chan_knobs.latency(200, 400, 3000, 4000);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  forwards_before = u_host.gc_forwards;
  reads = 0;
  stop = 1'b0;
  fork
    begin
      longint unsigned seen_events;
      seen_events = chan_events.size();
      while (!stop) begin
        int unsigned relocated[$];

        // Read the LBAs of each relocated page as soon as its program is issued
        while (seen_events < chan_events.size()) begin
          mdn_tb_chan_event event_entry;
          event_entry = chan_events[seen_events];
          seen_events++;
          if (event_entry.kind != mdn_tb_chan_event::KIND_GC_DATA || event_entry.done) begin
            continue;
          end
          for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
            mdn_tb_unit_data unit;
            unit = buffer.get_unit(event_entry.cmd.handle[sector]);
            if (unit != null && unit.is_pattern && model.seed_lba.exists(unit.seed)) begin
              relocated.push_back(model.seed_lba[unit.seed]);
            end
          end
        end
        foreach (relocated[index]) begin
          rebuild_issue(HOST_READ, relocated[index], 1);
          reads++;
        end
        if (relocated.size() == 0 && u_host.outstanding() < 16) begin
          rebuild_issue(HOST_READ, on_die[$urandom_range(on_die.size() - 1)], 1);
          reads++;
        end else if (relocated.size() == 0) begin
          step();
        end
      end
    end
    begin
      wait_rebuilds(1, rebuild_limit(), ok);
      stop = 1'b1;
    end
  join
  drain();
  $display("tb: %0d reads of die %0d during its rebuild, %0d answered from a GC handle", reads, die,
           u_host.gc_forwards - forwards_before);
  if (u_host.gc_forwards == forwards_before) begin
    pair_not_reached("no read met the relocation of its LBA");
  end
  report_completion_bound("top_pr_degraded_relocation");
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// A host write and trim of LBAs whose failed page is being rewritten: the
// host wins, and reads return the newest data
task automatic test_pr_rewrite_race();
  int unsigned die;
  mdn_tb_chan_event failed;
  mdn_tb_chan_event rewrite;
  mdn_ref_cmd write_entry;
  mdn_ref_cmd host_entry;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 3000, 3000);
  bring_up();
  die = data_die_of_first_superblock(1);
  flash.program_fail_at[mdn_tb_nand::key(die, 0, 0)] = 1'b1;
  u_host.issue(HOST_WRITE, 0, 16, write_entry);

  // Wait for the failure report
  failed = null;
  for (int unsigned waited = 0; waited < 100_000 && failed == null; waited++) begin
    step();
    foreach (chan_events[index]) begin
      if (chan_events[index].die == die && chan_events[index].cmd.op == CH_PROGRAM &&
          chan_events[index].cmd.block == 0 && chan_events[index].cmd.page == 0 &&
          chan_events[index].done && chan_events[index].status == CST_PROG_FAIL) begin
        failed = chan_events[index];
      end
    end
  end
  if (failed == null) begin
    report_error($sformatf("tb: the program of die %0d block 0 page 0 never failed", die));
    drain();
    return;
  end

  // Overwrite, trim and read its units while the rewrite is pending
  u_host.issue(HOST_WRITE, failed.cmd.handle[1] - write_entry.cmd.handle, 1, host_entry);
  u_host.trim(failed.cmd.handle[2] - write_entry.cmd.handle, 1);
  u_host.read(failed.cmd.handle[0] - write_entry.cmd.handle, 4);
  drain();
  rewrite = program_of_handle(failed.cmd.handle[0], failed.done_cycle + 1);
  if (rewrite == null) begin
    report_error("tb: the failed page was never programmed again");
  end else begin
    $display("tb: page failed at cycle %0d, rewritten on die %0d at cycle %0d, done at %0d; overwrite accepted at %0d",
             failed.done_cycle, rewrite.die, rewrite.issue_cycle, rewrite.done_cycle,
             host_entry.accept_cycle);
    if (rewrite.done_cycle <= host_entry.accept_cycle) begin
      pair_not_reached("the rewrite reported before the overwrite was accepted");
    end
  end
  u_host.flush();
  drain();
  read_all(16);
  checkpoint(cfg.capacity);
endtask

// Buffer writes into the parity handles, by address handshake cycle
longint unsigned pair_parity_writes[$];

always @(posedge clk) begin
  if (rst_n && buf_awvalid && buf_awready &&
      buf_awaddr >= cfg.buffer_base + 40'(cfg.parity_handle_base) * 4096 &&
      buf_awaddr < cfg.buffer_base + 40'(cfg.parity_handle_base + 20) * 4096) begin
    pair_parity_writes.push_back(mdn_tb_pkg::cycle);
  end
end

// Reads and a parity program on one die: the parity program goes after at
// most one of the reads queued there
task automatic test_pr_parity_first();
  int unsigned by_die[int unsigned][$];
  int unsigned first_lbas;
  mdn_ref_cmd write_entry;
  mdn_tb_chan_event parity;
  longint unsigned summed;
  int unsigned reads_ahead;
  int unsigned reads_behind;
  new_world(small_capacity());
  cfg.read_burst = 8'd2;
  cfg.pad_idle = 16'd16384;
  chan_knobs.latency(1500, 1500, 200, 400);
  bring_up();

  // Fill the first superblock, so that the next stripe has another parity die
  first_lbas = 4 * (PagesPerBlock - 1) * (NumDies - 1);
  for (int unsigned lba = 0; lba < first_lbas; lba += 4) begin
    u_host.write(lba, 4);
  end
  drain();
  lbas_by_die(first_lbas, by_die);
  foreach (by_die[die]) begin
    $display("tb: die %0d holds %0d of the LBAs", die, by_die[die].size());
  end
  if (by_die.num() != NumDies - 1) begin
    report_error($sformatf("tb: the first %0d LBAs are on %0d dies, expected %0d", first_lbas,
                           by_die.num(), NumDies - 1));
  end

  // Keep those dies busy with reads, then write one stripe of the next superblock
  for (int unsigned round = 0; round < 30; round++) begin
    foreach (by_die[die]) begin
      u_host.read(by_die[die][$urandom_range(by_die[die].size() - 1)], 1);
    end
  end
  repeat (3000) step();
  pair_parity_writes.delete();
  u_host.issue(HOST_WRITE, 200, 4 * (NumDies - 1), write_entry);
  parity = null;
  for (int unsigned waited = 0; waited < 400_000 && parity == null; waited++) begin
    step();
    foreach (chan_events[index]) begin
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
          chan_events[index].issue_cycle > write_entry.accept_cycle) begin
        parity = chan_events[index];
      end
    end
  end
  if (parity == null) begin
    report_error("tb: the stripe of lba 200 was never given its parity program");
    drain();
    return;
  end

  // Reads on the parity die from shortly after the last parity write to the parity program
  repeat (6000) step();
  summed = 0;
  foreach (pair_parity_writes[index]) begin
    if (pair_parity_writes[index] < parity.issue_cycle && pair_parity_writes[index] > summed) begin
      summed = pair_parity_writes[index];
    end
  end
  reads_ahead = 0;
  reads_behind = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].die != parity.die || chan_events[index].cmd.op != CH_READ) begin
      continue;
    end
    if (chan_events[index].issue_cycle > summed + 300 &&
        chan_events[index].issue_cycle < parity.issue_cycle) begin
      reads_ahead++;
    end
    if (chan_events[index].issue_cycle > parity.issue_cycle) begin
      reads_behind++;
    end
  end
  $display("tb: last parity write at cycle %0d, parity program on die %0d at %0d, %0d reads there in between, %0d after",
           summed, parity.die, parity.issue_cycle, reads_ahead, reads_behind);
  if (!by_die.exists(parity.die) || reads_behind == 0) begin
    pair_not_reached("the parity die had no reads waiting");
  end
  if (summed == 0) begin
    report_error("tb: no parity write came before the parity program");
  end
  if (reads_ahead > 1) begin
    report_error($sformatf("tb: %0d reads went ahead of a waiting parity program on die %0d, limit 1",
                           reads_ahead, parity.die));
  end
  drain();
  u_host.flush();
  drain();
  read_all(first_lbas);
  checkpoint(cfg.capacity);
endtask

// The error log full: entries past 16 are dropped and counted, a pop of an
// empty log does nothing, and a pop in the cycle in which an entry arrives
// at a full log loses nothing uncounted
task automatic test_pr_error_log();
  logic [31:0] value;
  mdn_ref_cmd rejected[$];
  longint signed raise_latency;
  longint signed clear_latency;
  int unsigned dropped;
  int unsigned same_cycle;
  new_world(small_capacity());
  bring_up();
  u_fw.write_reg(RegIntStatus, 32'h7F);
  u_fw.write_reg(RegIntEnable, IntErrorLogged);

  // Latency of an entry to the interrupt, and of a clear to its fall
  pair_rejected_with_clear(-1);
  raise_latency = longint'(pair_irq_rise) - longint'(pair_fire_cycle);
  u_fw.write_reg(RegIntStatus, IntErrorLogged);
  repeat (10) step();
  clear_latency = longint'(pair_irq_fall) - longint'(pair_clear_cycle);
  u_fw.write_reg(RegErrLogPop, 32'h1);
  u_fw.write_reg(RegIntEnable, 32'h0);

  // Twenty entries into a log of sixteen
  for (int unsigned index = 0; index < 20; index++) begin
    mdn_ref_cmd entry;
    u_host.issue(host_op_e'(3'd6), index, index + 1, entry, -1, 20'h0_2000);
    rejected.push_back(entry);
  end
  drain();
  repeat (20) step();
  u_fw.read_reg(RegErrLogCount, value);
  if (value[7:0] != 16 || value[31:16] != 4) begin
    report_error($sformatf("tb: ERR_LOG_COUNT %08h after 20 entries, expected 16 held and 4 dropped",
                           value));
  end
  u_fw.read_reg(RegIntStatus, value);
  if (!(value & IntLogOverflow) || !(value & IntErrorLogged)) begin
    report_error($sformatf("tb: INT_STATUS %08h after the log overflowed", value));
  end

  // The oldest sixteen are kept in order
  for (int unsigned index = 0; index < 16; index++) begin
    logic [31:0] head;
    logic [31:0] info;
    u_fw.read_reg(RegErrLogHead, head);
    u_fw.read_reg(RegErrLogInfo, info);
    if (!head[31] || head[4:0] != ERR_HOST_OP || info[30:0] != {4'h0, rejected[index].cmd.op,
                                                                rejected[index].cmd.tag,
                                                                rejected[index].cmd.count}) begin
      report_error($sformatf("tb: log entry %0d reads head %08h info %08h, expected the entry of %s",
                             index, head, info, rejected[index].describe()));
    end
    u_fw.write_reg(RegErrLogPop, 32'h1);
  end

  // A pop of the empty log changes nothing
  u_fw.write_reg(RegErrLogPop, 32'h1);
  u_fw.read_reg(RegErrLogCount, value);
  if (value != {16'd4, 16'd0}) begin
    report_error($sformatf("tb: ERR_LOG_COUNT %08h after a pop of the empty log", value));
  end

  // Fill the log again, then pop around the cycle of each new entry
  for (int unsigned index = 0; index < 16; index++) begin
    u_host.issue(host_op_e'(3'd6), index, 1, rejected[0], -1, 20'h0_2000);
  end
  drain();
  repeat (20) step();
  dropped = 4;
  same_cycle = 0;
  for (int unsigned round = 0; round < 2; round++) begin
    for (int delay = 0; delay < 12; delay++) begin
      longint signed arrive_cycle;
      bit kept;
      pair_rejected_with_clear(delay, RegErrLogPop, 32'h1);
      arrive_cycle = longint'(pair_fire_cycle) + raise_latency - clear_latency;
      u_fw.read_reg(RegErrLogCount, value);
      kept = value[31:16] == dropped;
      if (value[7:0] + value[31:16] != 16 + dropped) begin
        report_error($sformatf(
                     "tb: entry due in cycle %0d, pop in cycle %0d: ERR_LOG_COUNT %08h, expected 16 held and %0d dropped in all",
                     arrive_cycle, pair_clear_cycle, value, 16 + dropped));
      end else if (longint'(pair_clear_cycle) < arrive_cycle && !kept ||
                   longint'(pair_clear_cycle) > arrive_cycle && kept) begin
        report_error($sformatf(
                     "tb: entry due in cycle %0d, pop in cycle %0d: the entry was %s",
                     arrive_cycle, pair_clear_cycle, kept ? "kept in a full log" : "dropped after the pop"));
      end
      if (longint'(pair_clear_cycle) == arrive_cycle) begin
        same_cycle++;
        $display("tb: pop in the cycle of the entry, which was %s", kept ? "kept" : "dropped");
      end
      dropped = value[31:16];

      // Refill to sixteen
      if (value[7:0] < 16) begin
        mdn_ref_cmd entry;
        u_host.issue(host_op_e'(3'd6), 0, 1, entry, -1, 20'h0_2000);
        repeat (20) step();
      end
    end
  end
  $display("tb: %0d pops in the cycle of an entry, %0d entries dropped in all", same_cycle, dropped);
  if (same_cycle == 0) begin
    pair_not_reached("no pop landed in the cycle of an entry");
  end
  u_fw.read_log();
  drain();
endtask

// Superblock record written at open and answered slowly, while a degraded
// read of the open superblock reads that record
task automatic test_pr_record_order();
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  mdn_ref_cmd entry;
  int unsigned met;
  int unsigned record_reads;
  new_world(small_capacity());
  dram_knobs.latency(2, 8, 6000, 8000);
  pair_record_write.delete();
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain(400_000);

  // A sector that NAND cannot correct, read while the record write may be unanswered
  void'(model.expect_lba(5, seed));
  if (flash.find_seed(seed, where) == 0) begin
    report_error("tb: lba 5 is on no programmed page");
    return;
  end
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  u_host.issue(HOST_READ, 4, 3, entry);
  drain(400_000);
  flash.read_uncorr_at.delete();
  if (u_host.loc_count[LOC_UNCORR] != 0) begin
    report_error("tb: the read of lba 5 completed uncorrectable, though its stripe can rebuild it");
  end

  // Record reads of the reconstruction unit that met an unanswered write of the record
  met = 0;
  record_reads = 0;
  foreach (pair_record_reads[index]) begin
    longint unsigned addr;
    if (pair_record_reads[index].cycle < entry.accept_cycle) begin
      continue;
    end
    record_reads++;
    addr = longint'(cfg.record_base) + longint'(pair_record_reads[index].sb) * SbRecordBytes;
    if (pair_record_write.exists(addr)) begin
      foreach (pair_record_write[addr][position]) begin
        if (pair_record_write[addr][position].start <= pair_record_reads[index].cycle &&
            pair_record_write[addr][position].stop >= pair_record_reads[index].cycle) begin
          met++;
        end
      end
    end

    // Writes still unanswered now count too
    foreach (pair_dram_aw[id]) begin
      foreach (pair_dram_aw[id][position]) begin
        if (longint'(pair_dram_aw[id][position].addr) == addr &&
            pair_dram_aw[id][position].start <= pair_record_reads[index].cycle) begin
          met++;
        end
      end
    end
  end
  $display("tb: %0d record reads for the reconstruction, %0d of them while a write of the record was unanswered",
           record_reads, met);

  if (record_reads == 0) begin
    report_error("tb: the reconstruction read no superblock record");
  end
  if (met == 0) begin
    $display("tb: the record write was answered before the read, so the block kept the two apart");
  end
  u_host.write(16, 8);
  u_host.flush();
  drain(400_000);
  read_all(24);
  checkpoint(cfg.capacity);
endtask

// Superblock record reads of the reconstruction unit
typedef struct {
  longint unsigned cycle;
  int unsigned     sb;
} pair_record_read_t;

pair_record_read_t pair_record_reads[$];

always @(posedge clk) begin
  if (rst_n && dram_arvalid && dram_arready && dram_araddr >= cfg.record_base &&
      dram_araddr < cfg.record_base + 40'(NumBlocks * SbRecordBytes) &&
      dram_arid[AxiIdW-1-:AxiPortW] == DRAM_PORT_RECON) begin
    pair_record_reads.push_back('{cycle: mdn_tb_pkg::cycle,
                                  sb: int'((dram_araddr - cfg.record_base) >> SbRecordShift)});
  end
end

// Reads of LBAs whose pages queue behind other slow programs on their dies:
// every read finds the write, whether its page is waiting, on the die or
// programmed
task automatic test_pr_read_queued_program();
  int unsigned forwarded_before;
  new_world(small_capacity());
  chan_knobs.latency(20, 60, 5000, 5000);
  bring_up();
  forwarded_before = u_host.loc_count[LOC_WRITE];
  for (int unsigned lba = 0; lba < 48; lba += 4) begin
    u_host.write(lba, 4);
  end

  // Read every LBA again and again while the programs queue
  for (int unsigned round = 0; round < 40; round++) begin
    for (int unsigned lba = 0; lba < 48; lba += 4) begin
      u_host.read(lba + (round % 2), 3);
    end
    repeat (500) step();
  end
  drain();
  $display("tb: %0d units forwarded to a write handle", u_host.loc_count[LOC_WRITE] -
           forwarded_before);
  if (u_host.loc_count[LOC_WRITE] == forwarded_before) begin
    pair_not_reached("no read was forwarded to a pending write");
  end
  u_host.flush();
  drain();
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// Requests of one LBA that meet in the write queue while the host stream
// waits for a free superblock: two writes, a trim behind them, a read of
// each, a flush and a write after the flush. LBA 202 must end unmapped.
task automatic test_pr_queue_same_lba();
  mdn_ref_cmd window_writes[$];
  mdn_ref_cmd queued[$];
  mdn_ref_cmd read_write;
  mdn_ref_cmd read_trim;
  logic [31:0] value;
  longint unsigned start;
  longint unsigned mark;
  bit sb_wait;
  bit ok;
  gc_world(512, 0, 2);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(300, 600, 200, 400);
  bring_up();
  u_host.quiet = 1'b1;

  // Six full superblocks leave the two kept for GC
  write_range(0, 6 * 84);
  drain();

  // Eight writes of four units fill the 32-unit window
  start = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < 8; index++) begin
    automatic int unsigned lba = 100 + 4 * index;
    fork
      begin
        mdn_ref_cmd entry;
        u_host.issue(HOST_WRITE, lba, 4, entry);
        window_writes.push_back(entry);
      end
    join_none
    #0;
  end
  while (window_writes.size() < 8 && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  sb_wait = 1'b0;
  for (int unsigned poll = 0; poll < 20 && !sb_wait; poll++) begin
    u_fw.read_reg(RegStatus, value);
    sb_wait = (value & StatusSbWait) != 0;
  end
  $display("tb: cycle %0d, %0d of 8 writes taken, STATUS %08h", mdn_tb_pkg::cycle,
           window_writes.size(), value);
  if (!sb_wait || window_writes.size() < 8) begin
    pair_not_reached("the host stream never waited for a superblock with the window full");
    return;
  end

  // Two writes of LBAs 200 to 203 and a trim of LBA 202 join the write queue
  start = mdn_tb_pkg::cycle;
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_WRITE, 200, 4, entry);
      queued.push_back(entry);
      u_host.issue(HOST_WRITE, 200, 4, entry);
      queued.push_back(entry);
      u_host.issue(HOST_TRIM, 202, 1, entry);
      queued.push_back(entry);
    end
  join_none
  while (queued.size() < 3 && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  if (queued.size() < 3 || queued[0] == null || queued[1] == null || queued[2] == null) begin
    report_error($sformatf("tb: %0d of two writes and a trim taken within %0d cycles",
                           queued.size(), SpecPortHold));
    return;
  end
  $display("tb: writes of LBAs 200 to 203 accepted at cycles %0d and %0d, the trim of 202 at %0d",
           queued[0].accept_cycle, queued[1].accept_cycle, queued[2].accept_cycle);

  // A read of 201 finds the second write, a read of 202 the trim
  start = mdn_tb_pkg::cycle;
  read_write = null;
  read_trim = null;
  // Copy each entry out of a local, because Verilator drops a task's
  // output to a variable of this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, 201, 1, entry);
      read_write = entry;
    end
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, 202, 1, entry);
      read_trim = entry;
    end
  join_none
  while ((read_write == null || !read_write.completed || read_trim == null ||
          !read_trim.completed) && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  u_fw.read_reg(RegStatus, value);
  if (read_write == null || read_trim == null || !read_write.completed || !read_trim.completed) begin
    report_error($sformatf("tb: reads of LBAs 201 and 202 not done within %0d cycles while the writes waited",
                           SpecPortHold));
    return;
  end
  $display("tb: reads of LBAs 201 and 202 completed at cycles %0d and %0d, STATUS %08h",
           read_write.complete_cycle, read_trim.complete_cycle, value);
  if ((value & StatusSbWait) == 0 || queued[0].completed) begin
    pair_not_reached("the queued writes were no longer waiting when the reads completed");
  end

  // A flush and a write of LBA 203 after it join the queue too
  start = mdn_tb_pkg::cycle;
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_FLUSH, 0, 0, entry);
      queued.push_back(entry);
      u_host.issue(HOST_WRITE, 203, 1, entry);
      queued.push_back(entry);
    end
  join_none
  while (queued.size() < 5 && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  if (queued.size() < 5) begin
    report_error($sformatf("tb: the flush and the write after it not taken within %0d cycles",
                           SpecPortHold));
    return;
  end

  // Trim superblock 0 so that GC erases it, then every command completes
  mark = mdn_tb_pkg::cycle;
  for (int unsigned lba = 0; lba < 84; lba += 4) begin
    u_host.trim(lba, 4);
  end
  wait_erased(0, mark, 400_000, ok);
  drain(400_000);
  foreach (queued[index]) begin
    $display("tb: %s accepted at cycle %0d, completed at %0d", queued[index].describe(),
             queued[index].accept_cycle, queued[index].complete_cycle);
  end
  foreach (window_writes[index]) begin
    if (queued[3].complete_cycle < window_writes[index].complete_cycle) begin
      report_error($sformatf("tb: the flush completed before %s", window_writes[index].describe()));
    end
  end
  if (queued[3].complete_cycle < queued[0].complete_cycle ||
      queued[3].complete_cycle < queued[1].complete_cycle) begin
    report_error("tb: the flush completed before the queued writes of LBAs 200 to 203");
  end
  if (!model.lbas.exists(202) || !model.lbas[202].trimmed) begin
    report_error("tb: the model does not hold LBA 202 trimmed");
  end
  for (int unsigned lba = 96; lba < 144; lba += 16) begin
    u_host.read(lba, 16);
  end
  u_host.read(200, 8);
  drain();
  gc_checkpoint(6 * 84);
endtask

// A flush behind writes that wait for credits: it is taken into the write
// queue and completes after every one of them once GC grants credits
task automatic test_pr_flush_credit_wait();
  mdn_ref_cmd flush_entry;
  longint unsigned start;
  bit ok;
  spec_credit_world();
  spec_fill_to_credit_wait(ok);
  if (!ok) begin
    return;
  end
  start = mdn_tb_pkg::cycle;
  flush_entry = null;
  // Copy each entry out of a local, because Verilator drops a task's
  // output to a variable of this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_FLUSH, 0, 0, entry);
      flush_entry = entry;
    end
  join_none
  while (flush_entry == null && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  if (flush_entry == null) begin
    report_error($sformatf("tb: the flush was not taken within %0d cycles while writes waited for credits",
                           SpecPortHold));
    return;
  end
  repeat (2000) step();
  $display("tb: flush accepted at cycle %0d, %s after 2,000 cycles", flush_entry.accept_cycle,
           flush_entry.completed ? "completed" : "still open");
  if (flush_entry.completed) begin
    report_error("tb: the flush completed while the writes before it waited for credits");
  end
  spec_release_credits(168 + 4 * SpecWaitingWrites);
  foreach (spec_posted[index]) begin
    if (!spec_posted[index].completed || !flush_entry.completed ||
        flush_entry.complete_cycle < spec_posted[index].complete_cycle) begin
      report_error($sformatf("tb: the flush completed at cycle %0d, %s at %0d",
                             flush_entry.complete_cycle, spec_posted[index].describe(),
                             spec_posted[index].complete_cycle));
    end
  end
endtask
