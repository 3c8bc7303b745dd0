// Failure-path hazard tests, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Pages that the relocation engine keeps between lookup and hand-over (GC unit guide)
localparam int unsigned GcEnginePages = 16;

// Buffer writes into GC handles, which only reconstruction write-outs make
typedef struct {
  longint unsigned cycle;
  int unsigned     handle;
} handle_write_t;

handle_write_t gc_handle_writes[$];

always @(posedge clk) begin
  if (rst_n && buf_awvalid && buf_awready && cfg.gc_handle_count != 0) begin
    int unsigned handle;
    if (buffer.handle_of(buf_awaddr, handle) &&
        in_range(handle, cfg.gc_handle_base, cfg.gc_handle_count)) begin
      gc_handle_writes.push_back('{cycle: mdn_tb_pkg::cycle, handle: handle});
    end
  end
end

// Most GC source reads at one time that had reported uncorrectable and were
// still waiting for the reconstruction of one of their sectors, each until
// the first write-out into its handle after its report
function automatic int unsigned peak_gc_reads_in_recon(longint unsigned since);
  longint unsigned starts[$];
  longint unsigned ends[$];
  int unsigned peak;
  foreach (chan_events[index]) begin
    mdn_tb_chan_event read_event;
    longint unsigned last_end;
    read_event = chan_events[index];
    if (read_event.issue_cycle < since || read_event.cmd.op != CH_READ || !read_event.done ||
        read_event.status != CST_UNCORR) begin
      continue;
    end
    last_end = 0;
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      longint unsigned written;
      if (!read_event.uncorr_mask[sector] ||
          !in_range(read_event.cmd.handle[sector], cfg.gc_handle_base, cfg.gc_handle_count)) begin
        continue;
      end
      written = '1;
      foreach (gc_handle_writes[position]) begin
        if (gc_handle_writes[position].handle == read_event.cmd.handle[sector] &&
            gc_handle_writes[position].cycle >= read_event.done_cycle) begin
          written = gc_handle_writes[position].cycle;
          break;
        end
      end
      if (written > last_end) begin
        last_end = written;
      end
    end
    if (last_end != 0) begin
      starts.push_back(read_event.done_cycle);
      ends.push_back(last_end);
    end
  end
  peak = 0;
  foreach (starts[index]) begin
    int unsigned count;
    count = 0;
    foreach (starts[other]) begin
      if (starts[other] <= starts[index] && ends[other] > starts[index]) begin
        count++;
      end
    end
    if (count > peak) begin
      peak = count;
    end
  end
  return peak;
endfunction

// GC world with the reconstruction model and the rebuild counters beside it
function automatic void hazard_world(int unsigned capacity, int unsigned threshold,
                                     int unsigned start);
  gc_world(capacity, threshold, start);
  recon_model = new(model);
  rebuild_commands.delete();
  bench_check.ordered_units = 1'b0;
  first_failure_cycle = 0;
  stripes_checked = 0;
  gc_stripes_checked = 0;
  stripes_skipped = 0;
  stripes_erased = 0;
endfunction

// LBAs whose current data sits on one page
function automatic void lbas_on_page(int unsigned die, int unsigned block, int unsigned page,
                                     int unsigned lba_count, ref int unsigned lbas[$]);
  lbas.delete();
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [63:0] seed;
    mdn_tb_nand::location_t copies[$];
    if (model.expect_lba(lba, seed) != 1 || !flash.seed_where.exists(seed)) begin
      continue;
    end
    copies = flash.seed_where[seed];
    foreach (copies[index]) begin
      if (copies[index].die == die && copies[index].block == block && copies[index].page == page) begin
        lbas.push_back(lba);
        break;
      end
    end
  end
endfunction

// Every erase of a superblock issued after a cycle has reported
function automatic bit erase_done_since(int unsigned block, longint unsigned since);
  bit seen;
  seen = 1'b0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_ERASE &&
        chan_events[index].cmd.block == block && chan_events[index].issue_cycle > since) begin
      if (!chan_events[index].done) begin
        return 1'b0;
      end
      seen = 1'b1;
    end
  end
  return seen;
endfunction

task automatic wait_erase_done(int unsigned block, longint unsigned since, longint unsigned limit,
                               output bit ok);
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (!erase_done_since(block, since) && mdn_tb_pkg::cycle - start < limit) begin
    repeat (16) step();
  end

  // Leave time for the erase result to reach the table and the allocator
  repeat (500) step();
  ok = erase_done_since(block, since);
  if (!ok) begin
    report_error($sformatf("tb: superblock %0d was not erased within %0d cycles", block, limit));
  end
endtask

// Close the open superblocks early with a quiesce, then let intake go on
task automatic close_by_quiesce();
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  u_fw.quiesce();
  u_fw.write_reg(RegCtrl, CtrlEnable);
  quiesced = 1'b0;
  repeat (2) step();
endtask

