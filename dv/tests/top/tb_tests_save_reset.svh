// Reset without quiesce after a clean and a save, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned SaveResetLbas = 128;
localparam int unsigned SaveResetHalf = SaveResetLbas / 2;
localparam int unsigned SaveResetErasedLbas = 96;

bit save_reset_stop;
bit save_reset_running;

// Random writes, trims and reads in a range of LBAs until save_reset_stop is set
task automatic save_reset_traffic(int unsigned first, int unsigned count);
  int unsigned sent;
  save_reset_running = 1'b1;
  sent = 0;
  while (!save_reset_stop) begin
    int unsigned units;
    int unsigned lba;
    int unsigned pick;
    units = $urandom_range(4, 1);
    lba = first + $urandom_range(count - units);
    pick = $urandom_range(99);
    if (pick < 55) begin
      u_host.write(lba, units);
    end else if (pick < 65) begin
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

task automatic save_reset_start(int unsigned first, int unsigned count);
  save_reset_stop = 1'b0;
  fork
    save_reset_traffic(first, count);
  join_none
  step();
endtask

// Stop sending; commands already sent go on
task automatic save_reset_halt();
  save_reset_stop = 1'b1;
  while (save_reset_running) begin
    step();
  end
endtask

// Fail at once when commands are in flight and none completes for a long time, instead of at
// the watchdog
localparam int unsigned SaveResetStallCycles = 300_000;

bit save_reset_watching;

task automatic save_reset_watch();
  int unsigned last_completed;
  longint unsigned since;
  last_completed = u_host.completed;
  since = mdn_tb_pkg::cycle;
  while (save_reset_watching) begin
    repeat (1_000) step();
    if (u_host.completed != last_completed || u_host.outstanding() == 0) begin
      last_completed = u_host.completed;
      since = mdn_tb_pkg::cycle;
    end else if (mdn_tb_pkg::cycle - since > SaveResetStallCycles) begin
      logic [31:0] status;
      logic [31:0] free_count;
      u_fw.read_reg(RegStatus, status);
      u_fw.read_reg(RegFreeCount, free_count);
      report_error($sformatf(
                   "tb: cycle %0d, %0d commands in flight and none completed since cycle %0d (STATUS %08h, FREE_COUNT %0d)",
                   mdn_tb_pkg::cycle, u_host.outstanding(), since, status, free_count));
      u_host.report_stuck();
      finish_test();
    end
  end
endtask

task automatic save_reset_watch_start();
  save_reset_watching = 1'b1;
  fork
    save_reset_watch();
  join_none
endtask

// LBAs whose L2P entry in DRAM names one of the given superblocks
function automatic int unsigned lbas_mapped_into(bit blocks[int unsigned], int unsigned lba_count);
  int unsigned total;
  total = 0;
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    entry = bench_check.l2p_entry(lba);
    where = l2p_entry_t'(entry);
    if (entry != L2pUnmapped && entry != L2pLost && blocks.exists(where.block)) begin
      total++;
    end
  end
  return total;
endfunction

// Wait until GC has programmed a data page
task automatic save_reset_wait_gc();
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b0) == 0 &&
         mdn_tb_pkg::cycle - start < 600_000) begin
    repeat (64) step();
  end
  if (count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b0) == 0) begin
    pair_not_reached("no GC data page was programmed");
  end
  $display("tb: cycle %0d, first GC data page seen", mdn_tb_pkg::cycle);
endtask

// Superblocks that received a first-row program issued after a cycle
function automatic int unsigned superblocks_opened_since(longint unsigned since);
  bit opened[int unsigned];
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.page == 0 &&
        chan_events[index].issue_cycle > since) begin
      opened[chan_events[index].cmd.block] = 1'b1;
    end
  end
  return opened.num();
endfunction

// Data pages programmed, and reported, on chosen superblocks after a cycle
function automatic int unsigned data_pages_on(bit blocks[int unsigned], longint unsigned since);
  int unsigned total;
  total = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].done && chan_events[index].issue_cycle > since &&
        chan_events[index].kind inside {mdn_tb_chan_event::KIND_DATA,
                                        mdn_tb_chan_event::KIND_GC_DATA} &&
        blocks.exists(chan_events[index].cmd.block)) begin
      total++;
    end
  end
  return total;
endfunction

// Superblocks of the given state in the saved table image
function automatic void image_superblocks(sb_state_e state, ref bit blocks[int unsigned]);
  string names;
  blocks.delete();
  names = "";
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    if (bench_check.read_table_entry(sb).state == state) begin
      blocks[sb] = 1'b1;
      names = {names, $sformatf(" %0d", sb)};
    end
  end
  $display("tb: superblocks %s in the saved image:%s", state.name(), names);
endfunction

