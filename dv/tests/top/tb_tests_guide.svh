// Register and port rules of the interface guide, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Rising edge of clk_i, counted from rst_ni rising, at which STATUS.IDLE rises
// after reset (Control and status)
localparam int unsigned GuideIdleRiseEdge = 19;

// Cycles an APB access started in the first cycle after reset may wait (APB)
localparam int unsigned GuideFirstAccessWaits = 2;

// Cycles the last completion of a multi-unit read or trim can leave after it
// stops counting, with host_cpl_ready_i high (Host command port)
localparam int unsigned GuideReadTrail = 33;
localparam int unsigned GuideTrimTrail = 17;
localparam int unsigned GuideMultiUnitLimit = 32;

// Last completed APB read of STATUS as seen at the port, with its edge
// counted from the rise of rst_ni
int unsigned guide_edge;
int guide_status_edge;
logic [31:0] guide_status_data;

// Read STATUS at once and note the edge at which the access completed
task automatic guide_read_status(output logic [31:0] value, output int edge_seen);
  guide_status_edge = -1;
  u_fw.read_reg(RegStatus, value);
  edge_seen = guide_status_edge;
  if (guide_status_data !== value) begin
    report_error($sformatf("tb: STATUS at the port %08h, firmware model got %08h",
                           guide_status_data, value));
  end
endtask