// A flagged closed superblock is picked whatever the free count, within four
// scan windows of its close plus the claim and the record read
task automatic expect_prompt_pick(int unsigned sb, longint unsigned after, string what);
  longint unsigned bound;
  longint unsigned closed;
  logic [31:0] free_count;
  int pick;
  bit ok;
  wait_pick(sb, after, 200_000, ok);
  if (!ok) begin
    return;
  end
  pick = pick_of(sb, after);
  closed = gc_model.sbs[sb].closed_cycle;
  bound = 4 * gc_model.window + 2000;
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: superblock %0d (%s) closed at cycle %0d, picked at cycle %0d, free count %0d, GC_START %0d",
           sb, what, closed, gc_model.picks[pick].cycle, free_count, cfg.gc_start);
  if (closed == 0) begin
    report_error($sformatf("tb: superblock %0d was picked before its summary row reported", sb));
  end else if (gc_model.picks[pick].cycle > closed + bound) begin
    report_error($sformatf("tb: superblock %0d (%s) picked %0d cycles after its close, bound %0d",
                           sb, what, gc_model.picks[pick].cycle - closed, bound));
  end
  if (free_count <= cfg.gc_start) begin
    report_error($sformatf("tb: free count %0d is not above GC_START %0d, so the case is not reached",
                           free_count, cfg.gc_start));
  end
endtask

// A program failure leaves its die out of new superblocks until firmware
// clears the exclusion, which firmware does here so that the drive keeps
// enough members for its stripes
task automatic clear_exclusion_checked(int unsigned die);
  logic [31:0] value;
  read_die_status(die, value);
  if (!(value & DieStatusExcluded)) begin
    report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after a failed program, expected excluded",
                           die, value));
  end
  clear_exclusion(die);
  read_die_status(die, value);
  if (value & DieStatusExcluded) begin
    report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after CLEAR_EXCLUSION", die, value));
  end
endtask

// Error-log entries of one source and code seen so far
function automatic int unsigned count_logged(logic [3:0] source, logic [4:0] code);
  int unsigned found;
  found = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == source && u_fw.log_entries[index].code == code) begin
      found++;
    end
  end
  return found;
endfunction