// First superblock of a set whose erases, issued after a cycle, have all reported
function automatic int erased_superblock(bit blocks[int unsigned], longint unsigned since);
  foreach (blocks[sb]) begin
    int unsigned issued;
    int unsigned done;
    block_erases(sb, since, issued, done);
    if (issued != 0 && done == issued) begin
      return int'(sb);
    end
  end
  return -1;
endfunction

// Superblocks whose erases were issued after a cycle and have all reported
function automatic int unsigned superblocks_erased_since(longint unsigned since);
  int unsigned total;
  total = 0;
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    int unsigned issued;
    int unsigned done;
    block_erases(sb, since, issued, done);
    if (issued != 0 && done == issued) begin
      total++;
    end
  end
  return total;
endfunction

// Stop intake as the interface guide's stop sequence does, clean and save. Returns the cycle in
// which the clean was written.
task automatic save_reset_quiesced_save(output longint unsigned clean_cycle);
  save_reset_halt();
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  u_fw.quiesce();
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  $display("tb: cycle %0d, saved at rest (clean from cycle %0d), intake open again",
           mdn_tb_pkg::cycle, clean_cycle);
endtask

// Reset without quiesce, then the start-up sequence with the saved table. An LBA may read its
// value from before the clean written at clean_cycle or that of any later write or trim.
task automatic save_reset_reload(longint unsigned clean_cycle);
  save_reset_stop = 1'b1;
  u_host.abort();
  $display("tb: cycle %0d, reset with %0d commands, %0d host and %0d GC data programs in flight (clean from cycle %0d)",
           mdn_tb_pkg::cycle, u_host.outstanding(),
           count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1),
           count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b1), clean_cycle);
  show_pending_programs();
  reset_dut(20);
  save_reset_show_table(cfg.capacity);
  while (save_reset_running) begin
    step();
  end
  model.reset_without_quiesce(clean_cycle);
  u_host.resume();
  $display("tb: %0d LBAs may hold more than one value", model.reset_seeds.num());
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  if (!save_reset_watching) begin
    save_reset_watch_start();
  end
endtask

// Print each superblock's entry in the table image beside the number of LBAs whose L2P entry
// in DRAM names it
function automatic void save_reset_show_table(int unsigned lba_count);
  int unsigned named[int unsigned];
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    entry = bench_check.l2p_entry(lba);
    where = l2p_entry_t'(entry);
    if (entry != L2pUnmapped && entry != L2pLost) begin
      named[where.block] = named.exists(where.block) ? named[where.block] + 1 : 1;
    end
  end
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    sb_entry_t image;
    image = bench_check.read_table_entry(sb);
    $display("tb: image at the reset: superblock %0d %s, valid count %0d, erase count %0d, %0d LBAs named in DRAM",
             sb, image.state.name(), image.valid_count, image.erase_count,
             named.exists(sb) ? named[sb] : 0);
  end
endfunction

// Print the LBAs whose loaded L2P entry names a page that holds no host data
function automatic void save_reset_show_map(int unsigned lba_count);
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    entry = bench_check.l2p_entry(lba);
    if (entry == L2pUnmapped || entry == L2pLost) begin
      continue;
    end
    where = l2p_entry_t'(entry);
    unit = bench_check.page_sector(where.die, where.block, where.page, where.sector);
    if (unit == null || !unit.is_pattern) begin
      $display("tb: lba %0d, L2P %08h after the load names die %0d block %0d page %0d sector %0d, which holds %s%s",
               lba, entry, where.die, where.block, where.page, where.sector,
               unit == null ? "nothing" : unit.describe(),
               page_history(where.die, where.block, where.page));
    end
  end
endfunction

task automatic save_reset_bring_up(int unsigned lba_count);
  new_world(lba_count);
  cfg.gc_threshold = 2;
  cfg.gc_start = 3;
  cfg.gc_handle_count = 64;
  chan_knobs.latency(40, 200, 400, 3000);
  bring_up();
  u_host.quiet = 1'b1;

  // Fill every LBA
  write_range(0, lba_count);
  drain();
endtask

