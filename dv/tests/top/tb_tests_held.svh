// Held slots, unprotected stripes and GC progress, included in the bench module after every
// other test's processes

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// First program of a kind on a page since a cycle, or null
function automatic mdn_tb_chan_event held_program(mdn_tb_chan_event::kind_e kind, int unsigned die,
                                                  int unsigned block, int unsigned page,
                                                  longint unsigned since);
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle >= since && chan_events[index].kind == kind &&
        chan_events[index].die == die && chan_events[index].cmd.block == block &&
        chan_events[index].cmd.page == page) begin
      return chan_events[index];
    end
  end
  return null;
endfunction

// Parity slot of a parity program, from its first handle
function automatic int held_slot_of(mdn_tb_chan_event parity);
  if (parity == null || parity.cmd.handle[0] < cfg.parity_handle_base) begin
    return -1;
  end
  return int'((parity.cmd.handle[0] - cfg.parity_handle_base) / SectorsPerPage);
endfunction

// Read one LBA whose page read fails on NAND, clear the fault once the host's own read of the
// page is done so that GC never meets it, and check that the read reached the page and
// completed uncorrectable. Wrong data fails in the host model, which checks the handle.
task automatic held_read_lost(int unsigned lba, mdn_tb_nand::location_t where, string what);
  mdn_ref_cmd entry;
  mdn_tb_chan_event nand_read;
  longint unsigned start;
  bit armed;
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] =
      4'(1 << where.sector);
  model.unreadable[lba] = 1'b1;
  armed = 1'b1;
  u_host.issue(HOST_READ, lba, 1, entry);
  start = mdn_tb_pkg::cycle;
  while (!entry.completed && mdn_tb_pkg::cycle - start < 200_000) begin
    step();
    nand_read = ports_host_read(where, entry.cmd.handle);
    if (armed && nand_read != null && nand_read.done) begin
      flash.read_uncorr_at.delete(mdn_tb_nand::key(where.die, where.block, where.page));
      armed = 1'b0;
    end
  end
  if (armed) begin
    flash.read_uncorr_at.delete(mdn_tb_nand::key(where.die, where.block, where.page));
  end
  nand_read = ports_host_read(where, entry.cmd.handle);
  $display("tb: read of lba %0d (%s, die %0d block %0d page %0d sector %0d) %s, loc %0d, page %s",
           lba, what, where.die, where.block, where.page, where.sector,
           entry.completed ? $sformatf("completed at cycle %0d", entry.complete_cycle) :
                             "not completed",
           entry.unit_loc.exists(0) ? int'(entry.unit_loc[0]) : -1,
           nand_read == null ? "not read" : $sformatf("read at cycle %0d", nand_read.issue_cycle));
  if (!entry.completed) begin
    report_error($sformatf("tb: the read of lba %0d did not complete", lba));
  end else if (nand_read == null) begin
    pair_not_reached($sformatf("the read of lba %0d did not read its page of the stripe", lba));
  end else if (!entry.unit_loc.exists(0) || entry.unit_loc[0] != LOC_UNCORR) begin
    report_error($sformatf("tb: lba %0d (%s) completed with loc %0d, expected uncorrectable (loc 4)",
                           lba, what, entry.unit_loc.exists(0) ? int'(entry.unit_loc[0]) : -1));
  end
endtask

// The parity unit gives up the buffer read of the stripe's first unit, so row 0 of superblock
// 0 is listed unprotected with error 9. Its parity program then fails while no slot is held. A
// read of the stripe that fails on NAND must complete uncorrectable, as for any stripe left
// without parity (interface guide, DRAM and buffer AXI4 masters), and never be rebuilt from
// the incomplete slot.
task automatic test_held_given_up();
  mdn_ref_layout layout;
  mdn_tb_nand::location_t where;
  mdn_tb_chan_event parity;
  int unsigned parity_die;
  int unsigned given_up_handle;
  longint unsigned start;
  mdn_ref_cmd entry;
  new_world(small_capacity());
  // The injected read fault must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  bring_up();
  u_host.quiet = 1'b1;

  // Fail every parity read of the first beat of the first write's handle
  given_up_handle = u_host.handle_base + u_host.handle_cursor;
  buf_knobs.read_error_count_at[buffer.addr_of(given_up_handle, 0)] = 4;
  u_host.issue(HOST_WRITE, 0, SectorsPerPage, entry);
  if (entry.cmd.handle != given_up_handle) begin
    report_error($sformatf("tb: the write took handle %05h, not %05h", entry.cmd.handle,
                           given_up_handle));
  end
  write_range(SectorsPerPage, layout.data_per_row * SectorsPerPage - SectorsPerPage);
  $display("tb: cycle %0d, row 0 written, parity die %0d, the parity read of handle %05h fails four times",
           mdn_tb_pkg::cycle, parity_die, given_up_handle);

  // Wait for the failed parity program and read at once, before GC relocates the flagged
  // superblock
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (10) step();
    parity = held_program(mdn_tb_chan_event::KIND_PARITY, parity_die, 0, 0, 0);
  end while ((parity == null || !parity.done) && mdn_tb_pkg::cycle - start < 100_000);
  if (parity == null || !parity.done || parity.status != CST_PROG_FAIL) begin
    pair_not_reached("the parity program of row 0 did not fail");
    return;
  end
  if (!lba_where(0, where) || where.block != 0 || where.page != 0) begin
    pair_not_reached("lba 0 is not in row 0 of superblock 0");
    return;
  end
  $display("tb: cycle %0d, parity program of row 0 failed at cycle %0d (slot %0d)",
           mdn_tb_pkg::cycle, parity.done_cycle, held_slot_of(parity));
  held_read_lost(0, where, "stripe given up, then its parity program failed");
  drain();
  model.unreadable.delete();

  u_fw.read_log();
  $display("tb: %0d unprotected stripes and %0d parity program failures logged",
           u_fw.count_log(ERR_UNPROTECTED), u_fw.count_log(ERR_PARITY_FAIL));
  if (u_fw.count_log(ERR_UNPROTECTED) == 0) begin
    pair_not_reached("no stripe was logged unprotected, so the transfer was not given up");
  end
  if (buf_knobs.read_error_count_at.num() != 0) begin
    pair_not_reached("the parity read of the first unit did not fail four times");
  end
  u_host.flush();
  drain();
  read_all(layout.data_per_row * SectorsPerPage);
endtask

// First metadata record read of a superblock at or after a cycle, or 0
function automatic longint unsigned held_record_read_after(int unsigned sb, longint unsigned since);
  foreach (meta_record_reads[index]) begin
    if (meta_record_reads[index].sb == sb && meta_record_reads[index].cycle >= since) begin
      return meta_record_reads[index].cycle;
    end
  end
  return 0;
endfunction

// Latest completion of a program of a superblock, or 0 while one is still pending
function automatic longint unsigned held_programs_done(int unsigned block);
  longint unsigned last;
  last = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op != CH_PROGRAM || chan_events[index].cmd.block != block) begin
      continue;
    end
    if (!chan_events[index].done) begin
      return 0;
    end
    if (chan_events[index].done_cycle > last) begin
      last = chan_events[index].done_cycle;
    end
  end
  return last;
endfunction

// The parity program of the last data row of superblock 0 fails with no slot held, so the
// slot is held and the stripe is to be listed in the record. DRAM reads slow enough that the
// host stream's next open still holds the record engine when both the list update and the
// superblock's close wait for it. TABLE_SAVE is written as soon as the close is in DRAM, and
// the reset follows the save without quiesce. With +slow_writes every DRAM write response
// also takes 3,000 cycles. After TABLE_LOAD a read of the stripe that
// fails on NAND must complete uncorrectable: no slot stands for the parity, and the failed
// parity page reads back blank, so a rebuild from it returns wrong data (interface guide,
// Read and Same parity slot).
task automatic test_held_close_reset();
  localparam int unsigned ParityCycles = 4000;
  localparam int unsigned SlowRead = 16_000;
  localparam int unsigned SlowWrite = 3_000;
  mdn_ref_layout layout;
  mdn_tb_nand::location_t where;
  mdn_tb_chan_event parity;
  sb_record_t record;
  sb_entry_t saved;
  int unsigned parity_die;
  int unsigned last_row;
  int unsigned lba_count;
  int held_lba;
  longint unsigned clean_cycle;
  longint unsigned failed_at;
  longint unsigned all_done;
  longint unsigned first_read;
  longint unsigned closed_at;
  longint unsigned start;
  mdn_ref_cmd entry;
  bit listed_at_close;
  bit listed_at_reset;
  rebuild_world(small_capacity());
  // The injected read fault must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  last_row = PagesPerBlock - 2;
  lba_count = layout.data_per_row * (PagesPerBlock - 1) * SectorsPerPage;
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, last_row)] = 1'b1;
  flash.program_fail_blank_at[mdn_tb_nand::key(parity_die, 0, last_row)] = 1'b1;
  bring_up();
  u_host.quiet = 1'b1;

  // Fill superblock 0 up to its summary row, with slow parity programs, and clean the map
  chan_knobs.parity_program_latency = ParityCycles;
  write_range(0, lba_count);
  drain();
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  $display("tb: cycle %0d, %0d LBAs written and cleaned, parity die %0d", mdn_tb_pkg::cycle,
           lba_count, parity_die);

  // Open superblock 1 shortly before the last row's parity program fails, with DRAM reads
  // slow enough that the open is still reading its record when superblock 0 can close
  start = mdn_tb_pkg::cycle;
  do begin
    step();
    parity = held_program(mdn_tb_chan_event::KIND_PARITY, parity_die, 0, last_row, 0);
  end while (parity == null && mdn_tb_pkg::cycle - start < 100_000);
  if (parity == null) begin
    pair_not_reached("no parity program of the last data row of superblock 0");
    return;
  end
  if (mdn_tb_pkg::cycle + 1000 > parity.issue_cycle + ParityCycles) begin
    pair_not_reached($sformatf("the parity program of row %0d, issued at cycle %0d, ends before the next open",
                               last_row, parity.issue_cycle));
    return;
  end
  while (mdn_tb_pkg::cycle + 1000 < parity.issue_cycle + ParityCycles) begin
    step();
  end
  if ($test$plusargs("slow_writes")) begin
    dram_knobs.latency(SlowRead, SlowRead, SlowWrite, SlowWrite);
  end else begin
    dram_knobs.latency(SlowRead, SlowRead, 2, 12);
  end
  u_host.issue(HOST_WRITE, lba_count, 1, entry);
  $display("tb: cycle %0d, DRAM reads take %0d cycles, lba %0d written to open superblock 1",
           mdn_tb_pkg::cycle, SlowRead, lba_count);

  // Save once the close of superblock 0 is in DRAM
  start = mdn_tb_pkg::cycle;
  closed_at = 0;
  while (closed_at == 0 && mdn_tb_pkg::cycle - start < 200_000) begin
    repeat (4) step();
    record = recon_model.read_record(0);
    if (record.data_pages != 0) begin
      closed_at = mdn_tb_pkg::cycle;
    end
  end
  if (closed_at == 0) begin
    pair_not_reached("superblock 0 was not closed in its record");
    return;
  end
  listed_at_close = ports_row_listed(0, last_row);
  failed_at = parity.done ? parity.done_cycle : 0;
  all_done = held_programs_done(0);
  first_read = held_record_read_after(0, failed_at);
  $display("tb: parity of row %0d failed at cycle %0d, last program of superblock 0 done at %0d, first record read of it after the failure at %0d, close in DRAM at %0d, %s",
           last_row, failed_at, all_done, first_read, closed_at,
           listed_at_close ? "stripe already listed" : "stripe not listed yet");
  if (!parity.done || parity.status != CST_PROG_FAIL) begin
    pair_not_reached($sformatf("the parity program of row %0d did not fail", last_row));
    return;
  end
  if (all_done == 0 || first_read == 0 || first_read < all_done) begin
    pair_not_reached("the list update and the close did not wait for the record engine together");
    return;
  end
  u_fw.table_save();
  listed_at_reset = ports_row_listed(0, last_row);
  $display("tb: cycle %0d, saved without quiesce, stripe %s in the record at the reset",
           mdn_tb_pkg::cycle, listed_at_reset ? "listed" : "not listed");
  saved = bench_check.read_table_entry(0);
  if (!(saved.state inside {SB_CLOSED, SB_RELOCATING})) begin
    pair_not_reached($sformatf("superblock 0 is %s in the saved table, so it is not the closed case",
                               saved.state.name()));
    return;
  end

  // Reset, load and read a sector of the stripe
  reset_dut(20);
  model.reset_without_quiesce(clean_cycle);
  chan_knobs.parity_program_latency = 0;
  dram_knobs.latency(4, 16, 2, 12);
  step();
  u_fw.configure();
  u_fw.table_load();
  record = recon_model.read_record(0);
  $display("tb: after the load superblock 0 lists %0d unprotected stripes, stripe %s",
           record.unprot_count, ports_row_listed(0, last_row) ? "listed" : "not listed");
  held_lba = -1;
  for (int unsigned lba = 0; lba < lba_count && held_lba < 0; lba++) begin
    if (lba_where(lba, where) && where.block == 0 && where.page == last_row) begin
      held_lba = lba;
    end
  end
  if (held_lba < 0) begin
    pair_not_reached($sformatf("no LBA in row %0d of superblock 0", last_row));
    return;
  end
  enable_allowed = 1'b1;
  u_fw.enable();
  held_read_lost(held_lba, where, "held stripe of the closing superblock");
  drain();
  model.unreadable.delete();
  read_all(lba_count);
