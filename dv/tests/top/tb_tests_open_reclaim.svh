// Superblocks left open by a reset without quiesce, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned ReclaimLbas = 80;
localparam int unsigned ReclaimWriteUnits = 8;
localparam int unsigned ReclaimInFlight = 16;

// No command completes or is taken for this long while commands wait: a hang. It is 25 times
// the longest program, more than GC needs to relocate and erase a victim.
localparam int unsigned ReclaimStallCycles = 150_000;

// Longest waits past the traffic time for a reset point with few credits left for after the
// load, and then for any
localparam int unsigned ReclaimLeanCycles = 1_200_000;
localparam int unsigned ReclaimSteerCycles = 200_000;

string reclaim_phase;
bit reclaim_watching;
bit reclaim_halted;
bit reclaim_left_open[int unsigned];

// Write LBAs in order, eight at a time
task automatic reclaim_write_pass(int unsigned first, int unsigned count);
  for (int unsigned lba = first; lba < first + count && !reclaim_halted;
       lba += ReclaimWriteUnits) begin
    u_host.write(lba, first + count - lba < ReclaimWriteUnits ? first + count - lba :
                                                               ReclaimWriteUnits);
  end
endtask

// A write in flight covers one of the LBAs
function automatic bit reclaim_write_covers(int unsigned lba, int unsigned units,
                                            longint unsigned before_serial);
  foreach (model.in_flight[tag]) begin
    mdn_ref_cmd entry;
    entry = model.in_flight[tag];
    if (entry.cmd.op == HOST_WRITE && entry.serial < before_serial &&
        entry.cmd.lba < lba + units && lba < entry.cmd.lba + entry.cmd.count) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Trims in flight behind a write of one of their LBAs
function automatic int unsigned reclaim_trims_behind_writes();
  int unsigned total;
  total = 0;
  foreach (model.in_flight[tag]) begin
    mdn_ref_cmd entry;
    entry = model.in_flight[tag];
    if (entry.cmd.op == HOST_TRIM &&
        reclaim_write_covers(entry.cmd.lba, entry.cmd.count, entry.serial)) begin
      total++;
    end
  end
  return total;
endfunction

// Random writes, trims and reads with at most 16 commands in flight, until save_reset_stop is
// set. Writes and trims cover LBAs 0 to 79, and half of the reads go anywhere below CAPACITY.
task automatic reclaim_traffic();
  int unsigned sent;
  save_reset_running = 1'b1;
  sent = 0;
  while (!save_reset_stop) begin
    int unsigned units;
    int unsigned lba;
    int unsigned pick;
    units = $urandom_range(4, 1);
    pick  = $urandom_range(99);
    if (pick < 85) begin
      lba = $urandom_range(ReclaimLbas - units);
    end else begin
      lba = $urandom_range(cfg.capacity - units);
    end

    // Wait for room, and keep at most two trims behind writes of their LBAs (interface guide,
    // Host command port)
    while (!save_reset_stop && u_host.outstanding() >= ReclaimInFlight) begin
      step();
    end
    while (!save_reset_stop && pick >= 60 && pick < 70 &&
           reclaim_write_covers(lba, units, '1) && reclaim_trims_behind_writes() >= 2) begin
      step();
    end
    if (save_reset_stop) begin
      break;
    end

    if (pick < 60) begin
      u_host.write(lba, units);
    end else if (pick < 70) begin
      u_host.trim(lba, units);
    end else begin
      u_host.read(lba, units);
    end
    sent++;
    if (sent % 100 == 0) begin
      $display("tb: cycle %0d, %0d commands sent, %0d in flight", mdn_tb_pkg::cycle, sent,
               u_host.outstanding());
    end
    repeat ($urandom_range(60)) step();
  end
  save_reset_running = 1'b0;
endtask

// Superblocks of one state in the table image in DRAM, which the block keeps current from the
// save on
function automatic string reclaim_image(sb_state_e state, ref bit blocks[int unsigned]);
  string names;
  blocks.delete();
  names = "";
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    if (bench_check.read_table_entry(sb).state == state) begin
      blocks[sb] = 1'b1;
      names = {names, $sformatf(" %0d", sb)};
    end
  end
  return names == "" ? " none" : names;
endfunction

// Superblocks whose first row took a host data program after the save and which have not
// been erased since, from the channel commands issued after the last call
int unsigned reclaim_scanned;
bit reclaim_host_opened[int unsigned];

function automatic void reclaim_scan(longint unsigned save_end);
  while (reclaim_scanned < chan_events.size()) begin
    mdn_tb_chan_event entry;
    entry = chan_events[reclaim_scanned];
    reclaim_scanned++;
    if (entry.cmd.op == CH_ERASE) begin
      reclaim_host_opened.delete(entry.cmd.block);
    end else if (entry.cmd.op == CH_PROGRAM && entry.cmd.page == 0 &&
                 entry.kind == mdn_tb_chan_event::KIND_DATA && entry.issue_cycle > save_end) begin
      reclaim_host_opened[entry.cmd.block] = 1'b1;
    end
  end
endfunction

// The image holds two open superblocks or more, and the host stream opened one of them after
// the save
function automatic bit reclaim_reset_point(longint unsigned save_end);
  bit open[int unsigned];
  reclaim_scan(save_end);
  void'(reclaim_image(SB_OPEN, open));
  if (open.num() < 2) begin
    return 1'b0;
  end
  foreach (open[sb]) begin
    if (reclaim_host_opened.exists(sb)) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Credits that the victims of the image would grant after a load. Each closed or relocating
// superblock grants its data units less its valid count, which the load counts from the L2P
// table in DRAM (interface guide, Reset and Garbage collection).
function automatic int unsigned reclaim_load_credits(int unsigned superblock_units);
  int unsigned named[int unsigned];
  int unsigned total;
  for (int unsigned lba = 0; lba < cfg.capacity; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    entry = bench_check.l2p_entry(lba);
    where = l2p_entry_t'(entry);
    if (entry != L2pUnmapped && entry != L2pLost) begin
      named[where.block] = named.exists(where.block) ? named[where.block] + 1 : 1;
    end
  end
  total = 0;
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    sb_state_e state;
    state = bench_check.read_table_entry(sb).state;
    if (state inside {SB_CLOSED, SB_RELOCATING} && !named.exists(sb)) begin
      total += superblock_units;
    end else if (state inside {SB_CLOSED, SB_RELOCATING} && named[sb] < superblock_units) begin
      total += superblock_units - named[sb];
    end
  end
  return total;
endfunction

// Report a phase that cannot go on, with the state of the block, and end the test. The test
// stops sending commands first, so that refusals do not pile up while the report is read.
task automatic reclaim_stop(string what);
  logic [31:0] status;
  logic [31:0] free_count;
  bit closed[int unsigned];
  bit open[int unsigned];
  string closed_names;
  string open_names;
  save_reset_stop = 1'b1;
  reclaim_halted = 1'b1;
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  closed_names = reclaim_image(SB_CLOSED, closed);
  open_names = reclaim_image(SB_OPEN, open);
  report_error($sformatf(
               "tb: cycle %0d, %s: %s (STATUS %03h, CREDIT_WAIT %0d, SB_WAIT %0d, GC_NO_SPACE %0d, FREE_COUNT %0d, open in the image:%s, closed:%s)",
               mdn_tb_pkg::cycle, reclaim_phase, what, status, (status & StatusCreditWait) != 0,
               (status & StatusSbWait) != 0, (status & StatusGcNoSpace) != 0, free_count,
               open_names, closed_names));
  u_host.report_stuck();
  finish_test();
endtask

// End the test at the first write or flush refused for want of space, and when commands wait
// and none is taken or completes for ReclaimStallCycles
task automatic reclaim_watch();
  int unsigned last_completed;
  int unsigned last_sent;
  int unsigned refusals;
  longint unsigned since;
  last_completed = u_host.completed;
  last_sent = u_host.sent;
  refusals = u_host.no_space_refusals.size();
  since = mdn_tb_pkg::cycle;
  while (reclaim_watching) begin
    step();
    if (u_host.no_space_refusals.size() != refusals) begin
      reclaim_stop($sformatf("%s completed with status no space",
                             u_host.no_space_refusals[refusals].describe()));
    end
    if (mdn_tb_pkg::cycle % 1_000 != 0) begin
      continue;
    end
    if (u_host.completed != last_completed || u_host.sent != last_sent ||
        (u_host.outstanding() == 0 && !host_cmd_valid)) begin
      last_completed = u_host.completed;
      last_sent = u_host.sent;
      since = mdn_tb_pkg::cycle;
    end else if (mdn_tb_pkg::cycle - since > ReclaimStallCycles) begin
      string held;
      held = "";
      if (host_cmd_valid) begin
        held = " and one held at the port";
      end
      reclaim_stop($sformatf("%0d commands in flight%s and none taken or completed since cycle %0d",
                             u_host.outstanding(), held, since));
    end
  end
endtask

task automatic reclaim_flush();
  if (!reclaim_halted) begin
    u_host.flush();
  end
endtask

// Wait until every command has completed; the watcher ends a hang
task automatic reclaim_drain();
  while (u_host.busy()) begin
    step();
  end
  $display("tb: cycle %0d, %s done", mdn_tb_pkg::cycle, reclaim_phase);
endtask

// Random traffic with GC relocating, a clean and a save under it, and a reset without quiesce
// at a point where the host stream holds a superblock opened after the save beside another
// open one, so that the load leaves two superblocks or more open. After the load every LBA is
// read against the values the reference model allows, and writes of LBAs 0 to 79 and a flush
// must complete with status ok. Overwrites of those LBAs, more units than all the superblocks
// hold, must then complete with status ok too, after the data of the superblocks left open
// has been overwritten.
task automatic test_reset_open_reclaim();
  longint unsigned clean_cycle;
  longint unsigned save_end;
  longint unsigned load_cycle;
  longint unsigned start;
  int unsigned delay;
  int unsigned target;
  int unsigned written;
  int unsigned passes;
  int unsigned superblock_units;
  logic [31:0] free_count;
  string names;
  new_world(small_capacity());
  cfg.gc_threshold = 4;
  cfg.gc_start = 4;
  chan_knobs.latency(chan_knobs.read_latency_min, chan_knobs.read_latency_max, 2_000, 6_000);
  bring_up();
  u_host.quiet = 1'b1;
  reclaim_halted = 1'b0;
  reclaim_watching = 1'b1;
  fork
    reclaim_watch();
  join_none

  // Fill LBAs 0 to 79
  reclaim_phase = "first writes";
  reclaim_write_pass(0, ReclaimLbas);
  reclaim_drain();

  // Traffic, then the clean and the save under it
  reclaim_phase = "traffic before the reset";
  save_reset_stop = 1'b0;
  fork
    reclaim_traffic();
  join_none
  delay = $urandom_range(20_000, 5_000);
  $display("tb: cycle %0d, traffic started, clean in %0d cycles", mdn_tb_pkg::cycle, delay);
  repeat (delay) step();
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();
  save_end = mdn_tb_pkg::cycle;
  delay = $urandom_range(60_000, 20_000);
  $display("tb: cycle %0d, save ended (clean from cycle %0d), reset in %0d cycles or later",
           mdn_tb_pkg::cycle, clean_cycle, delay);
  repeat (delay) step();

  // Reset once the host stream holds a superblock opened after the save beside another open
  // one. For ReclaimLeanCycles the reset waits for such a point where the victims left for
  // after the load grant fewer credits than one superblock holds, so that the host stream
  // cannot fill and close a superblock on them alone, and then takes the first point.
  superblock_units = units_per_superblock();
  reclaim_scanned = 0;
  reclaim_host_opened.delete();
  start = mdn_tb_pkg::cycle;
  forever begin
    bit point;
    point = reclaim_reset_point(save_end);
    if (point && (mdn_tb_pkg::cycle - start >= ReclaimLeanCycles ||
                  reclaim_load_credits(superblock_units) < superblock_units)) begin
      break;
    end
    if (mdn_tb_pkg::cycle - start >= ReclaimLeanCycles + ReclaimSteerCycles) begin
      pair_not_reached($sformatf(
                       "no superblock that the host stream opened after the save was open in the image beside another within %0d cycles",
                       ReclaimLeanCycles + ReclaimSteerCycles));
      break;
    end
    repeat (64) step();
  end
  names = reclaim_image(SB_OPEN, reclaim_left_open);
  $display("tb: cycle %0d, reset point reached after %0d more cycles, open in the image:%s, %0d credits left for after the load",
           mdn_tb_pkg::cycle, mdn_tb_pkg::cycle - start, names,
           reclaim_load_credits(superblock_units));
  reclaim_phase = "reset and load";
  save_reset_reload(clean_cycle);
  load_cycle = mdn_tb_pkg::cycle;
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, loaded, FREE_COUNT %0d, %0d superblocks left open by the reset",
           mdn_tb_pkg::cycle, free_count, reclaim_left_open.num());

  // Every LBA against the values the reference model allows
  reclaim_phase = "reads of every LBA after the load";
  read_all(cfg.capacity);
  reclaim_drain();

  // Writes of LBAs 0 to 79 and a flush
  reclaim_phase = "writes of LBAs 0 to 79 and the flush after the load";
  reclaim_write_pass(0, ReclaimLbas);
  reclaim_flush();
  reclaim_drain();

  // Overwrites past what the superblocks hold
  reclaim_phase = "overwrites past the space of every superblock";
  target = NumBlocks * superblock_units;
  written = 0;
  passes = 0;
  while (written < target && !reclaim_halted) begin
    reclaim_write_pass(0, ReclaimLbas);
    written += ReclaimLbas;
    passes++;
    $display("tb: cycle %0d, overwrite pass %0d sent, %0d of %0d units", mdn_tb_pkg::cycle,
             passes, written, target);
  end
  reclaim_flush();
  reclaim_drain();
  foreach (reclaim_left_open[sb]) begin
    int unsigned issued;
    int unsigned done;
    block_erases(sb, load_cycle, issued, done);
    $display("tb: superblock %0d, left open by the reset, had %0d of %0d erases done since the load",
             sb, done, issued);
  end
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d units overwritten after the load, FREE_COUNT %0d, %0d superblocks erased since the load",
           mdn_tb_pkg::cycle, written, free_count, superblocks_erased_since(load_cycle));

  // Every LBA and the map
  reclaim_phase = "final reads and the stop";
  read_all(cfg.capacity);
  quiesce_and_save();
  reload_check_l2p(cfg.capacity);
endtask