// Host writes, trims and reads with GC relocating. The clean and the save run
// while the traffic goes on, and the reset comes 0 to 3,000 cycles after the
// save has ended. After the load every LBA must read a value that the table
// of Requests that meet allows, and again once the streams have opened
// superblocks after the load.
task automatic test_reset_clean_traffic();
  longint unsigned clean_cycle;
  longint unsigned load_cycle;
  longint unsigned start;
  int unsigned delay;
  int unsigned erased_before;
  int unsigned opened;
  save_reset_bring_up(SaveResetLbas);

  // Traffic until GC has relocated, then on for a random time
  save_reset_start(0, SaveResetLbas);
  save_reset_wait_gc();
  repeat ($urandom_range(20_000)) step();

  // Clean and save while the traffic goes on
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();
  delay = $urandom_range(3_000);
  $display("tb: cycle %0d, save ended, reset in %0d cycles", mdn_tb_pkg::cycle, delay);
  repeat (delay) step();

  // Reset, load and read every LBA
  save_reset_reload(clean_cycle);
  load_cycle = mdn_tb_pkg::cycle;
  erased_before = flash.erased_reads;
  save_reset_show_map(SaveResetLbas);
  read_all(SaveResetLbas);
  $display("tb: cycle %0d, every LBA read after the load", mdn_tb_pkg::cycle);

  // Traffic until the streams have opened superblocks again, then every LBA again
  save_reset_start(0, SaveResetLbas);
  start = mdn_tb_pkg::cycle;
  while (superblocks_opened_since(load_cycle) < 3 && mdn_tb_pkg::cycle - start < 400_000) begin
    repeat (256) step();
  end
  repeat (10_000) step();
  save_reset_halt();
  drain(400_000);
  opened = superblocks_opened_since(load_cycle);
  $display("tb: cycle %0d, %0d superblocks opened since the load", mdn_tb_pkg::cycle, opened);
  if (opened < 2) begin
    pair_not_reached("the streams opened fewer than two superblocks after the load");
  end
  read_all(SaveResetLbas);
  $display("tb: %0d NAND reads found an erased page after the reset",
           flash.erased_reads - erased_before);
  quiesce_and_save();
  reload_check_l2p(SaveResetLbas);
endtask

// A save at rest, then writes of the lower half of the LBAs that open a
// superblock free in the saved image, and a second clean without a save, so
// that the L2P table in DRAM names pages of it. After the reset and the load,
// writes of the upper half make the streams open and fill superblocks again,
// and every LBA must still read a value the table of Requests that meet
// allows.
task automatic test_reset_after_open();
  longint unsigned clean_cycle;
  longint unsigned save_end;
  longint unsigned load_cycle;
  longint unsigned start;
  bit free_saved[int unsigned];
  int unsigned pages;
  int unsigned target;
  int unsigned written;
  int unsigned delay;
  int unsigned mapped;
  save_reset_bring_up(SaveResetLbas);

  // Traffic until GC has relocated, then a save at rest
  save_reset_start(0, SaveResetLbas);
  save_reset_wait_gc();
  repeat ($urandom_range(20_000)) step();
  save_reset_quiesced_save(clean_cycle);
  save_end = mdn_tb_pkg::cycle;
  image_superblocks(SB_FREE, free_saved);

  // Lower half written until a superblock free in the image holds programmed data pages
  start = mdn_tb_pkg::cycle;
  do begin
    write_range(0, SaveResetHalf);
    repeat (2_000) step();
    pages = data_pages_on(free_saved, save_end);
  end while (pages < 2 && mdn_tb_pkg::cycle - start < 400_000);
  drain(400_000);
  pages = data_pages_on(free_saved, save_end);
  $display("tb: cycle %0d, %0d data pages programmed on superblocks free in the image",
           mdn_tb_pkg::cycle, pages);
  if (pages < 2) begin
    pair_not_reached("no superblock free in the image took data pages");
  end

  // Second clean, without a save, then the reset
  $display("tb: cycle %0d, second clean", mdn_tb_pkg::cycle);
  u_fw.map_clean();
  mapped = lbas_mapped_into(free_saved, SaveResetLbas);
  $display("tb: cycle %0d, %0d L2P entries in DRAM name superblocks free in the image",
           mdn_tb_pkg::cycle, mapped);
  if (mapped == 0) begin
    pair_not_reached("no L2P entry in DRAM names a superblock free in the image");
  end
  delay = $urandom_range(3_000);
  repeat (delay) step();
  save_reset_reload(clean_cycle);
  load_cycle = mdn_tb_pkg::cycle;
  save_reset_show_map(SaveResetLbas);

  // Upper half written until the streams have filled every superblock once more
  target = NumBlocks * units_per_superblock();
  written = 0;
  while (written < target) begin
    write_range(SaveResetHalf, SaveResetLbas - SaveResetHalf);
    written += SaveResetLbas - SaveResetHalf;
  end
  u_host.flush();
  drain(800_000);
  $display("tb: cycle %0d, %0d units written after the load, %0d superblocks opened and %0d erased since",
           mdn_tb_pkg::cycle, written, superblocks_opened_since(load_cycle),
           superblocks_erased_since(load_cycle));

  // Every LBA
  read_all(SaveResetLbas);
  quiesce_and_save();
  reload_check_l2p(SaveResetLbas);
endtask