endtask

// Parity slots named by the parity programs issued since a cycle
function automatic int unsigned held_slots_used(longint unsigned since, output bit used[NumSlots]);
  int unsigned count;
  used = '{default: 1'b0};
  count = 0;
  foreach (chan_events[index]) begin
    int slot;
    if (chan_events[index].issue_cycle < since ||
        chan_events[index].kind != mdn_tb_chan_event::KIND_PARITY) begin
      continue;
    end
    slot = held_slot_of(chan_events[index]);
    if (slot >= 0 && slot < NumSlots && !used[slot]) begin
      used[slot] = 1'b1;
      count++;
    end
  end
  return count;
endfunction

// Row 0's parity program of superblock 0 fails with no slot held, so its slot is held. A data
// page of row 1 then fails and every read of its staged beat fails, so the superblock closes
// held (interface guide, Unmapped rewrites) and is never erased. The held slot must still
// return to the pool (five slots, interface guide, Same parity slot): sequential writes with
// slow parity programs must keep five stripes live and use every slot, and the next parity
// failure must hold its slot with error 11 rather than be left unprotected with error 9.
task automatic test_held_superblock_slot();
  localparam int unsigned ParityCycles = 14_000;
  mdn_ref_layout layout;
  mdn_tb_chan_event parity;
  sb_entry_t saved;
  bit used[NumSlots];
  int unsigned parity_die;
  int unsigned die;
  int unsigned row;
  int unsigned page_seq;
  int unsigned stripe_units;
  int unsigned slots;
  int unsigned live;
  int unsigned holds_before;
  int unsigned unprotected_before;
  int held_slot;
  longint unsigned live_at;
  longint unsigned since;
  longint unsigned fifth_wait;
  new_world(small_capacity());
  // Reads of the kept LBAs fail on NAND and must not declare their die failed
  cfg.fail_threshold = 8'd255;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  stripe_units = layout.data_per_row * SectorsPerPage;
  row = 1;
  die = layout.data_dies[1];
  page_seq = row * layout.data_dies.size() + 1;
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  flash.program_fail_at[mdn_tb_nand::key(die, 0, row)] = 1'b1;
  dram_knobs.read_error_count_at[cfg.staging_base+40'(page_seq*16)] = 4;
  bench_check.keep_failed_page(die, 0, row);
  bring_up();
  u_host.quiet = 1'b1;

  // Two rows of superblock 0, then wait for it to close
  write_range(0, 2 * stripe_units);
  u_host.flush();
  drain();
  repeat (5000) step();
  u_fw.table_save();
  saved = bench_check.read_table_entry(0);
  u_fw.read_log();
  parity = held_program(mdn_tb_chan_event::KIND_PARITY, parity_die, 0, 0, 0);
  held_slot = held_slot_of(parity);
  $display("tb: cycle %0d, superblock 0 is %s, slot %0d held for row 0, %0d parity holds, %0d unmapped rewrites logged",
           mdn_tb_pkg::cycle, saved.state.name(), held_slot, u_fw.count_log(ERR_PARITY_FAIL),
           count_logged(ERR_SRC_ALLOC, ERR_LOST));
  if (saved.state != SB_HELD || parity == null || parity.status != CST_PROG_FAIL ||
      u_fw.count_log(ERR_PARITY_FAIL) != 1 || held_slot < 0) begin
    pair_not_reached("superblock 0 did not close held with the slot of row 0 held");
    return;
  end

  // Sequential writes with slow parity programs want every slot
  chan_knobs.parity_program_latency = ParityCycles;
  since = mdn_tb_pkg::cycle;
  write_range(2 * stripe_units, 6 * stripe_units);

  // Every stripe that can take a slot has one by the first parity report, so the parity
  // programs after it need not be slow
  parity = null;
  while (parity == null || !parity.done) begin
    step();
    parity = null;
    foreach (chan_events[index]) begin
      if (parity == null && chan_events[index].issue_cycle >= since &&
          chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
        parity = chan_events[index];
      end
    end
  end
  chan_knobs.parity_program_latency = 0;
  u_host.flush();
  drain(400_000);

  // Cycles between the first pages of the fourth and fifth stripes, which is the wait of the
  // fifth for a slot when only four are free
  begin
    longint unsigned firsts[$];
    bit seen[longint unsigned];
    foreach (chan_events[index]) begin
      longint unsigned key;
      if (chan_events[index].issue_cycle < since || chan_events[index].cmd.op != CH_PROGRAM ||
          chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
        continue;
      end
      key = longint'(chan_events[index].cmd.block) * PagesPerBlock + chan_events[index].cmd.page;
      if (!seen.exists(key)) begin
        seen[key] = 1'b1;
        firsts.push_back(chan_events[index].issue_cycle);
      end
    end
    fifth_wait = firsts.size() >= NumSlots ? firsts[NumSlots-1] - firsts[NumSlots-2] : 0;
  end
  live = 0;
  begin
    longint unsigned opened[longint unsigned];
    longint unsigned closed[longint unsigned];
    longint signed edges[$];
    int signed count;
    foreach (chan_events[index]) begin
      longint unsigned key;
      if (chan_events[index].cmd.op != CH_PROGRAM || chan_events[index].issue_cycle < since) begin
        continue;
      end
      key = longint'(chan_events[index].cmd.block) * PagesPerBlock + chan_events[index].cmd.page;
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY && chan_events[index].done) begin
        closed[key] = chan_events[index].done_cycle;
      end else if (chan_events[index].kind != mdn_tb_chan_event::KIND_PARITY &&
                   !opened.exists(key)) begin
        opened[key] = chan_events[index].issue_cycle;
      end
    end
    foreach (closed[key]) begin
      if (opened.exists(key)) begin
        edges.push_back(longint'(opened[key]) * 2 + 1);
        edges.push_back(longint'(closed[key]) * 2);
      end
    end
    edges.sort();
    count = 0;
    foreach (edges[index]) begin
      count += edges[index][0] ? 1 : -1;
      if (count > int'(live)) begin
        live = count;
        live_at = edges[index] / 2;
      end
    end
  end
  slots = held_slots_used(since, used);
  $display("tb: %0d parity slots used since cycle %0d (slot %0d %s), at most %0d stripes live, at cycle %0d",
           slots, since, held_slot, used[held_slot] ? "used again" : "never used", live, live_at);
  $display("MEASURE top_held_superblock_slot_live_stripes=%0d", live);
  $display("MEASURE top_held_superblock_slot_slots_used=%0d", slots);
  $display("tb: the fifth stripe's first page went %0d cycles after the fourth's, parity programs take %0d",
           fifth_wait, ParityCycles);
  $display("MEASURE top_held_superblock_slot_fifth_stripe_wait=%0d", fifth_wait);
  if (!used[held_slot] || slots != NumSlots) begin
    report_error($sformatf("tb: slot %0d, held for superblock 0 which closed held, never returned: %0d of %0d slots used",
                           held_slot, slots, NumSlots));
  end
  if (live != NumSlots) begin
    report_error($sformatf("tb: at most %0d stripes live while the stream waited for slots, expected %0d",
                           live, NumSlots));
  end

  // The next parity failure finds no slot held
  u_fw.read_log();
  holds_before = u_fw.count_log(ERR_PARITY_FAIL);
  unprotected_before = u_fw.count_log(ERR_UNPROTECTED);
  chan_knobs.parity_program_fails = 1;
  write_range(8 * stripe_units, stripe_units);
  u_host.flush();
  drain();
  repeat (2000) step();
  u_fw.read_log();
  $display("tb: after the next parity failure %0d parity holds and %0d unprotected stripes more",
           u_fw.count_log(ERR_PARITY_FAIL) - holds_before,
           u_fw.count_log(ERR_UNPROTECTED) - unprotected_before);
  if (chan_knobs.parity_program_fails != 0) begin
    pair_not_reached("no parity program failed after the measurement");
  end else if (u_fw.count_log(ERR_PARITY_FAIL) - holds_before != 1 ||
               u_fw.count_log(ERR_UNPROTECTED) != unprotected_before) begin
    report_error("tb: the next parity failure was not held with error 11, so a slot was still held");
  end
  read_all(9 * stripe_units);
endtask

// Units of a GC data page: its handles that are not the pad handle
function automatic int unsigned held_page_units(mdn_tb_chan_event page);
  int unsigned units;
  units = 0;
  for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
    units += page.cmd.handle[sector] != cfg.pad_handle;
  end
  return units;
endfunction

// Proof build at GC_START 2 with one die failed. Sixteen degraded host reads are kept in
// flight, so GC and rebuild sectors of the failed die wait behind host reconstructions for
// longer than PAD_IDLE. Host writes off the failed die go on meanwhile. Every command must
// complete, the free count must not stay at 0 while nothing is erased, and GC pages are padded
// only where a relocation ends (interface guide, Garbage collection and Performance).
task automatic test_gc_pad_degraded();
  localparam longint unsigned StallLimit = 100_000;
  longint unsigned traffic_cycles;
  int unsigned die;
  int unsigned lba_count;
  int unsigned on_die[$];
  int unsigned off_die[$];
  bit on_die_mark[int unsigned];
  mdn_ref_cmd writes[$];
  mdn_ref_cmd reads[$];
  longint unsigned phase_start;
  longint unsigned deadline;
  longint unsigned zero_since;
  longint unsigned zero_cycles;
  int unsigned erases_seen;
  int unsigned free_min;
  int unsigned units_written;
  int unsigned pages_by_units[SectorsPerPage + 1];
  int unsigned gc_pages;
  int unsigned victims;
  int unsigned gc_blocks[int unsigned];
  bit erased_blocks[int unsigned];
  bit written_blocks[int unsigned];
  bit stop;
  int unsigned credit_waits;
  int unsigned superblock_waits;
  int unsigned polls;
  logic [31:0] rebuild_status;
  if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) begin
    traffic_cycles = 120_000;
  end
  lba_count = 120;
  credit_waits = 0;
  superblock_waits = 0;
  polls = 0;
  rebuild_world(small_capacity());
  cfg.gc_start = 2;
  cfg.gc_threshold = 2;
  bring_up();
  u_host.quiet = 1'b1;
  write_lbas(0, lba_count);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  die = data_die_of_first_superblock(1);
  recon_model.lbas_on_die(die, lba_count, on_die);
  foreach (on_die[index]) begin
    on_die_mark[on_die[index]] = 1'b1;
  end
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    if (!on_die_mark.exists(lba)) begin
      off_die.push_back(lba);
    end
  end
  $display("tb: %0d of %0d LBAs on die %0d", on_die.size(), lba_count, die);
  declare_failed(die);
  predict_reads(lba_count, 1'b0);
  ports_watch_stall(StallLimit);

  phase_start = mdn_tb_pkg::cycle;
  deadline = phase_start + traffic_cycles;
  units_written = 0;
  free_min = NumBlocks;
  zero_cycles = 0;
  stop = 1'b0;
  fork
    // Writes of one to four LBAs off the failed die, at most 16 open
    begin
      while (mdn_tb_pkg::cycle < deadline) begin
        mdn_ref_cmd entry;
        int unsigned first;
        int unsigned count;
        first = off_die[$urandom_range(off_die.size() - 1)];
        count = 1;
        while (count < 4 && first + count < lba_count && !on_die_mark.exists(first + count)) begin
          count++;
        end
        while (open_commands(writes) >= 16 && mdn_tb_pkg::cycle < deadline) begin
          step();
        end
        u_host.issue(HOST_WRITE, first, count, entry);
        writes.push_back(entry);
        rebuild_commands.push_back(entry);
        units_written += count;
      end
    end

    // Sixteen degraded reads of the failed die in flight
    begin
      while (mdn_tb_pkg::cycle < deadline) begin
        if (open_commands(reads) < 16) begin
          mdn_ref_cmd entry;
          u_host.issue(HOST_READ, on_die[$urandom_range(on_die.size() - 1)], 1, entry);
          reads.push_back(entry);
          rebuild_commands.push_back(entry);
        end else begin
          step();
        end
      end
    end

    // Free count, and how long it stays at 0 with no erase
    begin
      erases_seen = flash.erases;
      zero_since = 0;
      while (!stop) begin
        logic [31:0] free_count;
        logic [31:0] status;
        u_fw.read_reg(RegFreeCount, free_count);
        u_fw.read_reg(RegStatus, status);
        credit_waits += (status & StatusCreditWait) != 0;
        superblock_waits += (status & StatusSbWait) != 0;
        polls++;
        if (free_count < free_min) begin
          free_min = free_count;
        end
        if (free_count == 0 && flash.erases == erases_seen) begin
          if (zero_since == 0) begin
            zero_since = mdn_tb_pkg::cycle;
          end
          if (mdn_tb_pkg::cycle - zero_since > zero_cycles) begin
            zero_cycles = mdn_tb_pkg::cycle - zero_since;
          end
          if (mdn_tb_pkg::cycle - zero_since > StallLimit) begin
            report_error($sformatf("tb: free count at 0 and no erase since cycle %0d, %0d commands outstanding",
                                   zero_since, u_host.outstanding()));
            finish_test();
          end
        end else begin
          zero_since = 0;
          erases_seen = flash.erases;
        end
        repeat (512) step();
      end
    end
  join_any
  while (mdn_tb_pkg::cycle < deadline) begin
    step();
  end
  $display("tb: cycle %0d, traffic stopped: %0d writes (%0d units), %0d degraded reads, %0d writes and %0d reads open",
           mdn_tb_pkg::cycle, writes.size(), units_written, reads.size(), open_commands(writes),
           open_commands(reads));
  drain(400_000);
  stop = 1'b1;

  // GC pages by their units, the GC superblocks and the victims erased since the failure
  pages_by_units = '{default: 0};
  gc_pages = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle < phase_start) begin
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA) begin
        written_blocks[chan_events[index].cmd.block] = 1'b1;
      end
      continue;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      pages_by_units[held_page_units(chan_events[index])]++;
      gc_pages++;
      if (!gc_blocks.exists(chan_events[index].cmd.block)) begin
        gc_blocks[chan_events[index].cmd.block] = 0;
      end
      gc_blocks[chan_events[index].cmd.block]++;
    end
    if (chan_events[index].cmd.op == CH_ERASE) begin
      erased_blocks[chan_events[index].cmd.block] = 1'b1;
    end
  end
  victims = erased_blocks.num();
  $display("tb: %0d GC data pages since the failure, holding 1 to 4 units: %0d %0d %0d %0d",
           gc_pages, pages_by_units[1], pages_by_units[2], pages_by_units[3], pages_by_units[4]);
  foreach (gc_blocks[block]) begin
    $display("tb: superblock %0d took %0d GC data pages", block, gc_blocks[block]);
  end
  u_fw.read_reg(RegRebuildStatus, rebuild_status);
  $display("tb: %0d superblocks erased, %0d GC data pages per erase, free count at least %0d, longest stretch at 0 with no erase %0d cycles",
           victims, victims == 0 ? 0 : gc_pages / victims, free_min, zero_cycles);
  $display("tb: of %0d status polls, %0d saw CREDIT_WAIT and %0d SB_WAIT; REBUILD_STATUS %08h",
           polls, credit_waits, superblock_waits, rebuild_status);
  $display("MEASURE top_gc_pad_degraded_one_unit_pages=%0d", pages_by_units[1]);
  $display("MEASURE top_gc_pad_degraded_free_min=%0d", free_min);
  // Each relocation that ends can leave one short page: one per victim, and one per superblock
  // that held data at the failure, which the rebuild gives one job
  if (pages_by_units[1] > victims + written_blocks.num()) begin
    report_error($sformatf("tb: %0d GC pages went out with one unit, %0d victims erased, %0d superblocks written before the failure",
                           pages_by_units[1], victims, written_blocks.num()));
  end
  if (gc_pages == 0) begin
    pair_not_reached("no GC data page was written while the degraded reads ran");
  end
  if (victims == 0) begin
    pair_not_reached("no superblock was erased while the degraded reads ran");
  end
  report_completion_bound("top_gc_pad_degraded");
  predict_reads(lba_count, 1'b0);
  read_all(lba_count);
  drain();
endtask

// Reads of a page issued at or after a cycle
function automatic int unsigned held_page_reads(mdn_tb_nand::location_t where,
                                                longint unsigned since);
  int unsigned count;
  count = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].die == where.die &&
        chan_events[index].cmd.block == where.block && chan_events[index].cmd.page == where.page &&
        chan_events[index].issue_cycle >= since) begin
      count++;
    end
  end
  return count;
endfunction

// As above, the buffer read of the first unit of superblock 0 row 0 is given up and the
// stripe's parity program fails while no slot is held. No host read follows. GC relocates the
// flagged superblock, and its read of LBA 0 fails on NAND. The sector must be lost with error
// 10, as for any stripe left without parity, and never be relocated from the incomplete slot.
task automatic test_held_given_up_gc();
  mdn_ref_layout layout;
  mdn_tb_nand::location_t where;
  mdn_tb_chan_event parity;
  int unsigned parity_die;
  int unsigned given_up_handle;
  int unsigned issued;
  int unsigned done;
  longint unsigned armed;
  longint unsigned start;
  mdn_ref_cmd entry;
  bit lost_logged;
  new_world(small_capacity());
  // The injected read fault must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  bring_up();
  u_host.quiet = 1'b1;

  // Fail every parity read of the first beat of the first write's handle
  given_up_handle = u_host.handle_base + u_host.handle_cursor;
  buf_knobs.read_error_count_at[buffer.addr_of(given_up_handle, 0)] = 4;
  u_host.issue(HOST_WRITE, 0, SectorsPerPage, entry);
  write_range(SectorsPerPage, layout.data_per_row * SectorsPerPage - SectorsPerPage);
  $display("tb: cycle %0d, row 0 written, parity die %0d, the parity read of handle %05h fails four times",
           mdn_tb_pkg::cycle, parity_die, given_up_handle);

  // Wait for the failed parity program, then fail the NAND read of LBA 0's sector
  start = mdn_tb_pkg::cycle;
  do begin
    step();
    parity = held_program(mdn_tb_chan_event::KIND_PARITY, parity_die, 0, 0, 0);
  end while ((parity == null || !parity.done) && mdn_tb_pkg::cycle - start < 100_000);
  if (parity == null || !parity.done || parity.status != CST_PROG_FAIL) begin
    pair_not_reached("the parity program of row 0 did not fail");
    return;
  end
  if (!lba_where(0, where) || where.block != 0 || where.page != 0) begin
    pair_not_reached("lba 0 is not in row 0 of superblock 0");
    return;
  end
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] =
      4'(1 << where.sector);
  model.lost[0] = 1'b1;
  armed = mdn_tb_pkg::cycle;
  $display("tb: cycle %0d, parity program of row 0 failed at cycle %0d, NAND reads of lba 0 (die %0d page %0d sector %0d) fail from now on",
           armed, parity.done_cycle, where.die, where.page, where.sector);
  if (held_page_reads(where, 0) != 0) begin
    pair_not_reached("the page of lba 0 was read before its parity program failed");
  end

  // GC relocates and erases the flagged superblock 0
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (64) step();
    block_erases(0, armed, issued, done);
  end while ((issued == 0 || done < issued) && mdn_tb_pkg::cycle - start < 300_000);
  flash.read_uncorr_at.delete();
  $display("tb: cycle %0d, %0d reads of lba 0's page, %0d erases of superblock 0", mdn_tb_pkg::cycle,
           held_page_reads(where, armed), done);
  if (done == 0) begin
    pair_not_reached("GC did not relocate and erase the flagged superblock 0");
  end
  if (held_page_reads(where, armed) == 0) begin
    pair_not_reached("GC did not read the page of lba 0");
  end

  // GC must lose LBA 0 and nothing else
  u_fw.read_log();
  lost_logged = 1'b0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == ERR_SRC_GC && u_fw.log_entries[index].code == ERR_LOST) begin
      if (u_fw.log_entries[index].info != 32'(0)) begin
        report_error($sformatf("tb: GC lost lba %0d, expected only lba 0",
                               u_fw.log_entries[index].info));
      end
      lost_logged = 1'b1;
    end
  end
  $display("tb: %0d unprotected stripes and %0d parity program failures logged, GC loss %s",
           u_fw.count_log(ERR_UNPROTECTED), u_fw.count_log(ERR_PARITY_FAIL),
           lost_logged ? "logged" : "not logged");
  if (u_fw.count_log(ERR_UNPROTECTED) == 0) begin
    pair_not_reached("no stripe was logged unprotected, so the transfer was not given up");
  end
  if (!lost_logged) begin
    report_error("tb: GC logged no error 10 for lba 0 of the stripe given up");
  end

  // LBA 0 reads uncorrectable, the rest of the row from its new pages
  u_host.flush();
  drain();
  read_all(layout.data_per_row * SectorsPerPage);
endtask