// STATUS after reset: zero, IDLE alone from the edge after the 19th, and a
// read in the first cycle after reset answered within two wait cycles
task automatic test_status_reset();
  logic [31:0] value;
  int edge_seen;
  bit seen[int unsigned];
  bit stop;
  new_world(small_capacity());
  fork
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        guide_edge = 0;
      end else begin
        guide_edge++;
      end
      if (rst_n && apb_psel && apb_penable && apb_pready === 1'b1 && !apb_pwrite &&
          apb_paddr == RegStatus) begin
        guide_status_edge = guide_edge;
        guide_status_data = apb_prdata;
      end
    end
  join_none

  // Reset in the middle of traffic, then read STATUS in the first cycle after it
  bring_up();
  u_fw.read_reg(RegStatus, value);
  $display("tb: STATUS %08h while enabled", value);
  stop = 1'b0;
  fork
    begin
      for (int unsigned index = 0; index < 200 && !stop; index++) begin
        u_host.write($urandom_range(60), $urandom_range(4, 1));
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

  // One read started every cycle from the first after reset on, each after a reset of its own
  for (int unsigned delay = 0; delay <= GuideIdleRiseEdge + 4; delay++) begin
    if (delay != 0) begin
      reset_dut();
    end
    repeat (delay) step();
    guide_read_status(value, edge_seen);
    $display("tb: STATUS read started %0d cycles after reset completes at edge %0d with %08h",
             delay, edge_seen, value);
    if (edge_seen < 0) begin
      report_error("tb: the STATUS read was not seen at the APB port");
      continue;
    end
    seen[edge_seen] = 1'b1;
    if (delay == 0 && edge_seen - 2 > GuideFirstAccessWaits) begin
      report_error($sformatf("tb: a STATUS read set up in the first cycle after reset waited %0d cycles",
                             edge_seen - 2));
    end
    if (edge_seen <= GuideIdleRiseEdge) begin
      expect_reg($sformatf("STATUS read at edge %0d after reset", edge_seen), value, 32'h0);
    end else begin
      expect_reg($sformatf("STATUS read at edge %0d after reset", edge_seen), value, StatusIdle);
    end
  end
  if (!seen.exists(GuideIdleRiseEdge) || !seen.exists(GuideIdleRiseEdge + 1)) begin
    report_error($sformatf("tb: no STATUS read completed at edge %0d or %0d after reset",
                           GuideIdleRiseEdge, GuideIdleRiseEdge + 1));
  end

  // The block still starts and works after the last of these resets
  start_drive();
  u_host.write(0, 8);
  u_host.read(0, 16);
  drain();
  checkpoint(cfg.capacity);
endtask

// Host commands accepted so far, read through HOST_COMMANDS
task automatic guide_check_host_commands();
  logic [31:0] value;
  u_fw.read_reg(RegHostCommands, value);
  $display("tb: HOST_COMMANDS %0d, %0d commands taken at the port (%0d rejected)", value,
           u_host.sent, model.rejected);
  expect_reg("HOST_COMMANDS", value, u_host.sent);
endtask

// Channel commands since a cycle, erases alone or all
function automatic int unsigned guide_channel_commands(longint unsigned since, bit erases_only);
  int unsigned found;
  found = 0;
  for (int index = chan_events.size() - 1; index >= 0; index--) begin
    if (chan_events[index].issue_cycle < since) begin
      break;
    end
    if (!erases_only || chan_events[index].cmd.op == CH_ERASE) begin
      found++;
    end
  end
  return found;
endfunction

// Poll STATUS until IDLE reads as wanted, within a limit
task automatic guide_wait_idle(bit want, longint unsigned limit, output bit ok);
  logic [31:0] status;
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  ok = 1'b0;
  while (mdn_tb_pkg::cycle - start < limit) begin
    u_fw.read_reg(RegStatus, status);
    if (((status & StatusIdle) != 0) == want) begin
      ok = 1'b1;
      return;
    end
    repeat (16) step();
  end
endtask

// With nothing offered, no channel command and no change of STATUS.IDLE or
// FREE_COUNT for a while
task automatic guide_expect_still(string what, longint unsigned cycles);
  logic [31:0] status;
  logic [31:0] free_before;
  logic [31:0] free_after;
  logic [31:0] erases_before;
  logic [31:0] erases_after;
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  u_fw.read_reg(RegFreeCount, free_before);
  u_fw.read_reg(RegNandErases, erases_before);
  while (mdn_tb_pkg::cycle - start < cycles) begin
    u_fw.read_reg(RegStatus, status);
    if ((status & StatusIdle) == 0) begin
      report_error($sformatf("tb: %s, STATUS.IDLE fell at cycle %0d (STATUS %08h)", what,
                             mdn_tb_pkg::cycle, status));
      break;
    end
    repeat (64) step();
  end
  u_fw.read_reg(RegFreeCount, free_after);
  u_fw.read_reg(RegNandErases, erases_after);
  $display("tb: %s, %0d channel commands in %0d cycles, FREE_COUNT %0d then %0d", what,
           guide_channel_commands(start, 1'b0), mdn_tb_pkg::cycle - start, free_before,
           free_after);
  if (guide_channel_commands(start, 1'b0) != 0 || erases_after != erases_before ||
      free_after != free_before) begin
    report_error($sformatf(
                 "tb: %s, %0d channel commands, NAND_ERASES %0d then %0d, FREE_COUNT %0d then %0d",
                 what, guide_channel_commands(start, 1'b0), erases_before, erases_after,
                 free_before, free_after));
  end
endtask

// A closed superblock that surely gains space by the reference model, or -1
function automatic int guide_gaining_closed();
  longint unsigned first;
  mdn_ref_gc::bounds_t limit;
  first = mdn_tb_pkg::cycle > gc_model.window ? mdn_tb_pkg::cycle - gc_model.window : 0;
  if (!gc_model.limit_bounds(first, limit)) begin
    return -1;
  end
  foreach (gc_model.sbs[sb]) begin
    mdn_ref_gc::bounds_t valid;
    int unsigned unused[$];
    if (!gc_model.closed_throughout(sb, first)) begin
      continue;
    end
    valid = gc_model.valid_bounds(sb, first, mdn_tb_pkg::cycle, unused);
    if (valid.hi <= limit.lo) begin
      return sb;
    end
  end
  return -1;
endfunction

// Closed superblocks by the reference model, closed for the whole window
function automatic int unsigned guide_closed_count();
  longint unsigned first;
  int unsigned count;
  first = mdn_tb_pkg::cycle > gc_model.window ? mdn_tb_pkg::cycle - gc_model.window : 0;
  count = 0;
  foreach (gc_model.sbs[sb]) begin
    if (gc_model.closed_throughout(sb, first)) begin
      count++;
    end
  end
  return count;
endfunction

// Without host commands and with the free count at or below GC_START, GC
// goes on while a closed superblock gains space. When it stops, STATUS.IDLE
// may rise only with GC_NO_SPACE set or nothing closed. IDLE still set from a
// quiesce counts only once a pass has had time to pick.
task automatic guide_gc_runs_on(longint unsigned window, output bit stopped);
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned start;
  bit busy_seen;
  start = mdn_tb_pkg::cycle;
  stopped = 1'b0;
  busy_seen = 1'b0;
  while (!stopped && mdn_tb_pkg::cycle - start < window) begin
    u_fw.read_reg(RegStatus, status);
    if ((status & StatusIdle) == 0) begin
      busy_seen = 1'b1;
    end else if (busy_seen || mdn_tb_pkg::cycle - start > 2 * gc_model.window) begin
      int gaining;
      u_fw.read_reg(RegFreeCount, free_count);
      gaining = guide_gaining_closed();
      stopped = 1'b1;
      $display(
          "tb: cycle %0d, GC stopped with FREE_COUNT %0d, GC_START %0d, STATUS %08h, %0d closed superblocks",
          mdn_tb_pkg::cycle, free_count, cfg.gc_start, status, guide_closed_count());
      if (free_count > cfg.gc_start) begin
        continue;
      end
      if (gaining >= 0) begin
        report_error($sformatf(
                     "tb: STATUS.IDLE set at cycle %0d without QUIESCE, FREE_COUNT %0d, GC_START %0d, while closed superblock %0d gains space",
                     mdn_tb_pkg::cycle, free_count, cfg.gc_start, gaining));
      end
      if ((status & StatusGcNoSpace) == 0 && guide_closed_count() != 0) begin
        report_error($sformatf(
                     "tb: STATUS.IDLE set at cycle %0d without QUIESCE or GC_NO_SPACE, FREE_COUNT %0d, GC_START %0d, %0d superblocks closed",
                     mdn_tb_pkg::cycle, free_count, cfg.gc_start, guide_closed_count()));
      end
    end
    repeat (32) step();
  end
endtask

// GC_START at the superblock count (the proof build's reset value): GC runs
// with no host command while a victim gains space, and CTRL.QUIESCE stops it.
// At the top of its range (the superblock count less 4), with GC_THRESHOLD at
// GC_START, GC stops once the free count has passed GC_START.
task automatic test_gc_start_range();
  localparam int unsigned Capacity = 160;
  logic [31:0] value;
  logic [31:0] status;
  longint unsigned start;
  int unsigned victims;
  bit stopped;
  bit ok;
  gc_world(Capacity, 0, NumBlocks);
  reset_dut();
  u_fw.read_reg(RegGcStart, value);
  expect_reg("GC_START after reset", value, GcStartReset);
  if (value != NumBlocks) begin
    report_error($sformatf("tb: GC_START resets to %0d, the proof build has %0d superblocks",
                           value, NumBlocks));
  end
  u_fw.read_reg(RegGcThreshold, value);
  expect_reg("GC_THRESHOLD after reset", value, GcThresholdReset);
  start_drive();
  u_host.quiet = 1'b1;

  // Fill the drive and overwrite part of it, so that closed superblocks hold stale units
  write_range(0, Capacity);
  drain(400_000);
  for (int unsigned round = 0; round < Capacity; round += 4) begin
    u_host.write($urandom_range(Capacity - 4), 4);
  end
  drain(400_000);
  u_fw.read_reg(RegFreeCount, value);
  $display("tb: cycle %0d, host commands done, FREE_COUNT %0d, %0d victims so far",
           mdn_tb_pkg::cycle, value, gc_model.picks.size());

  // No host command: GC runs while a victim gains space
  victims = gc_model.picks.size();
  guide_gc_runs_on(400_000, stopped);
  $display("tb: %0d victims picked without host commands", gc_model.picks.size() - victims);
  if (gc_model.picks.size() == victims) begin
    report_error("tb: GC picked no victim without host commands at GC_START of the superblock count");
  end

  // Stale units again, and QUIESCE while a victim is in flight: IDLE rises, then nothing moves
  victims = gc_model.picks.size();
  for (int unsigned round = 0; round < Capacity; round += 4) begin
    u_host.write($urandom_range(Capacity - 4), 4);
  end
  drain(400_000);
  start = mdn_tb_pkg::cycle;
  while (gc_model.victims_erased() == gc_model.picks.size() && mdn_tb_pkg::cycle - start < 100_000) begin
    step();
  end
  if (gc_model.victims_erased() == gc_model.picks.size()) begin
    report_error("tb: no victim in flight to quiesce");
  end
  $display("tb: cycle %0d, quiesce with %0d victims in flight", mdn_tb_pkg::cycle,
           gc_model.picks.size() - gc_model.victims_erased());
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  guide_wait_idle(1'b1, 300_000, ok);
  if (!ok) begin
    report_error("tb: STATUS.IDLE not set within 300,000 cycles of QUIESCE");
    return;
  end
  if (gc_model.victims_erased() != gc_model.picks.size()) begin
    report_error($sformatf("tb: STATUS.IDLE set with %0d victims not erased",
                           gc_model.picks.size() - gc_model.victims_erased()));
  end
  guide_expect_still("quiesced at GC_START of the superblock count", 30_000);
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  guide_gc_runs_on(200_000, stopped);
  read_all(Capacity);

  // Stop, disable and set both thresholds to the top of their ranges
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  guide_wait_idle(1'b1, 300_000, ok);
  if (!ok) begin
    report_error("tb: STATUS.IDLE not set within 300,000 cycles of the second QUIESCE");
    return;
  end
  enable_allowed = 1'b0;
  u_fw.write_reg(RegCtrl, CtrlQuiesce);
  cfg.gc_start = NumBlocks - 4;
  cfg.gc_threshold = NumBlocks - 4;
  u_fw.write_reg(RegGcStart, cfg.gc_start);
  u_fw.write_reg(RegGcThreshold, cfg.gc_threshold);
  u_fw.read_reg(RegGcStart, value);
  expect_reg("GC_START written while disabled", value, cfg.gc_start);
  enable_allowed = 1'b1;
  quiesced = 1'b0;
  u_fw.enable();

  // Keep 40 LBAs and overwrite them through the credit throttle
  u_host.trim(40, Capacity - 40);
  for (int unsigned round = 0; round < 4 * 40; round += 4) begin
    u_host.write($urandom_range(36), 4);
  end
  drain(600_000);
  read_all(Capacity);

  // GC must stop once the free count is above GC_START
  start = mdn_tb_pkg::cycle;
  ok = 1'b0;
  while (!ok && mdn_tb_pkg::cycle - start < 400_000) begin
    u_fw.read_reg(RegFreeCount, value);
    u_fw.read_reg(RegStatus, status);
    ok = value > cfg.gc_start && (status & StatusIdle) != 0;
    repeat (64) step();
  end
  $display("tb: cycle %0d, FREE_COUNT %0d, STATUS %08h, %0d victims in all", mdn_tb_pkg::cycle,
           value, status, gc_model.picks.size());
  if (!ok) begin
    report_error($sformatf(
                 "tb: with 40 LBAs stored the free count did not pass GC_START %0d with the block idle",
                 cfg.gc_start));
    return;
  end
  guide_expect_still("FREE_COUNT above GC_START", 40_000);
  guide_check_host_commands();
  gc_checkpoint(Capacity);
endtask

// Reads and trims of more than one unit, which hold one of the 32 counters
function automatic bit guide_is_multi(host_cmd_t cmd);
  return (cmd.op == HOST_READ || cmd.op == HOST_TRIM) && cmd.count > 1;
endfunction

// Cycles the last completion of a command may trail its stop of counting
function automatic longint unsigned guide_trail(host_cmd_t cmd);
  return cmd.op == HOST_READ ? GuideReadTrail : GuideTrimTrail;
endfunction

// Accepted multi-unit commands whose counter is surely held at a cycle: taken
// before it, and completed too late for a stop before it. Rejected commands
// are left out, because the guide does not say whether they hold a counter.
function automatic int unsigned guide_surely_counting(longint unsigned at, mdn_ref_cmd except);
  int unsigned count;
  count = 0;
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    entry = model.commands[index];
    if (entry == except || entry.rejected || !guide_is_multi(entry.cmd) ||
        entry.accept_cycle >= at) begin
      continue;
    end
    if (!entry.completed || entry.complete_cycle > at + guide_trail(entry.cmd) + 1) begin
      count++;
    end
  end
  return count;
endfunction

// Multi-unit commands held at the port: first cycle offered and cycle taken
typedef struct {
  longint unsigned offered;
  longint unsigned taken;
} guide_hold_t;

guide_hold_t guide_holds[$];

task automatic guide_watch_holds();
  fork
    begin
      longint unsigned offered;
      bit waiting;
      waiting = 1'b0;
      forever begin
        @(posedge clk);
        if (!rst_n || !host_cmd_valid || !guide_is_multi(host_cmd)) begin
          waiting = 1'b0;
        end else if (host_cmd_ready) begin
          if (waiting && mdn_tb_pkg::cycle - offered > 1) begin
            guide_holds.push_back('{offered: offered, taken: mdn_tb_pkg::cycle});
          end
          waiting = 1'b0;
        end else if (!waiting) begin
          waiting = 1'b1;
          offered = mdn_tb_pkg::cycle;
        end
      end
    end
  join_none
endtask

// Every multi-unit command was taken with a counter that could be free. A
// hold can also come from the write queue or window, which the guide lets
// hold later commands, so only the directed case checks when a hold ends.
task automatic guide_check_counters(output int unsigned long_holds);
  int unsigned worst;
  long_holds = 0;
  worst = 0;
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    int unsigned counting;
    entry = model.commands[index];
    if (!guide_is_multi(entry.cmd)) begin
      continue;
    end
    counting = guide_surely_counting(entry.accept_cycle, entry);
    if (counting > worst) begin
      worst = counting;
    end
    if (counting >= GuideMultiUnitLimit) begin
      report_error($sformatf(
                   "tb: %s taken at cycle %0d while %0d multi-unit commands surely still counted",
                   entry.describe(), entry.accept_cycle, counting));
    end
  end
  foreach (guide_holds[index]) begin
    if (guide_holds[index].taken - guide_holds[index].offered >= 100) begin
      long_holds++;
    end
  end
  $display("tb: %0d multi-unit commands held at the port, %0d of them for 100 cycles or more, at most %0d surely counting at an acceptance",
           guide_holds.size(), long_holds, worst);
endtask

// 32 slow multi-unit reads hold every counter: single-unit commands, writes
// and flushes still pass, a 33rd multi-unit read waits until one stops, and
// random traffic never has a command taken while 32 surely count
task automatic test_multi_unit_limit();
  localparam int unsigned Mapped = 128;
  mdn_ref_cmd held[$];
  mdn_ref_cmd entry;
  longint unsigned start;
  longint unsigned first_done;
  int unsigned long_holds;
  new_world(small_capacity());
  bring_up();
  guide_watch_holds();
  write_range(0, Mapped);
  u_host.flush();
  drain();
  u_host.quiet = 1'b1;

  // Slow NAND reads keep 32 two-unit reads counting
  chan_knobs.latency(6000, 6000, 60, 200);
  for (int unsigned index = 0; index < GuideMultiUnitLimit; index++) begin
    u_host.issue(HOST_READ, index * 4, 2, entry);
    held.push_back(entry);
  end
  $display("tb: cycle %0d, %0d two-unit reads in flight", mdn_tb_pkg::cycle, held.size());

  // Commands that need no counter pass at once
  begin
    mdn_ref_cmd passing[$];
    u_host.issue(HOST_READ, 200, 1, entry);
    passing.push_back(entry);
    u_host.issue(HOST_WRITE, 140, 8, entry);
    passing.push_back(entry);
    u_host.issue(HOST_FLUSH, 0, 0, entry);
    passing.push_back(entry);
    u_host.issue(HOST_TRIM, 150, 1, entry);
    passing.push_back(entry);
    start = mdn_tb_pkg::cycle;
    u_host.issue(HOST_READ, 160, 2, entry);
    $display("tb: cycle %0d, the 33rd two-unit read was taken after %0d cycles",
             mdn_tb_pkg::cycle, mdn_tb_pkg::cycle - start);
    drain(400_000);
    first_done = '1;
    foreach (held[index]) begin
      if (held[index].complete_cycle < first_done) begin
        first_done = held[index].complete_cycle;
      end
    end
    foreach (passing[index]) begin
      $display("tb: %s taken at cycle %0d with %0d multi-unit commands surely counting",
               passing[index].describe(), passing[index].accept_cycle,
               guide_surely_counting(passing[index].accept_cycle, null));
      if (guide_surely_counting(passing[index].accept_cycle, null) != GuideMultiUnitLimit) begin
        report_error($sformatf("tb: %s was not offered while all 32 counters were surely held",
                               passing[index].describe()));
      end
      if (passing[index].accept_cycle > held[$].accept_cycle + 40 * (index + 1)) begin
        report_error($sformatf("tb: %s waited at the port while 32 multi-unit reads counted",
                               passing[index].describe()));
      end
    end
    $display("tb: 33rd read taken at cycle %0d, first of the 32 completed at %0d",
             entry.accept_cycle, first_done);

    // It stopped counting at least one cycle before its completion left, and the free
    // counters are a register in front of the port, so the 33rd is taken no later
    // than that completion (front end unit guide)
    if (entry.accept_cycle < first_done - GuideReadTrail) begin
      report_error($sformatf("tb: the 33rd multi-unit read was taken at cycle %0d, %0d cycles before the first of the 32 completed",
                             entry.accept_cycle, first_done - entry.accept_cycle));
    end
    if (entry.accept_cycle > first_done) begin
      report_error($sformatf("tb: the 33rd multi-unit read was taken at cycle %0d, after the first of the 32 completed at %0d",
                             entry.accept_cycle, first_done));
    end
  end

  // Random traffic with slow reads and trims behind slow writes, and rejections
  chan_knobs.latency(1000, 2000, 600, 1200);
  for (int unsigned index = 0; index < 150; index++) begin
    int unsigned pick;
    int unsigned count;
    int unsigned lba;
    pick = $urandom_range(99);
    count = $urandom_range(4, 2);
    if (pick < 45) begin
      u_host.read($urandom_range(Mapped - count), count);
    end else if (pick < 55) begin
      lba = Mapped + $urandom_range(Mapped - 4);
      u_host.write(lba, 4);
      u_host.trim(lba + $urandom_range(1), $urandom_range(3, 2));
    end else if (pick < 63) begin
      u_host.read($urandom_range(cfg.capacity - 1), 1);
    end else if (pick < 73) begin
      u_host.write(Mapped + $urandom_range(Mapped - count), count);
    end else if (pick < 75) begin
      u_host.flush();
    end else if (pick < 85) begin
      u_host.issue(pick < 80 ? HOST_READ : HOST_TRIM, cfg.capacity - 1, count, entry, -1,
                   20'h0_2000);
    end else begin
      u_host.read(Mapped + $urandom_range(Mapped - count), count);
    end
    if (index % 50 == 49) begin
      $display("tb: cycle %0d, %0d random commands sent, %0d outstanding", mdn_tb_pkg::cycle,
               index + 1, u_host.outstanding());
    end
  end
  drain(600_000);
  guide_check_counters(long_holds);
  if (long_holds < 5) begin
    report_error($sformatf("tb: only %0d multi-unit commands waited 100 cycles at the port, the limit was hardly reached",
                           long_holds));
  end
  guide_check_host_commands();
  chan_knobs.latency(20, 60, 60, 200);
  read_all(cfg.capacity);
  checkpoint(cfg.capacity);
endtask

// Information word of a page address: die in [29:22], block in [21:10] and
// page in [9:0] (Error log)
function automatic logic [31:0] guide_page_info(int unsigned die, int unsigned block,
                                               int unsigned page);
  return (32'(die) << 22) | (32'(block) << 10) | 32'(page);
endfunction

// Expected entries of one source and code, taken off one by one as the log shows them
typedef struct {
  logic [3:0]  src;
  logic [3:0]  code;
  logic [31:0] info;
  string       what;
} guide_entry_t;

// Match the log against the expected entries: each entry once, and nothing else
function automatic void guide_match_log(guide_entry_t expected[$]);
  bit used[int unsigned];
  foreach (u_fw.log_entries[index]) begin
    bit found;
    found = 1'b0;
    foreach (expected[position]) begin
      if (!used.exists(position) && expected[position].src == u_fw.log_entries[index].src &&
          expected[position].code == u_fw.log_entries[index].code &&
          expected[position].info == u_fw.log_entries[index].info) begin
        used[position] = 1'b1;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      report_error($sformatf("tb: error-log entry source %0d code %0d info %08h matches no event",
                             u_fw.log_entries[index].src, u_fw.log_entries[index].code,
                             u_fw.log_entries[index].info));
    end
  end
  foreach (expected[position]) begin
    if (!used.exists(position)) begin
      report_error($sformatf("tb: no error-log entry source %0d code %0d info %08h for %s",
                             expected[position].src, expected[position].code,
                             expected[position].info, expected[position].what));
    end
  end
  $display("tb: %0d error-log entries checked against %0d expected", u_fw.log_entries.size(),
           expected.size());
endfunction

// Wait for a number of channel commands of one kind with one status since a point
task automatic guide_wait_events(int unsigned first_event, mdn_pkg::chan_op_e op,
                                 mdn_pkg::chan_status_e status, int unsigned count,
                                 longint unsigned limit, string what);
  longint unsigned start;
  int unsigned found;
  start = mdn_tb_pkg::cycle;
  do begin
    found = 0;
    for (int unsigned index = first_event; index < chan_events.size(); index++) begin
      if (chan_events[index].done && chan_events[index].cmd.op == op &&
          chan_events[index].status == status) begin
        found++;
      end
    end
    if (found >= count) begin
      return;
    end
    repeat (16) step();
  end while (mdn_tb_pkg::cycle - start < limit);
  report_error($sformatf("tb: %0d of %0d %s within %0d cycles", found, count, what, limit));
endtask

// Error-log information words of the codes that the ports can provoke: a
// data program failure, an erase failure, a parity program failure with and
// without a held slot, uncorrectable reads with and without a rebuild, and a
// completion on an idle way
task automatic test_error_info();
  guide_entry_t expected[$];
  mdn_tb_nand::location_t where;
  mdn_tb_nand::location_t other;
  int unsigned first_event;
  int unsigned parity_failures;
  int unsigned lost_lba;
  int unsigned read_lba;
  int unsigned given_up_handle;
  int unsigned axi_entries;
  longint unsigned given_up_at;
  mdn_tb_chan_event given_up;
  gc_world(256, 0, 0);
  bring_up();
  u_host.quiet = 1'b1;

  // Superblock 0 full and superblock 1 begun
  write_range(0, 100);
  u_host.flush();
  drain();

  // A data program on die 2 of superblock 1 fails, and the erase of die 3 of the
  // flagged superblock fails
  first_event = chan_events.size();
  flash.program_fails_on_die[2] = 1;
  flash.erase_fail_at[mdn_tb_nand::key(3, 1, 0)] = 1'b1;
  write_range(100, 24);
  u_host.flush();
  drain();
  guide_wait_events(first_event, CH_PROGRAM, CST_PROG_FAIL, 1, 100_000, "failed programs");
  guide_wait_events(first_event, CH_ERASE, CST_ERASE_FAIL, 1, 200_000, "failed erases");
  repeat (2000) step();
  u_fw.read_log();

  // Two parity programs fail. Slow reads keep GC from erasing the superblock of the
  // first before the second, so the first holds its slot.
  chan_knobs.latency(20_000, 20_000, 60, 200);
  chan_knobs.parity_program_fails = 2;
  write_range(124, 36);
  u_host.flush();
  guide_wait_events(first_event, CH_PROGRAM, CST_PROG_FAIL, 3, 200_000, "failed programs");
  chan_knobs.latency(20, 60, 60, 200);
  drain(400_000);
  u_fw.read_log();

  // Every parity read of the first beat of the next host handle fails, four attempts in
  // all, so its stripe is left without parity and error 9 has no die
  stripes.skip_unprotected = 1'b1;
  foreach (gc_model.sbs[sb]) begin
    gc_model.sbs[sb].flag_maybe = 1'b1;
  end
  given_up_handle = u_host.handle_base + u_host.handle_cursor;
  buf_knobs.read_error_count_at[buffer.addr_of(given_up_handle, 0)] = 4;
  given_up_at = mdn_tb_pkg::cycle;
  begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_WRITE, 160, 1, entry);
    if (entry == null || entry.cmd.handle != given_up_handle) begin
      report_error($sformatf("tb: the write took handle %05h, not %05h",
                             entry == null ? 0 : entry.cmd.handle, given_up_handle));
    end
  end
  write_range(161, 11);
  u_host.flush();
  drain();
  repeat (2000) step();
  u_fw.read_log();
  given_up = null;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle >= given_up_at && chan_events[index].kind == mdn_tb_chan_event::KIND_DATA &&
        chan_events[index].cmd.handle[0] == given_up_handle) begin
      given_up = chan_events[index];
    end
  end
  if (given_up == null || buf_knobs.read_error_count_at.num() != 0) begin
    report_error($sformatf("tb: the write of handle %05h was not programmed, or %0d parity read faults are left",
                           given_up_handle, buf_knobs.read_error_count_at.num()));
  end else begin
    expected.push_back('{src: ERR_SRC_ALLOC, code: ERR_UNPROTECTED,
                         info: guide_page_info(0, given_up.cmd.block, given_up.cmd.page),
                         what: $sformatf("the parity transfer given up for handle %05h", given_up_handle)});
  end

  // One uncorrectable sector that its stripe rebuilds, then a read whose stripe has
  // a second uncorrectable member
  read_lba = 5;
  void'(lba_where(read_lba, where));
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  u_host.read(read_lba, 1);
  drain();
  flash.read_uncorr_at.delete();
  lost_lba = 0;
  for (int unsigned lba = 0; lba < 100 && lost_lba == 0; lba++) begin
    if (!lba_where(lba, other)) begin
      continue;
    end
    if (other.block == where.block && other.page == where.page && other.die != where.die) begin
      lost_lba = lba;
    end
  end
  if (lost_lba == 0) begin
    report_error("tb: no LBA in another member of the stripe of LBA 5");
  end else begin
    flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'hF;
    flash.read_uncorr_at[mdn_tb_nand::key(other.die, other.block, other.page)] = 4'hF;
    model.unreadable[lost_lba] = 1'b1;
    u_host.read(lost_lba, 1);
    drain();
    flash.read_uncorr_at.delete();
    model.unreadable.delete();
    expected.push_back('{src: ERR_SRC_RECON, code: ERR_UNCORR,
                         info: guide_page_info(other.die, other.block, other.page),
                         what: $sformatf("the failed reconstruction of lba %0d", lost_lba)});
  end
  u_fw.read_log();

`ifndef MDN_GATES
  // A completion on idle way 1 of channel 1
  $assertoff(0, u_dut.u_sched.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);
  chan_knobs.spurious_way = 1;
  chan_knobs.spurious_channel = 1;
  while (chan_knobs.spurious_sent == 0) begin
    step();
  end
  repeat (20) step();
  $asserton(0, u_dut.u_sched.u_core.u_issue.mdn_sched_issue_no_spurious_cpl);
  expected.push_back('{src: ERR_SRC_SCHED, code: ERR_SPURIOUS_CPL, info: 32'h11,
                       what: "the completion on idle way 1 of channel 1"});
`endif
  repeat (200) step();
  u_fw.read_log();

  // Entries expected from the channel commands
  parity_failures = 0;
  for (int unsigned index = first_event; index < chan_events.size(); index++) begin
    mdn_tb_chan_event event_entry;
    logic [31:0] page_info;
    event_entry = chan_events[index];
    page_info = guide_page_info(event_entry.die, event_entry.cmd.block, event_entry.cmd.page);
    if (event_entry.cmd.op == CH_PROGRAM && event_entry.status == CST_PROG_FAIL) begin
      expected.push_back('{src: ERR_SRC_SCHED, code: ERR_PROG_FAIL, info: page_info,
                           what: event_entry.describe()});
      if (event_entry.kind != mdn_tb_chan_event::KIND_PARITY) begin
        expected.push_back('{src: ERR_SRC_ALLOC, code: ERR_PROG_FAIL, info: page_info,
                             what: event_entry.describe()});
      end else if (parity_failures++ == 0) begin
        expected.push_back('{src: ERR_SRC_ALLOC, code: ERR_PARITY_FAIL, info: page_info,
                             what: event_entry.describe()});
      end else begin
        expected.push_back('{src: ERR_SRC_ALLOC, code: ERR_UNPROTECTED, info: page_info,
                             what: {"the second parity failure, ", event_entry.describe()}});
        if (event_entry.die == 0) begin
          report_error("tb: the second parity failure is on die 0, so bits 29:22 of error 9 are not checked");
        end
      end
    end
    if (event_entry.cmd.op == CH_ERASE && event_entry.status == CST_ERASE_FAIL) begin
      expected.push_back('{src: ERR_SRC_SCHED, code: ERR_ERASE_FAIL,
                           info: (32'(event_entry.die) << 12) | 32'(event_entry.cmd.block),
                           what: event_entry.describe()});

      // The metadata unit logs it too, as it retires the block (metadata unit guide)
      expected.push_back('{src: ERR_SRC_META, code: ERR_ERASE_FAIL,
                           info: (32'(event_entry.die) << 12) | 32'(event_entry.cmd.block),
                           what: {"the retirement after ", event_entry.describe()}});
    end
    if (event_entry.cmd.op == CH_READ && event_entry.status == CST_UNCORR) begin
      expected.push_back('{src: ERR_SRC_SCHED, code: ERR_UNCORR, info: page_info,
                           what: event_entry.describe()});
    end
  end
  if (parity_failures != 2) begin
    report_error($sformatf("tb: %0d parity programs failed, the test needs 2", parity_failures));
  end

  // The parity unit logs its failed reads with the handle (error 4, source 3). It may drop
  // entries while one waits, so their number is free.
  axi_entries = 0;
  for (int index = u_fw.log_entries.size() - 1; index >= 0; index--) begin
    if (u_fw.log_entries[index].src == ERR_SRC_PARITY && u_fw.log_entries[index].code == ERR_AXI) begin
      if (u_fw.log_entries[index].info[31] || u_fw.log_entries[index].info[29:20] != 0 ||
          u_fw.log_entries[index].info[19:0] != given_up_handle) begin
        report_error($sformatf("tb: parity AXI entry %08h, expected a read of handle %05h",
                               u_fw.log_entries[index].info, given_up_handle));
      end
      axi_entries++;
      u_fw.log_entries.delete(index);
    end
  end
  if (axi_entries == 0 || axi_entries > 4) begin
    report_error($sformatf("tb: %0d parity AXI entries for four failed reads", axi_entries));
  end
  guide_match_log(expected);
  read_all(180);
  gc_checkpoint(180);