// Host commands of the run that never completed or took past their bound
function automatic void check_all_completed(longint unsigned since, string label);
  longint unsigned worst;
  longint unsigned worst_long;
  int unsigned counted;
  int unsigned open;
  longint signed excess;
  longint unsigned excess_bound;
  worst_completion(since, worst, worst_long, counted, open, excess, excess_bound);
  $display("tb: %0d commands completed since cycle %0d, %0d open, worst %0d cycles (%0d over 8 units)",
           counted, since, open, worst, worst_long);
  $display("MEASURE %s_worst_completion_cycles=%0d", label, worst);
  if (open != 0) begin
    report_error($sformatf("tb: %0d commands never completed", open));
  end
  if (excess > 0) begin
    report_error($sformatf("tb: a command took %0d cycles, bound %0d",
                           longint'(excess_bound) + excess, excess_bound));
  end
endfunction

// Fault masks that leave every stripe rebuildable: each sector index is
// uncorrectable on exactly one data member of its stripe, and every data
// page of the superblock has at least one uncorrectable sector
function automatic void fault_every_page(int unsigned sb, int unsigned rows);
  sb_record_t record;
  mdn_ref_layout layout;
  record = recon_model.read_record(sb);
  layout = new();
  layout.build(record.member, record.rotation);
  for (int unsigned group = 0; group < layout.num_groups(); group++) begin
    int unsigned dies[$];
    layout.stripe_dies(group, dies);
    for (int unsigned row = 0; row < rows; row++) begin
      foreach (dies[position]) begin
        logic [3:0] mask;
        mask = '0;
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          if (sector % dies.size() == position) begin
            mask[sector] = 1'b1;
          end
        end
        flash.read_uncorr_at[mdn_tb_nand::key(dies[position], sb, row)] = mask;
      end
    end
  end
endfunction

// Many GC source reads wait for reconstruction at once: a victim whose every
// data page reads uncorrectable is relocated, and every LBA reads back its data
task automatic test_hz_gc_uncorr_many();
  int unsigned lbas;
  int unsigned rows;
  int unsigned flag_lba;
  longint unsigned start;
  longint unsigned relocation_start;
  mdn_tb_nand::location_t where;
  int unsigned peak;
  bit ok;
  hazard_world(small_capacity(), 0, 0);
  gc_handle_writes.delete();

  // The most handles, so that the pool lets every page of the relocation engine be read at once
  cfg.gc_handle_count = 20'd128;

  // Uncorrectable reads count toward the failure threshold, and every page
  // read of the victim fails, so keep the dies from being declared failed
  cfg.fail_threshold = 8'd255;
  bring_up();

  // Enough rows that the relocation engine fills all of its pages
  rows = PagesPerBlock > 40 ? 12 : PagesPerBlock - 2;
  lbas = units_per_superblock() / (PagesPerBlock - 1) * rows;
  $display("tb: %0d LBAs fill %0d rows of superblock 0", lbas, rows);
  write_lbas(0, lbas);
  drain();
  close_by_quiesce();
  if (block_of(0) != 0 || block_of(lbas - 1) != 0) begin
    report_error("tb: the LBAs did not land in superblock 0");
    return;
  end

  // Flag the victim with a corrected read of a sector that stays readable
  fault_every_page(0, rows);
  flag_lba = 0;
  for (int unsigned lba = 0; lba < lbas; lba++) begin
    longint unsigned page_key;
    void'(lba_where(lba, where));
    page_key = mdn_tb_nand::key(where.die, where.block, where.page);
    if (!flash.read_uncorr_at.exists(page_key) || !flash.read_uncorr_at[page_key][where.sector]) begin
      flag_lba = lba;
      break;
    end
  end
  $display("tb: cycle %0d, every data page of superblock 0 has an uncorrectable sector, lba %0d flags it",
           mdn_tb_pkg::cycle, flag_lba);
  relocation_start = mdn_tb_pkg::cycle;
  flag_by_read(flag_lba);

  // Host reads of the victim run beside the relocation
  for (int unsigned index = 0; index < 24; index++) begin
    int unsigned count;
    count = $urandom_range(8, 1);
    rebuild_issue(HOST_READ, $urandom_range(lbas - count), count);
  end
  start = mdn_tb_pkg::cycle;
  wait_erased(0, relocation_start, 400_000, ok);
  if (ok) begin
    $display("tb: cycle %0d, victim erased %0d cycles after the flag", mdn_tb_pkg::cycle,
             mdn_tb_pkg::cycle - start);
  end
  drain(200_000);
  $display("tb: up to %0d reconstructions had member reads outstanding at once",
           recon_overlap(relocation_start));
  peak = peak_gc_reads_in_recon(relocation_start);
  $display("MEASURE top_hz_gc_uncorr_many_peak_reads_in_recon=%0d", peak);
  if (peak < GcEnginePages) begin
    report_error($sformatf("tb: at most %0d GC source reads waited for reconstruction at once, so the case of %0d is not reached",
                           peak, GcEnginePages));
  end
  flash.read_uncorr_at.delete();
  check_all_completed(relocation_start, "top_hz_gc_uncorr_many");
  read_all(lbas);
  gc_checkpoint(lbas);
  for (int unsigned lba = 0; lba < lbas; lba++) begin
    if (bench_check.l2p_entry(lba) == L2pLost) begin
      report_error($sformatf("tb: lba %0d was mapped to lost, though its stripe rebuilds it", lba));
      break;
    end
  end
endtask

// A rebuild whose die holds more data pages than the relocation engine keeps
// in flight, so every rebuild read in flight waits for reconstruction
task automatic test_hz_rb_uncorr_many();
  int unsigned die;
  int unsigned lbas;
  int unsigned on_die[$];
  sb_record_t record;
  mdn_ref_layout layout;
  int unsigned dies[$];
  bit ok;
  rebuild_world(small_capacity());

  // The most handles, so that the pool lets 32 rebuild pages be read at once
  cfg.gc_handle_count = 20'd128;
  bring_up();
  lbas = units_per_superblock() / (PagesPerBlock - 1) * (PagesPerBlock > 40 ? 34 : PagesPerBlock - 2);
  write_lbas(0, lbas);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();

  // The data die of the last group, whose stripes need one member read each
  record = recon_model.read_record(0);
  layout = new();
  layout.build(record.member, record.rotation);
  layout.stripe_dies(layout.num_groups() - 1, dies);
  die = dies[0];
  recon_model.lbas_on_die(die, lbas, on_die);
  $display("tb: %0d LBAs on die %0d, %0d LBAs written", on_die.size(), die, lbas);
  if (on_die.size() < 33 * SectorsPerPage) begin
    report_error($sformatf("tb: only %0d LBAs on die %0d, fewer than 33 pages", on_die.size(), die));
  end
  declare_failed(die);
  predict_reads(lbas, 1'b0);
  for (int unsigned index = 0; index < 16; index++) begin
    rebuild_issue(HOST_READ, on_die[$urandom_range(on_die.size() - 1)], 1);
  end
  wait_rebuilds(1, rebuild_limit(), ok);
  drain(400_000);
  $display("tb: up to %0d reconstructions had member reads outstanding at once",
           recon_overlap(first_failure_cycle));
  report_completion_bound("top_hz_rb_uncorr_many");
  rebuild_final_check(lbas, ok);
endtask

// A parity program fails and its slot is held. GC relocates and erases the
// superblock, which frees the slot, so the next parity failure is held again.
// The superblock is then written again, a die of its new first stripe fails,
// and reads through reconstruction return the new data.
task automatic test_hz_held_slot_reopen();
  int unsigned counts[int unsigned];
  bit none[int unsigned];
  longint unsigned fail_cycle;
  int unsigned fail_die;
  longint unsigned erased_at;
  longint unsigned second_at;
  int unsigned holds;
  int unsigned unprotected;
  int unsigned next_lba;
  int unsigned second_sb;
  int unsigned die;
  int unsigned on_page[$];
  int unsigned recon_reads;
  sb_record_t record;
  mdn_ref_layout layout;
  int unsigned dies[$];
  bit reopened;
  bit ok;
  hazard_world(small_capacity(), 0, 0);

  // Superblock 0 has the lowest erase count, so it opens first and again
  // right after its erase
  for (int unsigned sb = 1; sb < NumBlocks; sb++) begin
    counts[sb] = 10;
  end
  bring_up_loaded(counts, none);

  // The first parity program fails
  chan_knobs.parity_program_fails = 1;
  write_lbas(0, 24);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  fail_cycle = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].status == CST_PROG_FAIL && fail_cycle == 0) begin
      fail_cycle = chan_events[index].done_cycle;
      fail_die = chan_events[index].die;
      $display("tb: cycle %0d, the parity program failed: %s", fail_cycle,
               chan_events[index].describe());
      if (chan_events[index].cmd.block != 0) begin
        report_error("tb: the failed parity program is not in superblock 0");
      end
    end
  end
  if (fail_cycle == 0) begin
    report_error("tb: no parity program failed");
    return;
  end
  clear_exclusion_checked(fail_die);
  expect_prompt_pick(0, fail_cycle, "parity program failed, slot held");
  wait_erased(0, fail_cycle, 300_000, ok);
  erased_at = mdn_tb_pkg::cycle;
  u_fw.read_log();
  holds = count_logged(ERR_SRC_ALLOC, ERR_PARITY_FAIL);
  if (holds != 1) begin
    report_error($sformatf("tb: %0d parity-failure entries from the allocator, expected 1", holds));
  end

  // The erase result freed the held slot, so a second failure is held again
  chan_knobs.parity_program_fails = 1;
  next_lba = 24;
  while (chan_knobs.parity_program_fails != 0 && mdn_tb_pkg::cycle - erased_at < 200_000) begin
    write_lbas(next_lba, 12);
    next_lba += 12;
    rebuild_issue(HOST_FLUSH, 0, 0);
    drain();
  end
  second_at = 0;
  second_sb = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
        chan_events[index].status == CST_PROG_FAIL && chan_events[index].issue_cycle > erased_at) begin
      second_at = chan_events[index].done_cycle;
      second_sb = chan_events[index].cmd.block;
      fail_die = chan_events[index].die;
      $display("tb: cycle %0d, the second parity program failed: %s", second_at,
               chan_events[index].describe());
    end
  end
  if (second_at == 0) begin
    report_error("tb: the second parity program failure was not reached");
    return;
  end
  clear_exclusion_checked(fail_die);
  repeat (2000) step();
  u_fw.read_log();
  holds = count_logged(ERR_SRC_ALLOC, ERR_PARITY_FAIL);
  unprotected = count_logged(ERR_SRC_ALLOC, ERR_UNPROTECTED);
  $display("tb: %0d parity holds and %0d unprotected stripes logged by the allocator", holds,
           unprotected);
  if (holds != 2 || unprotected != 0) begin
    report_error($sformatf("tb: after the held slot's superblock was erased, a parity failure logged %0d holds and %0d unprotected stripes in all, expected 2 and 0",
                           holds, unprotected));
  end
  if (second_sb != 0) begin
    expect_prompt_pick(second_sb, second_at, "second parity failure, slot held");
    wait_erased(second_sb, second_at, 300_000, ok);
  end

  // Write until superblock 0 is open again and its first stripe is on NAND
  reopened = 1'b0;
  for (int unsigned round = 0; round < 40 && !reopened; round++) begin
    write_lbas(next_lba, 12);
    next_lba += 12;
    rebuild_issue(HOST_FLUSH, 0, 0);
    drain();
    foreach (chan_events[index]) begin
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY &&
          chan_events[index].cmd.block == 0 && chan_events[index].cmd.page == 0 &&
          chan_events[index].issue_cycle > erased_at && chan_events[index].done &&
          chan_events[index].status == CST_OK) begin
        reopened = 1'b1;
      end
    end
  end
  if (!reopened) begin
    report_error("tb: superblock 0 was not written again after its erase");
    return;
  end

  // Stop the GC model, which would take rebuild jobs for victims
  stripes.settle_all();
  gc_model = null;
  record = recon_model.read_record(0);
  layout = new();
  layout.build(record.member, record.rotation);
  layout.stripe_dies(0, dies);
  die = dies[0];
  lbas_on_page(die, 0, 0, next_lba, on_page);
  $display("tb: superblock 0 open again with rotation %0d, die %0d page 0 holds %0d current LBAs",
           record.rotation, die, on_page.size());
  if (on_page.size() == 0) begin
    report_error($sformatf("tb: die %0d page 0 of superblock 0 holds no current data", die));
    return;
  end
  declare_failed(die);
  predict_reads(next_lba, 1'b0);
  foreach (on_page[index]) begin
    if (model.unreadable.exists(on_page[index])) begin
      report_error($sformatf("tb: the model cannot rebuild lba %0d from its new stripe",
                             on_page[index]));
    end
    rebuild_issue(HOST_READ, on_page[index], 1);
  end
  drain(200_000);
  recon_reads = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_READ && chan_events[index].cmd.block == 0 &&
        chan_events[index].cmd.page == 0 && chan_events[index].issue_cycle > first_failure_cycle &&
        in_range(chan_events[index].cmd.handle[0], cfg.recon_handle_base, 128)) begin
      recon_reads++;
    end
  end
  $display("tb: %0d member reads of row 0 of superblock 0 for reconstruction", recon_reads);
  if (recon_reads == 0) begin
    report_error("tb: no read of the new stripe went through reconstruction, so the case is not reached");
  end

  // Every LBA reads back with the die failed. With +wait_rebuild the test
  // also waits for the rebuild, which runs with no host traffic while the
  // reopened superblock is the host stream's open one.
  report_completion_bound("top_hz_held_slot_reopen");
  if ($test$plusargs("wait_rebuild")) begin
    wait_rebuilds(1, rebuild_limit(), ok);
    if (!ok) begin
      foreach (rebuild_record_reads[index]) begin
        if (rebuild_record_reads[index].cycle > first_failure_cycle) begin
          $display("tb: GC record read of superblock %0d at cycle %0d",
                   rebuild_record_reads[index].sb, rebuild_record_reads[index].cycle);
        end
      end
      dump_channels(80);
    end
    rebuild_final_check(next_lba, ok);
  end else begin
    read_all(next_lba);
    check_stripes();
  end
endtask

// A stripe whose parity transfer is given up flags its superblock, which is
// relocated as soon as it is closed while the free count is above GC_START
task automatic test_hz_flag_prompt();
  int unsigned handle;
  int unsigned per_sb;
  int unsigned unprotected;
  int unsigned sb;
  longint unsigned injected_at;
  mdn_ref_cmd entry;
  bit ok;
  hazard_world(small_capacity(), 0, 1);
  stripes.skip_unprotected = 1'b1;
  bring_up();
  per_sb = units_per_superblock();

  // The next write takes the host's next free handle, whose first beat fails
  // every parity read, four attempts in all
  handle = u_host.handle_base + u_host.handle_cursor;
  buf_knobs.read_error_count_at[buffer.addr_of(handle, 0)] = 4;
  injected_at = mdn_tb_pkg::cycle;
  u_host.issue(HOST_WRITE, 0, 1, entry);
  if (entry == null || entry.cmd.handle != handle) begin
    report_error($sformatf("tb: the write took handle %05h, not %05h", entry == null ? 0 :
                           entry.cmd.handle, handle));
    return;
  end
  gc_model.sbs[0].flag_maybe = 1'b1;
  write_lbas(1, per_sb - 1);

  // Find the superblock that the write of LBA 0 was programmed into. GC can
  // relocate the LBA before the writes drain, so its pick and record are
  // checked as soon as it is picked.
  sb = NumBlocks;
  while (sb == NumBlocks && mdn_tb_pkg::cycle - injected_at < 200_000) begin
    foreach (chan_events[index]) begin
      if (sb == NumBlocks && chan_events[index].kind == mdn_tb_chan_event::KIND_DATA &&
          chan_events[index].issue_cycle >= injected_at &&
          chan_events[index].cmd.handle[0] == handle) begin
        sb = chan_events[index].cmd.block;
      end
    end
    if (sb == NumBlocks) begin
      step();
    end
  end
  if (sb == NumBlocks) begin
    report_error("tb: the write of LBA 0 was never programmed");
    return;
  end
  expect_prompt_pick(sb, injected_at, "unprotected stripe");
  if (!recon_model.read_record(sb).flags[RecFlagUnprotected]) begin
    report_error($sformatf("tb: the record of superblock %0d does not carry the unprotected flag", sb));
  end
  drain();
  u_fw.read_log();
  unprotected = count_logged(ERR_SRC_ALLOC, ERR_UNPROTECTED);
  $display("tb: %0d unprotected stripes logged, %0d fault attempts left", unprotected,
           buf_knobs.read_error_count_at.num());
  if (unprotected != 1) begin
    report_error($sformatf("tb: %0d unprotected-stripe entries after a parity read given up, expected 1",
                           unprotected));
  end
  wait_erased(sb, injected_at, 300_000, ok);
  $display("tb: %0d stripes of unprotected superblocks left out of the parity check",
           stripes.unprotected_skipped);
  read_all(per_sb);
  gc_checkpoint(per_sb);
endtask

// Group width 32: the GC stream fills its stripes while it has units to
// place. Handles return once their page has programmed, their XOR request
// has retired and their forwards are released, so the pool of 128 handles
// keeps a stripe of 124 units going. Only the last stripe of a job may hold
// pad units.
task automatic test_hz_gc_wide_fill();
  bit retired_sbs[int unsigned];
  int unsigned counts[int unsigned];
  int unsigned lbas;
  int unsigned usable;
  longint unsigned start;
  int unsigned stripe_units[string];
  int unsigned stripe_pads[string];
  int unsigned padded;
  int unsigned gc_units;
  int unsigned pad_units;
  bit ok;
  if (GroupWidth != 32) begin
    report_error("tb: this test needs a build with a group width of 32");
    return;
  end
  hazard_world(small_capacity(), 0, 0);
  cfg.gc_handle_count = 20'd128;

  // Keep the idle page pad out of the count
  cfg.pad_idle = 16'hFFFF;

  // Superblocks of the first group only, 31 data pages and a parity a row
  usable = 6;
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    if (sb >= usable) begin
      retired_sbs[sb] = 1'b1;
    end else begin
      retired[sb] = ~(MaxDies'({32{1'b1}}));
    end
  end
  bring_up_loaded(counts, retired_sbs);
  lbas = 31 * SectorsPerPage * 4 + 20;
  write_lbas(0, lbas);
  drain(1_000_000);
  close_by_quiesce();
  start = mdn_tb_pkg::cycle;
  flag_by_read(0);
  wait_erased(0, start, 2_000_000, ok);

  // Pad units in the data pages of each GC stripe, from the commands issued
  foreach (chan_events[index]) begin
    mdn_tb_chan_event event_entry;
    string name;
    event_entry = chan_events[index];
    if (event_entry.issue_cycle < start || event_entry.cmd.op != CH_PROGRAM ||
        !(event_entry.kind inside {mdn_tb_chan_event::KIND_GC_DATA, mdn_tb_chan_event::KIND_PAD})) begin
      continue;
    end
    name = $sformatf("superblock %0d row %0d group %0d", event_entry.cmd.block, event_entry.cmd.page,
                     event_entry.die / GroupWidth);
    if (!stripe_units.exists(name)) begin
      stripe_units[name] = 0;
      stripe_pads[name] = 0;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (event_entry.cmd.handle[sector] == cfg.pad_handle) begin
        stripe_pads[name]++;
      end else begin
        stripe_units[name]++;
      end
    end
  end
  padded = 0;
  gc_units = 0;
  pad_units = 0;
  foreach (stripe_units[name]) begin
    if (stripe_units[name] == 0) begin
      continue;
    end
    gc_units += stripe_units[name];
    pad_units += stripe_pads[name];
    $display("tb: GC stripe %s: %0d relocated units, %0d pad units", name, stripe_units[name],
             stripe_pads[name]);
    if (stripe_pads[name] != 0) begin
      padded++;
    end
  end
  $display("MEASURE top_hz_gc_wide_fill_pad_units=%0d", pad_units);
  $display("tb: %0d units relocated in GC stripes with %0d pad units, %0d stripes padded",
           gc_units, pad_units, padded);
  if (gc_units < lbas) begin
    report_error($sformatf("tb: %0d units relocated, the victim held %0d", gc_units, lbas));
  end
  if (padded > 1) begin
    report_error($sformatf("tb: %0d GC stripes hold pad units, expected only the last of the job",
                           padded));
  end
  read_all(lbas);
  gc_checkpoint(lbas);
endtask

// Rebuild with no host traffic while both streams have an open superblock
// that holds the failed die. Both are closed early and the rebuild finishes
// within a bound worked out from the stated rates.
task automatic test_hz_rb_idle_close();
  int unsigned keep[$];
  int unsigned die;
  int unsigned on_die[$];
  int unsigned sectors;
  longint unsigned bound;
  longint unsigned start;
  longint unsigned done_at;
  int unsigned jobs;
  bit ok;
  rebuild_world(small_capacity());
  bring_up();

  // A victim with 30 valid units leaves the GC stream's superblock open
  for (int unsigned lba = 0; lba < 30; lba++) begin
    keep.push_back(lba * 2 + 1);
  end
  victim_with(keep);
  start = mdn_tb_pkg::cycle;
  flag_by_read(1);
  wait_erase_done(0, start, 300_000, ok);

  // The host stream's superblock open with a few units
  write_lbas(200, 6);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  die = data_die_of_first_superblock(1);
  recon_model.lbas_on_die(die, 256, on_die);
  sectors = on_die.size();

  // Bound from the stated rates: each sector needs W - 1 member XORs and a
  // write-out for its reconstruction and one XOR in its GC stripe, each of
  // 256 cycles at 16 bytes a cycle, its member reads and program at the
  // slowest NAND times, and every superblock a job of record, summary and
  // lookups; doubled, plus the early close of both streams
  jobs = NumBlocks;
  bound = 2 * (longint'(sectors) * ((GroupWidth - 1) + 2) * 256 +
               longint'(sectors) * (chan_knobs.read_latency_max + chan_knobs.program_latency_max) +
               longint'(jobs) * 2000) + 4 * (chan_knobs.program_latency_max + 2000);
  $display("tb: %0d sectors on die %0d, rebuild bound %0d cycles", sectors, die, bound);
  declare_failed(die);
  predict_reads(256, 1'b0);
  wait_rebuilds(1, bound, ok);
  done_at = mdn_tb_pkg::cycle;
  $display("MEASURE top_hz_rb_idle_close_cycles=%0d", done_at - first_failure_cycle);
  rebuild_final_check(256, ok);
endtask

// AXI errors on single beats of reconstruction reads: a record beat on the
// DRAM port and a member beat on the buffer port. Each is logged, the read
// is sent again and the sector is rebuilt.
task automatic test_hz_recon_axi_error();
  logic [1:0] responses[2];
  int unsigned beats[2];
  int unsigned lbas[2];
  int unsigned errors_before;
  mdn_tb_nand::location_t where;
  rebuild_world(small_capacity());
  bring_up();
  write_lbas(0, 48);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  u_fw.read_log();
  responses = '{AxiRespSlvErr, AxiRespDecErr};
  beats = '{2, 5};
  lbas = '{5, 22};

  // Record beats: one read of each response
  dram_knobs.read_beat_error_port = DRAM_PORT_RECON;
  for (int unsigned round = 0; round < 2; round++) begin
    logic [39:0] record_addr;
    int unsigned found;
    void'(lba_where(lbas[round], where));
    flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
    record_addr = cfg.record_base + 40'(where.block * SbRecordBytes);
    dram_knobs.read_beat_error_at[record_addr+40'(beats[round]*16)] = responses[round];
    errors_before = dram_knobs.beat_errors.size();
    rebuild_issue(HOST_READ, lbas[round], 1);
    drain();
    flash.read_uncorr_at.delete();
    if (dram_knobs.beat_errors.size() == errors_before) begin
      report_error($sformatf("tb: no record read of superblock %0d hit the fault", where.block));
      dram_knobs.read_beat_error_at.delete();
      continue;
    end
    u_fw.read_log();
    found = 0;
    foreach (u_fw.log_entries[index]) begin
      if (u_fw.log_entries[index].src == ERR_SRC_RECON && u_fw.log_entries[index].code == ERR_AXI) begin
        logic [31:0] info;
        info = u_fw.log_entries[index].info;
        $display("tb: reconstruction AXI entry %08h, beat %0d of id %0d answered %0d", info,
                 dram_knobs.beat_errors[errors_before].beat, dram_knobs.beat_errors[errors_before].id,
                 dram_knobs.beat_errors[errors_before].resp);
        if (info[1:0] == responses[round] && info[7:4] == dram_knobs.beat_errors[errors_before].id[3:0]) begin
          found++;
        end
      end
    end
    if (found == 0) begin
      report_error($sformatf("tb: no reconstruction AXI entry carries response %0d and id %0d of the failed record beat",
                             responses[round], dram_knobs.beat_errors[errors_before].id[3:0]));
    end
    u_fw.log_entries.delete();
  end
  dram_knobs.read_beat_error_port = -1;

  // Member beats in the buffer: beat 3 of every handle of the first context
  for (int unsigned position = 0; position < ReconHandlesPer; position++) begin
    buf_knobs.read_beat_error_at[buffer.addr_of(cfg.recon_handle_base + position, 3)] =
        AxiRespSlvErr;
  end
  void'(lba_where(40, where));
  flash.read_uncorr_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 4'b1 << where.sector;
  errors_before = buf_knobs.beat_errors.size();
  rebuild_issue(HOST_READ, 40, 1);
  drain();
  flash.read_uncorr_at.delete();
  buf_knobs.read_beat_error_at.delete();
  if (buf_knobs.beat_errors.size() == errors_before) begin
    report_error("tb: no member read of the reconstruction hit the fault");
  end else begin
    int unsigned found;
    int unsigned handle;
    void'(buffer.handle_of(buf_knobs.beat_errors[errors_before].burst_addr, handle));
    u_fw.read_log();
    found = 0;
    foreach (u_fw.log_entries[index]) begin
      if (u_fw.log_entries[index].code == ERR_AXI) begin
        $display("tb: AXI entry source %0d info %08h for member handle %05h",
                 u_fw.log_entries[index].src, u_fw.log_entries[index].info, handle);
        if (u_fw.log_entries[index].src == ERR_SRC_PARITY &&
            !u_fw.log_entries[index].info[31] &&
            u_fw.log_entries[index].info[19:0] == handle) begin
          found++;
        end
      end
    end
    if (found == 0) begin
      report_error($sformatf("tb: no parity-unit AXI entry names member handle %05h", handle));
    end
  end
  read_all(48);
  checkpoint(cfg.capacity);
endtask

// Reset in mid-rebuild with a second failed die queued, and resume by the
// procedure of the rebuild unit guide: quiesce, read the checkpoint, clean
// and save, then after the reset declare the checkpointed die first, write
// the checkpoint, enable, and declare the other die once the first is under
// way. The dies sit in different groups, so every LBA is rebuilt.
task automatic test_hz_rb_resume_two_dies();
  int unsigned first_die;
  int unsigned second_die;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  logic [31:0] saved;
  longint unsigned resumed;
  int unsigned lbas;
  bit ok;
  rebuild_world(small_capacity());
  bring_up();

  // Three superblocks closed early with data, so the first rebuild has
  // several jobs and its checkpoint moves before it ends
  lbas = 3 * 3 * units_per_superblock() / (PagesPerBlock - 1);
  for (int unsigned part = 0; part < 3; part++) begin
    write_lbas(part * lbas / 3, lbas / 3);
    rebuild_issue(HOST_FLUSH, 0, 0);
    drain();
    close_by_quiesce();
  end
  first_die = data_die_of_first_superblock(1);
  second_die = NumDies - 1;
  if (second_die / GroupWidth == first_die / GroupWidth) begin
    report_error($sformatf("tb: this build has one group, so dies %0d and %0d share it", first_die,
                           second_die));
    return;
  end
  declare_failed(first_die);
  predict_reads(lbas, 1'b0);
  declare_failed(second_die);
  predict_reads(lbas, 1'b0);

  // Wait until the first die has a finished job and the second is queued
  checkpoint_value = 0;
  status = 0;
  for (int unsigned poll = 0; poll < 20_000 && status[31:24] == 0 &&
       (checkpoint_value == 0 || !status[0]); poll++) begin
    read_rebuild(status, checkpoint_value, progress);
  end
  $display("tb: cycle %0d, rebuild status %08h checkpoint %0d walk %0d", mdn_tb_pkg::cycle, status,
           checkpoint_value, progress);
  if (checkpoint_value == 0 || !status[0] || status[15:8] != first_die || status[18:16] != 1) begin
    report_error($sformatf("tb: expected die %0d under way with a finished job and one die queued, status %08h checkpoint %0d",
                           first_die, status, checkpoint_value));
  end
  quiesce_and_save();
  u_fw.read_reg(RegRebuildCheckpoint, saved);
  $display("tb: cycle %0d, checkpoint %0d of die %0d saved, reset", mdn_tb_pkg::cycle, saved,
           first_die);
  reset_dut(20);
  quiesced = 1'b0;
  step();
  u_fw.configure();
  u_fw.table_load();
  u_fw.write_reg(RegDieSelect, first_die);
  u_fw.write_reg(RegDieCommand, DieCommandDeclareFailed);
  u_fw.write_reg(RegRebuildCheckpoint, saved);
  resumed = mdn_tb_pkg::cycle;
  enable_allowed = 1'b1;
  u_fw.enable();

  // The second die only once the first is under way
  status = 0;
  while (!(status[0] && status[15:8] == first_die) && mdn_tb_pkg::cycle - resumed < 50_000) begin
    u_fw.read_reg(RegRebuildStatus, status);
  end
  if (!(status[0] && status[15:8] == first_die)) begin
    report_error($sformatf("tb: die %0d not under way after the resume, status %08h", first_die,
                           status));
  end
  u_fw.write_reg(RegDieSelect, second_die);
  u_fw.write_reg(RegDieCommand, DieCommandDeclareFailed);
  for (int unsigned index = 0; index < 24; index++) begin
    rebuild_issue(HOST_READ, $urandom_range(lbas - 1), 1);
  end
  read_all(lbas);
  wait_rebuilds(2, 2 * rebuild_limit(), ok);
  report_completion_bound("top_hz_rb_resume_two_dies");
  rebuild_final_check(lbas, ok);
endtask

// The reduced case of the many-reconstruction test: in one stripe each data
// page has a different sector uncorrectable, so every sector can still be
// rebuilt from the same sector of the other members. Reads one at a time,
// then all at once.
task automatic test_hz_recon_sector_mix();
  int unsigned per_row;
  rebuild_world(small_capacity());
  cfg.fail_threshold = 8'd255;
  bring_up();
  per_row = units_per_superblock() / (PagesPerBlock - 1);
  write_lbas(0, 2 * per_row);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  fault_every_page(0, 1);
  foreach (flash.read_uncorr_at[page_key]) begin
    $display("tb: die %0d block %0d page %0d reads sectors %b uncorrectable",
             mdn_tb_nand::die_of_key(page_key), 0, mdn_tb_nand::page_of_key(page_key),
             flash.read_uncorr_at[page_key]);
  end
  predict_reads(2 * per_row, 1'b0);
  for (int unsigned lba = 0; lba < per_row; lba++) begin
    if (model.unreadable.exists(lba)) begin
      report_error($sformatf("tb: the model cannot rebuild lba %0d", lba));
    end
    rebuild_issue(HOST_READ, lba, 1);
    drain(100_000);
  end
  for (int unsigned lba = 0; lba < per_row; lba++) begin
    rebuild_issue(HOST_READ, lba, 1);
  end
  rebuild_issue(HOST_READ, 0, per_row);
  drain(200_000);
  flash.read_uncorr_at.delete();
  u_fw.read_log();
  read_all(2 * per_row);
  checkpoint(cfg.capacity);
endtask

// Superblock 0 has two members, one data page and its parity a row, so the
// summary page of the host stream's open superblock falls on the data die
// that fails. With no host traffic the superblock is closed early, its
// summary page is left to its stripe's parity, and the rebuild must still
// finish in the superblocks of three members.
task automatic test_hz_rb_two_members();
  sb_record_t record;
  mdn_ref_layout layout;
  int unsigned die;
  int unsigned sectors;
  int unsigned on_die[$];
  longint unsigned bound;
  bit ok;
  rebuild_world(small_capacity());
  retired[0] = ~MaxDies'(32'hA);
  bring_up();
  write_lbas(0, 8);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  record = recon_model.read_record(0);
  layout = new();
  layout.build(record.member, record.rotation);
  die = layout.data_dies[0];
  recon_model.lbas_on_die(die, 8, on_die);
  sectors = on_die.size();
  bound = 2 * (longint'(sectors) * ((GroupWidth - 1) + 2) * 256 +
               longint'(sectors) * (chan_knobs.read_latency_max + chan_knobs.program_latency_max) +
               longint'(NumBlocks) * 2000) + 4 * (chan_knobs.program_latency_max + 2000);
  $display("tb: superblock 0 members %b, data die %0d holds %0d sectors, rebuild bound %0d cycles",
           record.member[NumDies-1:0], die, sectors, bound);
  if (layout.data_dies.size() != 1) begin
    report_error($sformatf("tb: %0d data dies a row, expected 1", layout.data_dies.size()));
  end
  declare_failed(die);
  predict_reads(8, 1'b0);
  wait_rebuilds(1, bound, ok);
  if (!ok) begin
    foreach (rebuild_record_reads[index]) begin
      if (rebuild_record_reads[index].cycle > first_failure_cycle) begin
        $display("tb: GC record read of superblock %0d at cycle %0d",
                 rebuild_record_reads[index].sb, rebuild_record_reads[index].cycle);
      end
    end
    dump_channels(60);
    return;
  end
  rebuild_final_check(8, ok);
endtask