// A save at rest, then traffic until GC relocates and erases a victim that is
// closed in the saved image, and on for a while so that a stream may open it
// again (with +reopen, until one has). A second clean without a save, the
// reset and the load follow, then traffic until GC takes superblocks again.
// Every LBA must read a value the table of Requests that meet allows, no
// victim may be left not empty (error 15), and the block must keep taking
// writes with the free count back.
task automatic test_reset_after_erase();
  longint unsigned clean_cycle;
  longint unsigned save_end;
  longint unsigned load_cycle;
  longint unsigned start;
  bit closed_saved[int unsigned];
  int victim;
  int unsigned delay;
  int unsigned erased;
  logic [31:0] free_count;
  logic [31:0] status;
  bit reopen;
  reopen = $test$plusargs("reopen");
  save_reset_bring_up(SaveResetErasedLbas);

  // Traffic until GC has relocated, then a save at rest
  save_reset_start(0, SaveResetErasedLbas);
  save_reset_wait_gc();
  repeat ($urandom_range(20_000)) step();
  save_reset_quiesced_save(clean_cycle);
  save_end = mdn_tb_pkg::cycle;
  image_superblocks(SB_CLOSED, closed_saved);

  // Traffic until a victim closed in the image has been erased, then on for a random time
  save_reset_start(0, SaveResetErasedLbas);
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (256) step();
    victim = erased_superblock(closed_saved, save_end);
  end while (victim < 0 && mdn_tb_pkg::cycle - start < 600_000);
  if (victim < 0) begin
    pair_not_reached("GC erased no superblock closed in the saved image");
  end
  delay = $urandom_range(30_000);
  $display("tb: cycle %0d, superblock %0d closed in the image has been erased, clean in %0d cycles",
           mdn_tb_pkg::cycle, victim, delay);

  // With +reopen, on until a stream has programmed the erased victim
  if (reopen && victim >= 0) begin
    start = mdn_tb_pkg::cycle;
    while (!superblock_programmed_since(victim, save_end) &&
           mdn_tb_pkg::cycle - start < 800_000) begin
      repeat (256) step();
    end
    if (!superblock_programmed_since(victim, save_end)) begin
      pair_not_reached($sformatf("no stream opened superblock %0d again after its erase", victim));
    end
  end
  repeat (delay) step();
  if (victim >= 0) begin
    string verb;
    verb = superblock_programmed_since(victim, save_end) ? "was" : "was not";
    $display("tb: cycle %0d, superblock %0d %s opened again since the save", mdn_tb_pkg::cycle,
             victim, verb);
  end

  // Second clean, without a save, then the reset
  $display("tb: cycle %0d, second clean", mdn_tb_pkg::cycle);
  u_fw.map_clean();
  delay = $urandom_range(3_000);
  repeat (delay) step();
  save_reset_reload(clean_cycle);
  load_cycle = mdn_tb_pkg::cycle;
  save_reset_show_map(SaveResetErasedLbas);

  // Traffic until GC has erased superblocks again
  save_reset_start(0, SaveResetErasedLbas);
  start = mdn_tb_pkg::cycle;
  while (superblocks_erased_since(load_cycle) < 3 && mdn_tb_pkg::cycle - start < 600_000) begin
    repeat (256) step();
  end
  save_reset_halt();
  drain(400_000);
  erased = superblocks_erased_since(load_cycle);
  $display("tb: cycle %0d, %0d superblocks erased since the load", mdn_tb_pkg::cycle, erased);
  if (erased < 2) begin
    report_error($sformatf("tb: GC erased %0d superblocks after the load, expected at least 2",
                           erased));
  end
  read_all(SaveResetErasedLbas);

  // The block keeps taking writes, and the free count comes back
  write_range(0, SaveResetErasedLbas);
  u_host.flush();
  drain(400_000);
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (256) step();
    u_fw.read_reg(RegFreeCount, free_count);
  end while (free_count < cfg.gc_threshold && mdn_tb_pkg::cycle - start < 200_000);
  u_fw.read_reg(RegStatus, status);
  $display("tb: cycle %0d, FREE_COUNT %0d, STATUS %08h", mdn_tb_pkg::cycle, free_count, status);
  if (free_count < cfg.gc_threshold) begin
    report_error($sformatf("tb: FREE_COUNT %0d after the writes, expected at least GC_THRESHOLD %0d",
                           free_count, cfg.gc_threshold));
  end
  read_all(SaveResetErasedLbas);

  // No victim left not empty
  u_fw.read_log();
  if (u_fw.count_log(4'd15) != 0) begin
    report_error($sformatf("tb: error 15 logged %0d times after the load", u_fw.count_log(4'd15)));
  end
  quiesce_and_save();
  reload_check_l2p(SaveResetErasedLbas);
endtask

// A program on a superblock issued after a cycle
function automatic bit superblock_programmed_since(int unsigned sb, longint unsigned since);
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.block == sb &&
        chan_events[index].issue_cycle > since) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction
