// Directed and random tests of the main path, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Reset, first-cycle APB access, start-up, one write and one read
task automatic test_smoke();
  logic [31:0] value;
  new_world(small_capacity());
  reset_dut();
  u_fw.read_reg(RegId, value);
  if (value != IdValue) begin
    report_error($sformatf("tb: ID reads %08h", value));
  end
  start_drive();
  u_host.write(5, 1);
  u_host.read(5, 1);
  drain();
  u_host.flush();
  drain();
  u_host.read(5, 1);
  u_host.read(6, 1);
  drain();
endtask

// Registers straight after reset: first-cycle access, reset values, geometry
task automatic test_registers();
  logic [31:0] value;
  logic [31:0] rdata;
  bit slverr;
  new_world(small_capacity());
  reset_dut();

  // Write and read back in the first cycles after reset
  u_fw.write_reg(RegCapacity, 32'h0001_2345);
  u_fw.read_reg(RegCapacity, value);
  expect_reg("CAPACITY after a first-cycle write", value, 32'h0001_2345);
  u_fw.read_reg(RegId, value);
  expect_reg("ID", value, IdValue);
  u_fw.read_reg(RegGeometry, value);
  expect_reg("GEOMETRY", value, {
             8'($clog2(CacheLines)), 8'(GroupWidth), 8'(WaysPerChannel), 8'(NumChannels)});
  u_fw.read_reg(RegGeometry2, value);
  expect_reg("GEOMETRY2", value, {16'(PagesPerBlock), 16'(NumBlocks)});
  u_fw.read_reg(RegPadIdle, value);
  expect_reg("PAD_IDLE", value, PadIdleReset);
  u_fw.read_reg(RegReadBurst, value);
  expect_reg("READ_BURST", value, ReadBurstReset);
  u_fw.read_reg(RegFailThreshold, value);
  expect_reg("FAIL_THRESHOLD", value, FailThresholdReset);
  u_fw.read_reg(RegGcThreshold, value);
  expect_reg("GC_THRESHOLD", value, GcThresholdReset);
  u_fw.read_reg(RegWlThreshold, value);
  expect_reg("WL_THRESHOLD", value, WlThresholdReset);
  u_fw.read_reg(RegStatus, value);
  expect_reg("STATUS, IDLE aside", value & ~StatusIdle, 32'h0);
  u_fw.read_reg(RegCtrl, value);
  expect_reg("CTRL", value, 32'h0);
  u_fw.read_reg(RegHostCommands, value);
  expect_reg("HOST_COMMANDS", value, 32'h0);

  // Field widths of the configuration registers
  u_fw.write_reg(RegL2pBaseHi, 32'hFFFF_FFFF);
  u_fw.read_reg(RegL2pBaseHi, value);
  expect_reg("L2P_BASE_HI", value, 32'h0000_00FF);
  u_fw.write_reg(RegPadHandle, 32'hFFFF_FFFF);
  u_fw.read_reg(RegPadHandle, value);
  expect_reg("PAD_HANDLE", value, 32'h000F_FFFF);

  // Unlisted and unaligned offsets answer with an error and read zero
  u_fw.access(1'b0, 12'h00C, '0, rdata, slverr);
  if (!slverr || rdata != 0) begin
    report_error($sformatf("tb: read of unlisted offset 00C gave %08h, pslverr %0d", rdata, slverr
                 ));
  end
  u_fw.access(1'b0, 12'h022, '0, rdata, slverr);
  if (!slverr || rdata != 0) begin
    report_error($sformatf("tb: read of unaligned offset 022 gave %08h, pslverr %0d", rdata, slverr
                 ));
  end

  // Configuration is refused while enabled
  start_drive();
  u_fw.access(1'b1, RegCapacity, 32'h7, rdata, slverr);
  if (!slverr) begin
    report_error("tb: CAPACITY write while enabled was not answered with pslverr");
  end
  u_fw.read_reg(RegCapacity, value);
  expect_reg("CAPACITY after a refused write", value, cfg.capacity);
endtask

function automatic void expect_reg(string what, logic [31:0] value, logic [31:0] expected);
  if (value !== expected) begin
    report_error($sformatf("tb: %s reads %08h, expected %08h", what, value, expected));
  end
endfunction

// The command port stays closed until enable and a ready table, with a
// command waiting at it from reset on
task automatic test_port_held_off();
  host_cmd_t cmd;
  bit accepted;
  logic [31:0] value;
  new_world(small_capacity());
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_TRIM, 0, 1, entry);
      accepted = 1'b1;
    end
  join_none
  reset_dut();
  u_fw.configure();
  u_fw.prepare_dram(retired);
  repeat (200) step();

  // Enable before the table is ready does not open the port
  u_fw.write_reg(RegCtrl, CtrlEnable);
  repeat (400) step();
  if (accepted) begin
    report_error("tb: command accepted with ENABLE set but no table");
  end
  u_fw.read_reg(RegStatus, value);
  if (value & StatusEnabled) begin
    report_error($sformatf("tb: STATUS %08h shows ENABLED before the table is ready", value));
  end
  enable_allowed = 1'b1;
  u_fw.table_init();
  for (int unsigned wait_cycle = 0; wait_cycle < 5000 && !accepted; wait_cycle++) begin
    step();
  end
  if (!accepted) begin
    report_error("tb: the waiting command was not accepted after table init");
  end
  drain();
  u_host.write(3, 2);
  u_host.read(3, 2);
  drain();
endtask

// Sequential writes in commands of random length, then read back
task automatic test_seq_write_read();
  int unsigned unit_count;
  int unsigned lba;
  new_world(small_capacity());
  bring_up();
  unit_count = NumBlocks > 8 ? 400 : 200;
  lba = 0;
  while (lba < unit_count) begin
    int unsigned count;
    count = $urandom_range(16, 1);
    if (lba + count > unit_count) begin
      count = unit_count - lba;
    end
    u_host.write(lba, count);
    lba += count;
  end
  u_host.flush();
  drain();
  lba = 0;
  while (lba < unit_count) begin
    int unsigned count;
    count = $urandom_range(32, 1);
    if (lba + count > unit_count) begin
      count = unit_count - lba;
    end
    u_host.read(lba, count);
    lba += count;
  end
  drain();
  checkpoint(cfg.capacity);
endtask

// Random reads, writes, trims and flushes over every tag
task automatic test_rand_rw();
  int unsigned commands;
  int unsigned lba_range;
  commands = NumBlocks > 8 ? 800 : 400;
  lba_range = NumBlocks > 8 ? 1024 : 96;

  // Shorten the run on request, for the netlist, which simulates far slower
  void'($value$plusargs("rand_commands=%d", commands));
  void'($value$plusargs("rand_lbas=%d", lba_range));

  new_world(small_capacity());
  bring_up();
  random_traffic(commands, lba_range, 8, NumBlocks > 8 ? 500 : 260);
  drain();
  read_all(lba_range);
  checkpoint(cfg.capacity);
endtask

// Overwrites, also of units still in the write window
task automatic test_overwrite();
  new_world(small_capacity());
  bring_up();
  u_host.write(10, 8);
  u_host.write(12, 2);
  u_host.read(10, 8);
  u_host.write(12, 1);
  u_host.write(17, 4);
  u_host.read(8, 16);
  drain();
  for (int unsigned round = 0; round < 6; round++) begin
    u_host.write(20, 4);
    u_host.read(20, 4);
  end
  u_host.flush();
  drain();
  u_host.write(11, 1);
  u_host.read(8, 16);
  drain();
  read_all(32);
  checkpoint(cfg.capacity);
endtask

// Trims of written, pending and unwritten units
task automatic test_trim();
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 16);
  u_host.flush();
  drain();
  u_host.trim(4, 4);
  u_host.read(0, 16);
  drain();
  u_host.write(40, 4);
  u_host.trim(41, 2);
  u_host.read(40, 4);
  u_host.trim(60, 3);
  u_host.read(60, 3);
  drain();
  u_host.write(5, 2);
  u_host.read(0, 16);
  u_host.trim(0, 1);
  u_host.flush();
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// A flush right after one unit pads the page and the stripe
task automatic test_flush_pad();
  new_world(small_capacity());
  bring_up();
  u_host.write(7, 1);
  u_host.flush();
  drain();
  check_flushed_stripe(7);
  u_host.write(8, 5);
  u_host.flush();
  u_host.write(13, 2);
  u_host.flush();
  drain();
  check_flushed_stripe(14);
  read_all(16);
  checkpoint(cfg.capacity);
endtask

// After a flush the stripe holding an LBA has its parity programmed
function automatic void check_flushed_stripe(int unsigned lba);
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  bit found;
  if (model.expect_lba(lba, seed) != 1 || flash.find_seed(seed, where) == 0) begin
    report_error($sformatf("tb: lba %0d is on no programmed page after its flush", lba));
    return;
  end
  found = 1'b0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
          chan_events[index].done && chan_events[index].status == CST_OK &&
          chan_events[index].cmd.block == where.block &&
          chan_events[index].cmd.page == where.page &&
          chan_events[index].die / GroupWidth == where.die / GroupWidth) begin
      found = 1'b1;
    end
  end
  if (!found) begin
    report_error($sformatf(
                 "tb: flush done, but the stripe of lba %0d (die %0d block %0d page %0d) has no parity programmed",
                 lba,
                 where.die,
                 where.block,
                 where.page
                 ));
  end
endfunction

// Read every LBA of a range once, in commands of up to 16 units
task automatic read_all(int unsigned lba_count);
  for (int unsigned lba = 0; lba < lba_count; lba += 16) begin
    u_host.read(lba, lba + 16 <= lba_count ? 16 : lba_count - lba);
  end
  drain();
endtask

// Random traffic; writes stop once the unit budget is spent
task automatic random_traffic(int unsigned commands, int unsigned lba_range, int unsigned max_units,
                              int unsigned write_budget);
  int unsigned written;
  int unsigned flushes;
  written = 0;
  flushes = 0;
  for (int unsigned index = 0; index < commands; index++) begin
    int unsigned pick;
    int unsigned count;
    int unsigned lba;
    count = $urandom_range(max_units, 1);
    lba   = $urandom_range(lba_range - count);
    pick  = $urandom_range(99);
    if (pick < 45 || written + count > write_budget) begin
      u_host.read(lba, count);
    end else if (pick < 85) begin
      u_host.write(lba, count);
      written += count;
    end else if (pick < 97) begin
      u_host.trim(lba, count);
    end else if (flushes < 4) begin
      u_host.flush();
      flushes++;
    end
    if (index % 100 == 99) begin
      $display("tb: cycle %0d, %0d commands sent, %0d units written", mdn_tb_pkg::cycle, index + 1,
               written);
    end
  end
endtask

// Retired blocks set in the records before enable leave holes in groups
task automatic test_holes();
  new_world(small_capacity());
  if (NumBlocks > 8) begin
    retired[0] = '0;
    retired[0][5] = 1'b1;
    retired[0][16] = 1'b1;
    retired[0][33] = 1'b1;
    retired[0][34] = 1'b1;
    for (int unsigned die = 113; die < 128; die++) begin
      retired[0][die] = 1'b1;
    end
    retired[1] = '0;
    retired[1][1] = 1'b1;
  end else begin
    retired[0] = '0;
    retired[0][1] = 1'b1;
    retired[1] = '0;
    retired[1][0] = 1'b1;
    retired[1][3] = 1'b1;
    retired[2] = '0;
    retired[2][2] = 1'b1;
  end
  bring_up();
  for (int unsigned lba = 0; lba < (NumBlocks > 8 ? 240 : 120); lba += 6) begin
    u_host.write(lba, 6);
  end
  u_host.flush();
  drain();
  read_all(NumBlocks > 8 ? 240 : 120);
  checkpoint(cfg.capacity);
endtask

// Rejected commands change nothing and leave a command holding the tag alone
task automatic test_rejects();
  mdn_ref_cmd entry;
  mdn_ref_cmd held;
  logic [31:0] value;
  mdn_ref_cmd rejected[$];
  new_world(small_capacity());
  chan_knobs.latency(20, 60, 1500, 2000);
  bring_up();
  u_host.write(0, 8);
  u_host.flush();
  drain();

  // A long write holds tag 7 while a rejected command reuses it
  u_host.issue(HOST_WRITE, 20, 4, held, 7);
  u_host.issue(HOST_READ, 0, 2, entry, 7, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(HOST_WRITE, cfg.capacity - 2, 4, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(HOST_READ, cfg.capacity, 1, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(HOST_TRIM, 4, 0, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(HOST_WRITE, 4, 0, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(host_op_e'(3'd5), 4, 1, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(host_op_e'(3'd7), 0, 0, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  u_host.issue(HOST_TRIM, 32'hFFFF_FFFF, 2, entry, -1, 20'h0_2000);
  rejected.push_back(entry);
  drain();
  if (!held.completed) begin
    report_error("tb: the write holding tag 7 never completed");
  end
  u_host.read(0, 8);
  u_host.read(20, 4);
  drain();
  u_fw.read_log();
  if (u_fw.count_log(
          ERR_HOST_RANGE
      ) < 3 || u_fw.count_log(
          ERR_HOST_COUNT
      ) < 2 || u_fw.count_log(
          ERR_HOST_TAG
      ) < 1 || u_fw.count_log(
          ERR_HOST_OP
      ) < 2) begin
    report_error($sformatf(
                 "tb: error log holds %0d range, %0d count, %0d tag and %0d op entries, expected 3, 2, 1 and 2",
                 u_fw.count_log(
                     ERR_HOST_RANGE
                 ),
                 u_fw.count_log(
                     ERR_HOST_COUNT
                 ),
                 u_fw.count_log(
                     ERR_HOST_TAG
                 ),
                 u_fw.count_log(
                     ERR_HOST_OP
                 )
                 ));
  end

  // Each host entry carries the op, tag and count of its command; bit 31 only
  // tells of an entry dropped before it
  foreach (u_fw.log_entries[index]) begin
    logic [30:0] info;
    bit matched;
    if (u_fw.log_entries[index].code > ERR_HOST_OP) begin
      continue;
    end
    info = u_fw.log_entries[index].info[30:0];
    matched = 1'b0;
    foreach (rejected[position]) begin
      if (info == {4'h0, rejected[position].cmd.op, rejected[position].cmd.tag,
                   rejected[position].cmd.count}) begin
        matched = 1'b1;
      end
    end
    if (!matched) begin
      report_error($sformatf(
                   "tb: host error entry code %0d has information %08h, no rejected command's op, tag and count",
                   u_fw.log_entries[index].code,
                   u_fw.log_entries[index].info
                   ));
    end
  end

  // The release port takes and drops a handle
  u_host.releases.push_back(cfg.gc_handle_base);
  repeat (50) step();
  if (u_host.releases.size() != 0) begin
    report_error("tb: the release port did not take a release");
  end
  u_fw.read_reg(RegHostCommands, value);
  $display("tb: HOST_COMMANDS reads %0d after %0d commands", value, u_host.sent);
  if (value != u_host.sent) begin
    report_error($sformatf(
                 "tb: HOST_COMMANDS reads %0d, %0d commands were accepted", value, u_host.sent));
  end
  checkpoint(cfg.capacity);
endtask

// Reads answered from the write window and from a pending program
task automatic test_forward();
  int unsigned forwarded_count;
  bit issued;
  new_world(small_capacity());
  chan_knobs.latency(20, 60, 6000, 6000);
  bring_up();

  // A lone unit is still in the window: only forwarding can answer
  forwarded_count = u_host.loc_count[LOC_WRITE];
  u_host.write(50, 1);
  u_host.read(50, 1);
  repeat (100) step();
  if (u_host.loc_count[LOC_WRITE] != forwarded_count + 1) begin
    report_error("tb: a read of a unit in the write window was not forwarded");
  end

  // A page whose program is on the die and has not reported
  u_host.write(60, 3);
  issued = 1'b0;
  while (!issued) begin
    step();
    foreach (chan_events[index]) begin
      if (chan_events[index].cmd.op == CH_PROGRAM && !chan_events[index].done &&
            chan_events[index].cmd.handle[3] == model.lbas[62].handle) begin
        issued = 1'b1;
      end
    end
  end
  repeat (1000) step();
  forwarded_count = u_host.loc_count[LOC_WRITE];
  u_host.read(60, 3);
  repeat (200) step();
  if (u_host.loc_count[LOC_WRITE] != forwarded_count + 3) begin
    report_error($sformatf(
                 "tb: %0d of 3 reads of a page being programmed were forwarded",
                 u_host.loc_count[LOC_WRITE] - forwarded_count
                 ));
  end
  drain();
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// The interrupt follows INT_STATUS and INT_ENABLE
task automatic test_interrupt();
  logic [31:0] value;
  new_world(small_capacity());
  reset_dut();
  u_fw.write_reg(RegIntEnable, IntTableDone | IntErrorLogged);
  u_fw.configure();
  u_fw.prepare_dram(retired);
  if (irq !== 1'b0) begin
    report_error("tb: interrupt high before any cause");
  end
  u_fw.table_init();
  u_fw.read_reg(RegIntStatus, value);
  if (!(value & IntTableDone) || irq !== 1'b1) begin
    report_error($sformatf("tb: after table init INT_STATUS %08h, interrupt %b", value, irq));
  end
  u_fw.write_reg(RegIntStatus, IntTableDone);
  step();
  u_fw.read_reg(RegIntStatus, value);
  if ((value & IntTableDone) || irq !== 1'b0) begin
    report_error($sformatf("tb: after clearing INT_STATUS %08h, interrupt %b", value, irq));
  end
  enable_allowed = 1'b1;
  u_fw.enable();
  begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_READ, 0, 0, entry, -1, 20'h0_2000);
  end
  drain();
  repeat (20) step();
  if (irq !== 1'b1) begin
    report_error("tb: interrupt low after a rejected command was logged");
  end
  u_fw.write_reg(RegIntEnable, 0);
  step();
  if (irq !== 1'b0) begin
    report_error("tb: interrupt high with INT_ENABLE clear");
  end
endtask