endtask

// Read INT_STATUS and the interrupt with only DIE_FAILED enabled
task automatic guide_die_failed_bit(output bit status_bit, output bit line);
  logic [31:0] value;
  u_fw.read_reg(RegIntStatus, value);
  status_bit = (value & IntDieFailed) != 0;
  line = irq;
endtask

// INT_STATUS.DIE_FAILED stays clear when firmware declares a die failed, and
// is set with error 8 (die in [7:0]) when the failure threshold fails one
task automatic test_die_failed_irq();
  int unsigned die;
  int unsigned on_die[$];
  int unsigned first_event;
  logic [31:0] value;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  longint unsigned start;
  bit status_bit;
  bit line;
  bit ok;
  guide_entry_t expected[$];

  // Declared by firmware: no interrupt cause and no log entry, through the rebuild
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  u_fw.write_reg(RegIntStatus, 32'hFF);
  u_fw.write_reg(RegIntEnable, IntDieFailed);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  read_die_status(die, value);
  if ((value & DieStatusFailed) == 0) begin
    report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after DECLARE_FAILED", die, value));
  end
  // Watch the bit while the rebuild runs, then reset in the middle of it
  start = mdn_tb_pkg::cycle;
  while (mdn_tb_pkg::cycle - start < 30_000) begin
    guide_die_failed_bit(status_bit, line);
    if (status_bit || line) begin
      report_error($sformatf(
                   "tb: INT_STATUS.DIE_FAILED %0d and irq %0d at cycle %0d after DECLARE_FAILED",
                   status_bit, line, mdn_tb_pkg::cycle));
      break;
    end
    repeat (200) step();
  end
  read_rebuild(value, checkpoint_value, progress);
  $display("tb: cycle %0d, REBUILD_STATUS %08h, walk at %0d", mdn_tb_pkg::cycle, value, progress);
  if ((value & 32'h1) == 0 || value[15:8] != die) begin
    report_error($sformatf("tb: REBUILD_STATUS %08h, expected the rebuild of die %0d running",
                           value, die));
  end
  u_fw.read_log();
  if (u_fw.count_log(ERR_DIE_FAILED) != 0) begin
    report_error($sformatf("tb: %0d entries of error 8 for a die that firmware declared failed",
                           u_fw.count_log(ERR_DIE_FAILED)));
  end

  // Failed by the threshold: reads of a dead die fail one by one
  u_host.abort();
  reset_dut();
  u_host.resume();
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  die = data_die_of_first_superblock(2);
  u_fw.read_log();
  u_fw.log_entries.delete();
  u_fw.write_reg(RegIntStatus, 32'hFF);
  u_fw.write_reg(RegIntEnable, IntDieFailed);
  recon_model.lbas_on_die(die, rebuild_lbas(), on_die);
  first_event = chan_events.size();
  flash.die_dead[die] = 1'b1;
  recon_model.die_failed(die, mdn_tb_pkg::cycle);
  predict_reads(rebuild_lbas(), 1'b0);
  $display("tb: die %0d is dead, FAIL_THRESHOLD %0d, %0d LBAs on it", die, cfg.fail_threshold,
           on_die.size());
  for (int unsigned index = 0; index < cfg.fail_threshold; index++) begin
    guide_die_failed_bit(status_bit, line);
    read_die_status(die, value);
    if (status_bit || line || (value & DieStatusFailed) != 0 || value[15:8] != index) begin
      report_error($sformatf(
                   "tb: after %0d failed reads of die %0d, DIE_STATUS %08h, INT_STATUS.DIE_FAILED %0d, irq %0d",
                   index, die, value, status_bit, line));
    end
    rebuild_issue(HOST_READ, on_die[index * 8 % on_die.size()], 1);
    drain();
  end
  repeat (20) step();
  guide_die_failed_bit(status_bit, line);
  read_die_status(die, value);
  $display("tb: after %0d failed reads, DIE_STATUS %08h, INT_STATUS.DIE_FAILED %0d, irq %0d",
           cfg.fail_threshold, value, status_bit, line);
  if (!status_bit || !line || (value & DieStatusFailed) == 0) begin
    report_error($sformatf(
                 "tb: die %0d not failed by the threshold: DIE_STATUS %08h, INT_STATUS.DIE_FAILED %0d, irq %0d",
                 die, value, status_bit, line));
  end
  u_fw.write_reg(RegIntStatus, IntDieFailed);
  step();
  if (irq !== 1'b0) begin
    report_error("tb: irq high after INT_STATUS.DIE_FAILED was cleared");
  end
  wait_rebuilds(1, rebuild_limit(), ok);
  u_fw.read_log();

  // Error 8 names the die, and each failed read of it is error 7 with its page
  expected.push_back('{src: ERR_SRC_SCHED, code: ERR_DIE_FAILED, info: 32'(die),
                       what: "the die failed by the threshold"});
  for (int unsigned index = first_event; index < chan_events.size(); index++) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].status == CST_UNCORR) begin
      expected.push_back('{src: ERR_SRC_SCHED, code: ERR_UNCORR,
                           info: guide_page_info(chan_events[index].die,
                                                 chan_events[index].cmd.block,
                                                 chan_events[index].cmd.page),
                           what: chan_events[index].describe()});
    end
  end
  guide_match_log(expected);
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// Stripes that received a page other than parity on the channel ports, each
// use of a superblock apart, and the programs among them that are data pages
// filled out with pad units
task automatic guide_count_stripes(output int unsigned stripes, output int unsigned parity,
                                   output int unsigned padded);
  int unsigned erases[int unsigned];
  bit seen[string];
  stripes = 0;
  parity = 0;
  padded = 0;
  foreach (chan_events[index]) begin
    mdn_tb_chan_event event_entry;
    int unsigned block_use;
    string key;
    bit any_pad;
    bit any_other;
    event_entry = chan_events[index];
    if (event_entry.cmd.op == CH_ERASE) begin
      erases[event_entry.cmd.block] = erases.exists(event_entry.cmd.block) ?
          erases[event_entry.cmd.block] + 1 : 1;
      continue;
    end
    if (event_entry.cmd.op != CH_PROGRAM) begin
      continue;
    end
    if (event_entry.kind == mdn_tb_chan_event::KIND_PARITY) begin
      parity++;
      continue;
    end
    block_use = erases.exists(event_entry.cmd.block) ? erases[event_entry.cmd.block] : 0;
    key = $sformatf("%0d.%0d.%0d.%0d", event_entry.cmd.block, block_use, event_entry.cmd.page,
                    event_entry.die / GroupWidth);
    if (!seen.exists(key)) begin
      seen[key] = 1'b1;
      stripes++;
    end
    any_pad = 1'b0;
    any_other = 1'b0;
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (event_entry.cmd.handle[sector] == cfg.pad_handle) begin
        any_pad = 1'b1;
      end else begin
        any_other = 1'b1;
      end
    end
    if (any_pad && any_other && event_entry.kind != mdn_tb_chan_event::KIND_SUMMARY) begin
      padded++;
    end
  end
endtask

// Quiesce, so that every open stripe is padded and its parity issued
task automatic guide_quiesce();
  bit ok;
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  guide_wait_idle(1'b1, 400_000, ok);
  if (!ok) begin
    report_error("tb: STATUS.IDLE not set within 400,000 cycles of QUIESCE");
  end
endtask

// STRIPES_CLOSED counts the parity programs the allocator issues, one per
// stripe, also those that fail or go to a failed die, and PAD_PAGES the data
// pages filled out with pad units, not pages of pad units alone
task automatic test_event_counters();
  int unsigned stripes;
  int unsigned parity;
  int unsigned padded;
  int unsigned parity_die;
  int unsigned last_block;
  logic [31:0] closed_count;
  logic [31:0] pad_count;
  bit ok;
  rebuild_world(small_capacity());
  cfg.pad_idle = 16'd512;
  bring_up();
  u_host.quiet = 1'b1;

  // Flushes and the idle pad leave partly filled pages, and one parity program fails
  chan_knobs.parity_program_fails = 1;
  for (int unsigned round = 0; round < 12; round++) begin
    u_host.write(round * 9, $urandom_range(7, 1));
    if (round % 3 == 2) begin
      u_host.flush();
    end else if (round % 3 == 1) begin
      drain();
      repeat (1500) step();
    end
  end
  drain();
  guide_quiesce();
  guide_count_stripes(stripes, parity, padded);
  u_fw.read_reg(RegStripesClosed, closed_count);
  u_fw.read_reg(RegPadPages, pad_count);
  $display("tb: STRIPES_CLOSED %0d, PAD_PAGES %0d; on the channels %0d stripes, %0d parity programs (%0d failed), %0d data pages with pad units",
           closed_count, pad_count, stripes, parity, flash.program_failures, padded);
  expect_reg("STRIPES_CLOSED without a failed die", closed_count, stripes);
  expect_reg("PAD_PAGES", pad_count, padded);
  if (flash.program_failures != 1 || padded == 0) begin
    report_error($sformatf("tb: %0d failed programs and %0d padded data pages, the test needs 1 and some",
                           flash.program_failures, padded));
  end
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;

  // Open a stripe, then fail the die that holds its parity
  u_host.write(130, 5);
  drain();
  last_block = 0;
  parity_die = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM) begin
      last_block = chan_events[index].cmd.block;
    end
  end
  begin
    mdn_tb_nand::location_t where;
    mdn_ref_layout layout;
    sb_record_t record;
    record = bench_check.read_record(last_block);
    layout = new();
    layout.build(record.member, record.rotation);
    parity_die = layout.parity_of_group[0];
  end
  $display("tb: superblock %0d is open with its parity on die %0d", last_block, parity_die);
  declare_failed(parity_die);
  predict_reads(small_capacity(), 1'b0);
  u_host.write(140, 3);
  drain();
  wait_rebuilds(1, rebuild_limit(), ok);
  guide_quiesce();
  guide_count_stripes(stripes, parity, padded);
  u_fw.read_reg(RegStripesClosed, closed_count);
  $display("tb: STRIPES_CLOSED %0d; on the channels %0d stripes, %0d parity programs",
           closed_count, stripes, parity);
  expect_reg("STRIPES_CLOSED with a failed parity die", closed_count, stripes);
  if (stripes == parity) begin
    report_error("tb: every stripe had its parity programmed, none went to the failed die");
  end
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  rebuild_final_check(small_capacity(), ok);
endtask

// Superblock record bits as the bytes in DRAM hold them: bit n of the record
// is bit n mod 8 of byte n div 8 (DRAM layout)
function automatic logic [1023:0] guide_record_bits(int unsigned sb);
  logic [1023:0] bits;
  for (int unsigned byte_index = 0; byte_index < 128; byte_index++) begin
    logic [127:0] beat;
    beat = dram.read_beat(cfg.record_base + 40'(sb * 128 + byte_index));
    bits[byte_index*8+:8] = beat[(byte_index%16)*8+:8];
  end
  return bits;
endfunction

// Set one bit of a record in DRAM through its byte, as firmware would
function automatic void guide_set_record_bit(int unsigned sb, int unsigned bit_index);
  logic [39:0] addr;
  logic [127:0] beat;
  addr = cfg.record_base + 40'(sb * 128 + bit_index / 8);
  beat = dram.read_beat(addr);
  beat[(addr%16)*8+bit_index%8] = 1'b1;
  dram.write_beat(addr, beat, 16'(1) << (addr % 16));
endfunction

// Fields of a used superblock against its programs on the channel ports
function automatic void guide_check_record(int unsigned sb, longint unsigned since,
                                           logic [MaxDies-1:0] preset_retired,
                                           output int rotation);
  logic [1023:0] bits;
  logic [MaxDies-1:0] programmed;
  int unsigned summary_row;
  int unsigned data_pages;
  int parity_die[int unsigned];
  mdn_ref_layout layout;
  bits = guide_record_bits(sb);
  programmed = '0;
  summary_row = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle < since || chan_events[index].cmd.op != CH_PROGRAM ||
        chan_events[index].cmd.block != sb) begin
      continue;
    end
    programmed[chan_events[index].die] = 1'b1;
    if (chan_events[index].cmd.page > summary_row) begin
      summary_row = chan_events[index].cmd.page;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
      parity_die[chan_events[index].die / GroupWidth] = chan_events[index].die;
    end
  end
  data_pages = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle >= since && chan_events[index].cmd.op == CH_PROGRAM &&
        chan_events[index].cmd.block == sb && chan_events[index].cmd.page < summary_row &&
        chan_events[index].kind != mdn_tb_chan_event::KIND_PARITY) begin
      data_pages++;
    end
  end
  rotation = bits[511:507];
  $display("tb: record %0d: member %h, retired %h, rotation %0d, summary row %0d, data pages %0d, flags %02h, count %0d",
           sb, bits[768+:NumDies], bits[512+:MaxDies], bits[511:507], bits[506:497], bits[496:477],
           bits[476:469], bits[15:0]);
  if (bits[1023:768] != 256'(programmed)) begin
    report_error($sformatf("tb: record %0d member bits %h, dies programmed %h", sb,
                           bits[1023:768], programmed));
  end
  if (bits[767:512] != 256'(preset_retired)) begin
    report_error($sformatf("tb: record %0d retired bits %h, preset %h", sb, bits[767:512],
                           preset_retired));
  end
  if (bits[506:497] != summary_row) begin
    report_error($sformatf("tb: record %0d summary row %0d, last row programmed %0d", sb,
                           bits[506:497], summary_row));
  end
  if (bits[496:477] != data_pages) begin
    report_error($sformatf("tb: record %0d data pages %0d, %0d placed before its summary row", sb,
                           bits[496:477], data_pages));
  end
  if (bits[476:469] != 0 || bits[468:384] != 0 || bits[15:0] != 0) begin
    report_error($sformatf("tb: record %0d flags %02h, spare %h, unprotected count %0d, expected zero",
                           sb, bits[476:469], bits[468:384], bits[15:0]));
  end
  layout = new();
  layout.build(MaxDies'(programmed), rotation);
  foreach (parity_die[group]) begin
    if (layout.parity_of_group[group] != parity_die[group]) begin
      report_error($sformatf("tb: record %0d rotation %0d places the parity of group %0d on die %0d, it went to die %0d",
                             sb, rotation, group, layout.parity_of_group[group], parity_die[group]));
    end
  end
endfunction

// Superblock records against the fields of DRAM layout, read from the bytes
// in DRAM after TABLE_SAVE, factory bad blocks preset in the retired masks
// before TABLE_INIT and before TABLE_LOAD, and an unprotected stripe in the
// flags and the list
task automatic test_sb_record_layout();
  localparam int unsigned Capacity = 256;
  int rotation;
  int last_rotation;
  longint unsigned start;
  longint unsigned load_cycle;
  logic [1023:0] bits;
  int found;
  int unsigned parity_fails;
  int unsigned bad_sb;
  mdn_tb_chan_event first;
  mdn_tb_chan_event second;
  gc_world(Capacity, 0, 0);
  reset_dut();
  step();
  u_fw.configure();

  // A new drive with die 1 of the last superblock this test opens and die 200
  // (not in the build) of superblock 1 marked bad in the records
  bad_sb = NumBlocks > 8 ? 0 : 2;
  dram.fill(cfg.l2p_base, longint'(cfg.capacity) * 4, '1);
  dram.fill(cfg.record_base, NumBlocks * 128, '0);
  guide_set_record_bit(bad_sb, 512 + 1);
  guide_set_record_bit(1, 512 + 200);
  retired[bad_sb] = MaxDies'(1) << 1;
  retired[1] = MaxDies'(1) << 200;
  bench_check.retired = retired;
  u_fw.table_init();
  enable_allowed = 1'b1;
  u_fw.enable();
  check_pad_zeroed();
  u_host.quiet = 1'b1;

  // Two superblocks full and a third begun, closed by the quiesce of the checkpoint. A
  // superblock of the larger builds holds far more, so there the first is begun and closed.
  write_range(0, 200);
  checkpoint(Capacity);
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.block == bad_sb && chan_events[index].die == 1) begin
      report_error($sformatf("tb: command on the bad block of die 1: %s",
                             chan_events[index].describe()));
    end
  end
  if (NumBlocks > 8) begin
    guide_check_record(0, 0, retired[0], rotation);
    guide_check_record(1, 0, retired[1], rotation);
    return;
  end
  last_rotation = -1;
  for (int unsigned sb = 0; sb < 3; sb++) begin
    guide_check_record(sb, 0, retired.exists(sb) ? retired[sb] : '0, rotation);
    if (last_rotation >= 0 && rotation != (last_rotation + 1) % GroupWidth) begin
      report_error($sformatf("tb: record %0d rotation %0d after %0d at the open before", sb,
                             rotation, last_rotation));
    end
    last_rotation = rotation;
  end

  // Reset, mark die 2 of superblock 4 bad, load the saved table and write again
  reset_dut();
  step();
  u_fw.configure();
  guide_set_record_bit(4, 512 + 2);
  retired[4] = MaxDies'(1) << 2;
  bench_check.retired = retired;
  load_cycle = mdn_tb_pkg::cycle;
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  write_range(0, 100);
  u_host.flush();
  drain();
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle > load_cycle && chan_events[index].cmd.block == 4 &&
        chan_events[index].die == 2) begin
      report_error($sformatf("tb: command on the bad block of die 2 after the load: %s",
                             chan_events[index].describe()));
    end
  end
  bits = guide_record_bits(4);
  if (bits[768+2] || !bits[512+2] || bits[768+:NumDies] == '0) begin
    report_error($sformatf("tb: record 4 after the load has member bits %h and retired bits %h",
                           bits[768+:NumDies], bits[512+:NumDies]));
  end
  bits = guide_record_bits(1);
  if (!bits[512+200]) begin
    report_error("tb: the retired bit of die 200 in record 1 was not kept");
  end

  // Two parity programs fail, the second while the first holds its slot. The held stripe and
  // the second one are both listed unprotected in their record, in that order.
  chan_knobs.latency(20_000, 20_000, 60, 200);
  chan_knobs.parity_program_fails = 2;
  start = mdn_tb_pkg::cycle;
  found = -1;
  fork
    begin
      write_range(100, 40);
      u_host.flush();
    end
    begin
      while (found < 0 && mdn_tb_pkg::cycle - start < 300_000) begin
        for (int unsigned sb = 0; sb < NumBlocks && found < 0; sb++) begin
          bits = guide_record_bits(sb);
          if (bits[15:0] >= 2) begin
            found = sb;
          end
        end
        repeat (8) step();
      end
    end
  join
  parity_fails = 0;
  first = null;
  second = null;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle > start && chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].status == CST_PROG_FAIL && chan_events[index].done) begin
      parity_fails++;
      if (parity_fails == 1) begin
        first = chan_events[index];
      end
      if (parity_fails == 2) begin
        second = chan_events[index];
      end
    end
  end
  if (found < 0 || first == null || second == null) begin
    report_error($sformatf("tb: %0d parity programs failed and no record listed an unprotected stripe",
                           parity_fails));
  end else begin
    $display("tb: record %0d lists %0d unprotected stripes, flags %02h, entry 0 %04h; second parity failure %s",
             found, bits[15:0], bits[476:469], bits[31:16], second.describe());
    if (found != second.cmd.block || first.cmd.block != second.cmd.block ||
        bits[15:0] != 2 || bits[476:469] != 8'h01 ||
        bits[31:16] != {6'(first.die / GroupWidth), 10'(first.cmd.page)} ||
        bits[47:32] != {6'(second.die / GroupWidth), 10'(second.cmd.page)} ||
        bits[468:384] != 0) begin
      report_error($sformatf(
                   "tb: record %0d has count %0d, flags %02h, entries %04h %04h, spare %h; expected superblock %0d, count 2, flags 01, group %0d row %0d then group %0d row %0d",
                   found, bits[15:0], bits[476:469], bits[31:16], bits[47:32], bits[468:384],
                   second.cmd.block, first.die / GroupWidth, first.cmd.page,
                   second.die / GroupWidth, second.cmd.page));
    end
  end
  chan_knobs.latency(20, 60, 60, 200);
  drain(400_000);
  read_all(Capacity);
  gc_checkpoint(Capacity);
endtask

// Processes of these tests, after those of the other tests so that their
// random streams stay as they were
`define MDN_TB_GUIDE_TEST(NAME) \
  initial begin \
    wait (test_chosen); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`MDN_TB_GUIDE_TEST(status_reset)
`MDN_TB_GUIDE_TEST(gc_start_range)
`MDN_TB_GUIDE_TEST(multi_unit_limit)
`MDN_TB_GUIDE_TEST(error_info)
`MDN_TB_GUIDE_TEST(die_failed_irq)
`MDN_TB_GUIDE_TEST(event_counters)
`MDN_TB_GUIDE_TEST(sb_record_layout)

`undef MDN_TB_GUIDE_TEST
