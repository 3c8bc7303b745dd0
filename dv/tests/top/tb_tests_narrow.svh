// Victims written before a die failure or exclusion and relocated into narrower superblocks,
// included in the bench module after every other test's processes

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Cycles for which every STATUS read must show GC_NO_SPACE with host writes waiting before the
// host makes space, and cycles of silence at the host ports with commands outstanding that count
// as a hang. The hang limit lies above the space window, and both above PAD_IDLE.
localparam longint unsigned NarrowSpaceCycles = 60_000;
localparam longint unsigned NarrowHangCycles = 200_000;

// Cycles within which a flagged victim must be erased once the traffic has stopped
localparam longint unsigned NarrowEraseCycles = 600_000;

// Superblocks in use: the proof build's eight, or the first eight of a larger build
localparam int unsigned NarrowUsable = NumBlocks > 8 ? 8 : NumBlocks;

int unsigned narrow_trims;
int unsigned narrow_space_makes;
int unsigned narrow_refusals_seen;
int unsigned narrow_resent;

// Cycle from which the hang report lists the GC unit's record reads and the GC pages
longint unsigned narrow_report_since;

// What the ports show of GC since a cycle: the records the GC unit read (victims and rebuild
// jobs), the GC data pages programmed into each superblock and the erases
task automatic narrow_report_gc(longint unsigned since);
  int unsigned gc_pages[int unsigned];
  int unsigned erases[int unsigned];
  string text;
  logic [31:0] rebuild_status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  text = "";
  foreach (rebuild_record_reads[index]) begin
    if (rebuild_record_reads[index].cycle >= since) begin
      text = {text, $sformatf(" %0d@%0d", rebuild_record_reads[index].sb,
                              rebuild_record_reads[index].cycle)};
    end
  end
  $display("tb: GC record reads since cycle %0d (superblock@cycle):%s", since,
           text == "" ? " none" : text);
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle < since) begin
      continue;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      gc_pages[chan_events[index].cmd.block]++;
    end else if (chan_events[index].kind == mdn_tb_chan_event::KIND_ERASE) begin
      erases[chan_events[index].cmd.block]++;
    end
  end
  text = "";
  foreach (gc_pages[block]) begin
    text = {text, $sformatf(" superblock %0d: %0d (members %h)", block, gc_pages[block],
                            narrow_record(block).member[NumDies-1:0])};
  end
  $display("tb: GC data pages since cycle %0d:%s", since, text == "" ? " none" : text);
  text = "";
  foreach (erases[block]) begin
    text = {text, $sformatf(" superblock %0d on %0d dies", block, erases[block])};
  end
  $display("tb: erases since cycle %0d:%s", since, text == "" ? " none" : text);
  read_rebuild(rebuild_status, checkpoint_value, progress);
  $display("tb: REBUILD_STATUS %08h, REBUILD_CHECKPOINT %0d, REBUILD_PROGRESS %0d",
           rebuild_status, checkpoint_value, progress);
endtask

// End the test once the host ports stay silent for the given cycles while a command is
// outstanding or offered, with what the ports show of GC
task automatic narrow_watch_hang(longint unsigned limit);
  fork
    forever begin
      step();
      if ((u_host.outstanding() != 0 || host_cmd_valid) &&
          mdn_tb_pkg::cycle - ports_last_move > limit) begin
        logic [31:0] status;
        logic [31:0] free_count;
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegFreeCount, free_count);
        narrow_report_gc(narrow_report_since);
        report_error($sformatf(
                     "tb: cycle %0d, hang, no command taken or completed at the host ports for %0d cycles (since cycle %0d), %0d commands outstanding, STATUS %s, FREE_COUNT %0d, %s",
                     mdn_tb_pkg::cycle, limit, ports_last_move, u_host.outstanding(),
                     last_row_status_text(status), free_count,
                     host_cmd_valid ? $sformatf("%s of LBA %0d offered and not taken",
                                                host_cmd.op.name(), host_cmd.lba) :
                                      "no command offered"));
        finish_test();
      end
    end
  join_none
endtask

// Start a new drive on the superblocks in use. The table image is written through the GC
// model, so a test without one gets a model for the bring-up only.
task automatic narrow_bring_up();
  bit retired_sbs[int unsigned];
  int unsigned erase_counts[int unsigned];
  bit own_model;
  if (NumBlocks <= NarrowUsable) begin
    bring_up();
    return;
  end
  for (int unsigned sb = NarrowUsable; sb < NumBlocks; sb++) begin
    retired_sbs[sb] = 1'b1;
  end
  own_model = gc_model == null;
  if (own_model) begin
    gc_model = new(model);
    stripes  = new();
  end
  bring_up_loaded(erase_counts, retired_sbs);
  if (own_model) begin
    gc_model = null;
  end
endtask

// Data units of a superblock with the given members
function automatic int unsigned narrow_units(logic [MaxDies-1:0] member);
  mdn_ref_layout layout;
  layout = new();
  layout.build(member, 0);
  return layout.data_per_row * (PagesPerBlock - 1) * SectorsPerPage;
endfunction

function automatic logic [MaxDies-1:0] narrow_all_dies();
  return {MaxDies{1'b1}} >> (MaxDies - NumDies);
endfunction

// Record of a superblock as the GC unit would read it
function automatic sb_record_t narrow_record(int unsigned sb);
  logic [1023:0] bits;
  dram.read_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, bits);
  return sb_record_t'(bits);
endfunction

// Superblocks whose summary row has been programmed on every member and which have not been
// erased since
function automatic bit narrow_closed(int unsigned sb);
  sb_record_t record;
  mdn_ref_layout layout;
  int unsigned done;
  int unsigned members;
  int summary_row;
  longint unsigned since;
  since = 0;
  summary_row = -1;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.block != sb) begin
      continue;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_ERASE) begin
      since = chan_events[index].issue_cycle;
      summary_row = -1;
    end else if (chan_events[index].kind == mdn_tb_chan_event::KIND_SUMMARY) begin
      summary_row = chan_events[index].cmd.page;
    end
  end
  if (summary_row < 0) begin
    return 1'b0;
  end
  record = narrow_record(sb);
  layout = new();
  layout.build(record.member & ~record.retired, record.rotation);
  members = 0;
  for (int unsigned die = 0; die < NumDies; die++) begin
    members += layout.is_member(die);
  end
  done = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.block == sb &&
        chan_events[index].cmd.page == summary_row && chan_events[index].issue_cycle > since &&
        chan_events[index].done) begin
      done++;
    end
  end
  return members != 0 && done >= members;
endfunction

// Current LBAs whose data lies in one superblock
function automatic void narrow_lbas_in(int unsigned sb, int unsigned lba_count,
                                       ref int unsigned lbas[$]);
  lbas.delete();
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    mdn_tb_nand::location_t where;
    if (lba_where(lba, where) && where.block == sb) begin
      lbas.push_back(lba);
    end
  end
endfunction

// Make space as the interface guide tells you to when GC has no victim that gains space: trim a
// window of a quarter of the LBAs, eight at a time, and wait for the trims
task automatic narrow_make_space(int unsigned lba_count, string why);
  mdn_ref_cmd trims[$];
  logic [31:0] status;
  logic [31:0] free_count;
  int unsigned first;
  int unsigned span;
  longint unsigned start;
  bit done;
  span = lba_count / 4;
  first = $urandom_range(lba_count - span);
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %s, STATUS %s, FREE_COUNT %0d: trimming LBAs %0d to %0d",
           mdn_tb_pkg::cycle, why, last_row_status_text(status), free_count, first,
           first + span - 1);
  for (int unsigned lba = first; lba < first + span; lba += 8) begin
    mdn_ref_cmd entry;
    u_host.issue(HOST_TRIM, lba, first + span - lba < 8 ? first + span - lba : 8, entry);
    trims.push_back(entry);
  end
  narrow_trims += trims.size();
  narrow_space_makes++;
  start = mdn_tb_pkg::cycle;
  done = 1'b0;
  while (!done && mdn_tb_pkg::cycle - start < NarrowHangCycles) begin
    repeat (16) step();
    done = 1'b1;
    foreach (trims[index]) begin
      done &= trims[index].completed;
    end
  end
  foreach (trims[index]) begin
    if (!trims[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d did not complete within %0d cycles",
                             trims[index].describe(), trims[index].accept_cycle,
                             NarrowHangCycles));
    end
  end
endtask

// Random writes of one to four units to LBAs from first on, with reads among them, at most 16
// commands outstanding, until the given units have been written. The port must take every command in time: it may
// hold a write only until GC makes space, or while GC_NO_SPACE is set, when it refuses a write
// that finds no room. The host makes space once writes have been refused or have waited for
// space that long.
task automatic narrow_traffic(int unsigned first, int unsigned lba_count, int unsigned units,
                              int unsigned read_pct, ref mdn_ref_cmd writes[$]);
  int unsigned written;
  int unsigned next_report;
  written = 0;
  next_report = units / 4;
  while (written < units) begin
    int unsigned count;
    int unsigned lba;
    if (u_host.no_space_refusals.size() > narrow_refusals_seen) begin
      narrow_refusals_seen = u_host.no_space_refusals.size();
      narrow_make_space(lba_count, $sformatf("%0d writes refused for want of space",
                                             narrow_refusals_seen));
    end else if (mid_row_space_wanted(NarrowSpaceCycles)) begin
      narrow_make_space(lba_count, "writes wait with GC_NO_SPACE set");
    end
    count = $urandom_range(4, 1);
    lba = $urandom_range(lba_count - count, first);
    ports_wait_below(16);
    if ($urandom_range(99) < read_pct) begin
      u_host.read(lba, count);
    end else begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_WRITE, lba, count, entry);
      writes.push_back(entry);
      written += count;
    end
    if (written >= next_report) begin
      logic [31:0] free_count;
      u_fw.read_reg(RegFreeCount, free_count);
      $display("tb: cycle %0d, %0d of %0d units written, %0d outstanding, %0d refused, FREE_COUNT %0d",
               mdn_tb_pkg::cycle, written, units, u_host.outstanding(),
               u_host.no_space_refusals.size(), free_count);
      next_report += units / 4;
    end
  end
endtask

// Send the refused writes again, once each, at most eight outstanding
task automatic narrow_resend();
  int unsigned last;
  last = u_host.no_space_refusals.size();
  for (int unsigned index = narrow_resent; index < last; index++) begin
    mdn_ref_cmd refused;
    refused = u_host.no_space_refusals[index];
    ports_wait_below(8);
    if (refused.cmd.op == HOST_WRITE) begin
      u_host.write(refused.cmd.lba, refused.cmd.count);
    end else begin
      u_host.flush();
    end
  end
  narrow_resent = last;
  drain(600_000);
  $display("tb: cycle %0d, %0d refused commands sent again, %0d refused in all", mdn_tb_pkg::cycle,
           last, u_host.no_space_refusals.size());
endtask

// Each refusal for want of space came at once, while STATUS showed GC_NO_SPACE with host writes
// waiting (interface guide, Host command port)
function automatic void narrow_check_refusals();
  foreach (u_host.no_space_refusals[index]) begin
    mdn_ref_cmd entry;
    entry = u_host.no_space_refusals[index];
    if (entry.complete_cycle - entry.accept_cycle > ProgressRefuseCycles) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, not at once",
                             entry.describe(), entry.accept_cycle, entry.complete_cycle));
    end
    if (!progress_no_space_between(entry.accept_cycle - 16, entry.complete_cycle + 64)) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, and STATUS did not show GC_NO_SPACE with writes waiting then",
                             entry.describe(), entry.accept_cycle, entry.complete_cycle));
    end
  end
endfunction

// Every write of the list completed, refused ones included
function automatic void narrow_check_writes(ref mdn_ref_cmd writes[$], input string phase);
  int unsigned open;
  open = 0;
  foreach (writes[index]) begin
    if (!writes[index].completed) begin
      open++;
      report_error($sformatf("tb: %s taken at cycle %0d (%s) never completed",
                             writes[index].describe(), writes[index].accept_cycle, phase));
    end
  end
  $display("tb: %0d writes %s, %0d open", writes.size(), phase, open);
endfunction

// Wait until every member erase of a superblock issued after a cycle has reported
task automatic narrow_wait_erased(int unsigned sb, longint unsigned since, string what);
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (!erase_done_since(sb, since) && mdn_tb_pkg::cycle - start < NarrowEraseCycles) begin
    repeat (64) step();
  end
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  if (!erase_done_since(sb, since)) begin
    report_error($sformatf("tb: superblock %0d (%s) not erased within %0d cycles after the traffic, STATUS %s, FREE_COUNT %0d",
                           sb, what, NarrowEraseCycles, last_row_status_text(status),
                           free_count));
  end else begin
    $display("tb: cycle %0d, superblock %0d (%s) erased, STATUS %s, FREE_COUNT %0d",
             mdn_tb_pkg::cycle, sb, what, last_row_status_text(status), free_count);
  end
endtask

// GC data pages programmed after a cycle into superblocks whose members leave out a die
function automatic int unsigned narrow_gc_pages_without(int unsigned die, longint unsigned since);
  int unsigned count;
  count = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA &&
        chan_events[index].issue_cycle > since && chan_events[index].done &&
        chan_events[index].status == CST_OK &&
        !narrow_record(chan_events[index].cmd.block).member[die]) begin
      count++;
    end
  end
  return count;
endfunction

// A die is declared failed after the drive has been filled and the LBAs past the first
// superblock's have been overwritten, which leaves every closed superblock with the die as a
// member and the first one full. The die chosen holds the parity of the closed superblock with
// the most valid units, so that superblock keeps all its data readable. A corrected read with a
// high error count flags it, and GC must relocate it whatever the free count, into superblocks
// that leave the failed die out and hold fewer units than it does.
// Sustained random writes of three times the LBA count follow, with the rebuild running. Every
// accepted command must complete and every read return the newest data (interface guide, Host
// command port, Read, Garbage collection). The port may refuse a write only at once while
// STATUS.GC_NO_SPACE is set and writes wait, and the host then trims to make space.
task automatic test_gc_narrow_declared();
  mdn_ref_cmd writes[$];
  mdn_ref_layout layout;
  sb_record_t record;
  logic [31:0] status;
  logic [31:0] free_count;
  int unsigned lba_count;
  int unsigned narrow;
  int unsigned victim;
  int unsigned best;
  int unsigned die;
  int unsigned lbas[$];
  int unsigned flag_lba;
  int unsigned volume;
  int unsigned rounds;
  int unsigned kept;
  longint unsigned fail_cycle;
  longint unsigned flag_cycle;
  mdn_tb_nand::location_t where;
  bit ok;
  narrow = narrow_units(narrow_all_dies() & ~(MaxDies'(1) << 0));
  if (!$value$plusargs("lbas=%d", lba_count)) begin
    lba_count = (NarrowUsable - 4) * narrow * 9 / 14;
  end
  if (!$value$plusargs("volume=%d", volume)) begin
    volume = 3;
  end
  if (!$value$plusargs("rounds=%d", rounds)) begin
    rounds = 2;
  end
  rebuild_world(lba_count);
  cfg.gc_start = 3;
  cfg.gc_threshold = 2;
  narrow_trims = 0;
  narrow_space_makes = 0;
  narrow_refusals_seen = 0;
  narrow_resent = 0;
  narrow_bring_up();
  u_host.quiet = 1'b1;
  model.no_space_allowed = 1'b1;
  progress_status_reads.delete();
  progress_poll_status();
  narrow_report_since = 0;
  narrow_watch_hang(NarrowHangCycles);
  $display("tb: %0d LBAs, %0d units a superblock of every die, about %0d with a die left out",
           lba_count, units_per_superblock(), narrow);

  // Fill the LBAs in order, then overwrite those past the first superblock's at random, twice
  // the LBA count in all (+rounds)
  kept = units_per_superblock();
  for (int unsigned lba = 0; lba < lba_count; lba += 4) begin
    ports_wait_below(16);
    u_host.write(lba, lba + 4 <= lba_count ? 4 : lba_count - lba);
  end
  narrow_traffic(kept, lba_count, rounds * lba_count, 0, writes);
  drain(400_000);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, LBAs written, LBAs %0d on overwritten %0d times their count, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, kept, rounds, free_count);

  // The closed superblock of every die with the most valid units, and its parity die
  victim = NumBlocks;
  best = 0;
  for (int unsigned sb = 0; sb < NarrowUsable; sb++) begin
    if (!narrow_closed(sb) || narrow_record(sb).member[NumDies-1:0] != narrow_all_dies()) begin
      continue;
    end
    narrow_lbas_in(sb, lba_count, lbas);
    if (lbas.size() > best) begin
      best = lbas.size();
      victim = sb;
    end
  end
  if (victim == NumBlocks) begin
    pair_not_reached("no closed superblock of every die after the overwrites");
    return;
  end
  record = narrow_record(victim);
  layout = new();
  layout.build(record.member, record.rotation);
  die = layout.parity_of_group[0];
  narrow = narrow_units(narrow_all_dies() & ~(MaxDies'(1) << die));
  $display("tb: superblock %0d holds %0d valid units with parity on die %0d, a superblock without the die holds %0d",
           victim, best, die, narrow);
  if (best <= narrow) begin
    pair_not_reached($sformatf("superblock %0d holds %0d valid units, which fit one superblock of %0d",
                               victim, best, narrow));
  end

  // Fail the parity die, then flag the superblock with a corrected read of one of its LBAs
  fail_cycle = mdn_tb_pkg::cycle;
  narrow_report_since = fail_cycle;
  declare_failed(die);
  predict_reads(lba_count, 1'b0);
  narrow_lbas_in(victim, lba_count, lbas);
  flag_lba = lbas[$urandom_range(lbas.size() - 1)];
  void'(lba_where(flag_lba, where));
  flag_cycle = mdn_tb_pkg::cycle;
  flag_by_read(flag_lba);
  drain(200_000);
  flash.read_corr_high_at.delete(mdn_tb_nand::key(where.die, where.block, where.page));
  $display("tb: cycle %0d, superblock %0d flagged by a corrected read of LBA %0d on die %0d page %0d",
           mdn_tb_pkg::cycle, victim, flag_lba, where.die, where.page);

  // Sustained writes with the die failed
  writes.delete();
  narrow_traffic(0, lba_count, volume * lba_count, 20, writes);
  drain(600_000);
  narrow_check_writes(writes, "after the failure");
  narrow_wait_erased(victim, flag_cycle, "flagged, written before the failure");
  $display("tb: %0d GC data pages programmed into superblocks without die %0d since the failure",
           narrow_gc_pages_without(die, fail_cycle), die);
  if (narrow_gc_pages_without(die, fail_cycle) * SectorsPerPage <= narrow) begin
    pair_not_reached($sformatf("GC placed at most %0d units into superblocks without die %0d",
                               narrow_gc_pages_without(die, fail_cycle) * SectorsPerPage, die));
  end

  // Refused writes sent again, then the rebuild, every LBA and the L2P table
  narrow_resend();
  progress_polling = 1'b0;
  narrow_check_refusals();
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d refusals for want of space, %0d times space made with %0d trims, STATUS %s, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, u_host.no_space_refusals.size(), narrow_space_makes, narrow_trims,
           last_row_status_text(status), free_count);
  model.no_space_allowed = 1'b0;
  wait_rebuilds(1, rebuild_limit(), ok);
  rebuild_final_check(lba_count, ok);
endtask

// Last row of a superblock with a host data program since its last erase, or -1
function automatic int narrow_host_row(int unsigned block);
  int row;
  row = -1;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.block != block) begin
      continue;
    end
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_ERASE) begin
      row = -1;
    end else if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA &&
                 int'(chan_events[index].cmd.page) > row) begin
      row = chan_events[index].cmd.page;
    end
  end
  return row;
endfunction

// Host data programs of one row of a superblock that fail on the given data dies, armed until
// the row's programs on those dies have been seen at the channel port
bit narrow_fail_armed;
mdn_tb_chan_event narrow_failed[$];

task automatic narrow_fail_row(int unsigned block, int unsigned row, int unsigned dies[$]);
  narrow_failed.delete();
  narrow_fail_armed = 1'b1;
  foreach (dies[index]) begin
    flash.program_fail_at[mdn_tb_nand::key(dies[index], block, row)] = 1'b1;
  end
  fork
    begin
      int unsigned seen;
      seen = 0;
      while (narrow_fail_armed) begin
        while (seen < chan_events.size()) begin
          mdn_tb_chan_event entry;
          entry = chan_events[seen];
          seen++;
          if (entry.cmd.op != CH_PROGRAM || entry.cmd.block != block || entry.cmd.page != row) begin
            continue;
          end
          foreach (dies[index]) begin
            if (entry.die == dies[index]) begin
              narrow_failed.push_back(entry);
              $display("tb: cycle %0d, %s will fail", mdn_tb_pkg::cycle, entry.describe());
            end
          end
        end
        if (narrow_failed.size() == dies.size()) begin
          narrow_fail_armed = 1'b0;
        end
        step();
      end
    end
  join_none
endtask

// The drive is filled to near the capacity that superblocks without two of its dies give, and
// random writes of one LBA count bring it to its steady state, with the free count at about two.
// Two host data programs of the last data row but one of the host stream's open superblock then
// fail on different data dies (with +early, right after the fill, at the middle
// row or later, and the LBAs are overwritten in order up to it). Both dies are excluded from the
// superblocks opened afterwards (interface guide, Placement), which hold a third of the units of
// one of every die in the proof build. The failed superblock closes early and is a flagged
// victim whose valid units fill more than one of them. Random writes of three times the LBA
// count follow. Every accepted command must complete and every read return the newest data. The
// port may refuse a write only at once while STATUS.GC_NO_SPACE is set and writes wait, and the
// host then trims to make space.
task automatic test_gc_narrow_excluded();
  mdn_ref_cmd writes[$];
  mdn_ref_layout layout;
  sb_record_t record;
  logic [31:0] status;
  logic [31:0] free_count;
  logic [MaxDies-1:0] left;
  int unsigned lba_count;
  int unsigned narrow;
  int unsigned block;
  int unsigned row;
  int unsigned dies[$];
  int unsigned volume;
  int pick;
  int host_block;
  longint unsigned start;
  bit early;
  bit ok;
  if (!$value$plusargs("volume=%d", volume)) begin
    volume = 3;
  end
  early = $test$plusargs("early");

  // Superblocks that leave out two data dies of group 0
  layout = new();
  layout.build(narrow_all_dies(), 0);
  left = narrow_all_dies() & ~(MaxDies'(1) << layout.data_dies[0]) &
      ~(MaxDies'(1) << layout.data_dies[1]);
  narrow = narrow_units(left);
  if (!$value$plusargs("lbas=%d", lba_count)) begin
    lba_count = (NarrowUsable - 4) * narrow * 6 / 7;
  end
  gc_world(lba_count, 2, 3);
  bench_check.ordered_units = 1'b0;
  narrow_trims = 0;
  narrow_space_makes = 0;
  narrow_refusals_seen = 0;
  narrow_resent = 0;
  narrow_bring_up();
  u_host.quiet = 1'b1;
  model.no_space_allowed = 1'b1;
  progress_status_reads.delete();
  progress_poll_status();
  narrow_report_since = 0;
  narrow_watch_hang(NarrowHangCycles);
  $display("tb: %0d LBAs, %0d units a superblock of every die, %0d with two dies left out",
           lba_count, units_per_superblock(), narrow);

  // Fill the LBAs in order
  for (int unsigned lba = 0; lba < lba_count; lba += 4) begin
    ports_wait_below(16);
    u_host.write(lba, lba + 4 <= lba_count ? 4 : lba_count - lba);
  end
  drain(400_000);

  // Without +early, write at random for one LBA count, and on until the host stream places
  // early enough in a superblock to leave three rows before the last data row
  if (!early) begin
    narrow_traffic(0, lba_count, lba_count, 20, writes);
    for (int round = 0; round < 64; round++) begin
      host_block = host_block_now();
      if (host_block >= 0 && narrow_host_row(host_block) + 5 <= int'(PagesPerBlock)) begin
        break;
      end
      narrow_traffic(0, lba_count, 8, 20, writes);
    end
  end

  // Two data dies of the host stream's open superblock fail at its last data row but one, or two
  // rows past the one it places if that is later, with +early at its middle row or later
  host_block = host_block_now();
  if (host_block < 0) begin
    pair_not_reached("no host data program was seen");
    return;
  end
  block = host_block;
  record = narrow_record(block);
  layout = new();
  layout.build(record.member & ~record.retired, record.rotation);
  row = narrow_host_row(block) + 2;
  if (early && row < (PagesPerBlock - 1) / 2 + 1) begin
    row = (PagesPerBlock - 1) / 2 + 1;
  end else if (!early && row < PagesPerBlock - 3) begin
    row = PagesPerBlock - 3;
  end
  if (row >= PagesPerBlock - 1) begin
    pair_not_reached($sformatf("the host stream places row %0d of superblock %0d, too late for a failed row",
                               narrow_host_row(block), block));
    return;
  end
  dies.delete();
  dies.push_back(layout.data_dies[0]);
  dies.push_back(layout.data_dies[1]);
  left = record.member & ~record.retired & ~(MaxDies'(1) << dies[0]) & ~(MaxDies'(1) << dies[1]);
  narrow = narrow_units(left);
  $display("tb: cycle %0d, host data programs of superblock %0d row %0d fail on dies %0d and %0d, superblocks without them hold %0d units",
           mdn_tb_pkg::cycle, block, row, dies[0], dies[1], narrow);
  narrow_report_since = mdn_tb_pkg::cycle;
  narrow_fail_row(block, row, dies);

  // With +early, overwrite the LBAs in order until the failed row is reached, which leaves the
  // superblock holding mostly valid units, then write at random
  start = mdn_tb_pkg::cycle;
  for (int unsigned lba = 0; early && lba < lba_count && narrow_failed.size() < dies.size();
       lba += 4) begin
    mdn_ref_cmd entry;
    ports_wait_below(16);
    u_host.issue(HOST_WRITE, lba, lba + 4 <= lba_count ? 4 : lba_count - lba, entry);
    writes.push_back(entry);
  end
  narrow_traffic(0, lba_count, volume * lba_count, 20, writes);
  drain(600_000);
  narrow_check_writes(writes, "after the fill");
  if (narrow_failed.size() != dies.size()) begin
    pair_not_reached($sformatf("%0d of the %0d host data programs of superblock %0d row %0d were seen",
                               narrow_failed.size(), dies.size(), block, row));
  end
  foreach (narrow_failed[index]) begin
    if (!narrow_failed[index].done || narrow_failed[index].status != CST_PROG_FAIL) begin
      report_error($sformatf("tb: %s did not report a program failure",
                             narrow_failed[index].describe()));
    end
  end
  narrow_fail_armed = 1'b0;
  foreach (dies[index]) begin
    logic [31:0] value;
    flash.program_fail_at.delete(mdn_tb_nand::key(dies[index], block, row));
    read_die_status(dies[index], value);
    $display("tb: DIE_STATUS of die %0d: %08h", dies[index], value);
    if ((value & DieStatusExcluded) == 0 || (value & DieStatusFailed) != 0) begin
      report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after its failed program, expected excluded and not failed",
                             dies[index], value));
    end
  end
  if (flash.program_failures != dies.size()) begin
    report_error($sformatf("tb: %0d program failures, expected the %0d injected",
                           flash.program_failures, dies.size()));
  end

  // The failed superblock must have been picked and erased, and its first pick after the
  // failures held more valid units than a superblock without the failed dies
  pick = -1;
  foreach (gc_model.picks[index]) begin
    if (pick < 0 && gc_model.picks[index].sb == block && gc_model.picks[index].cycle >= start) begin
      pick = index;
    end
  end
  if (pick < 0) begin
    wait_pick(block, start, NarrowEraseCycles, ok);
    pick = pick_of(block, start);
  end
  if (pick >= 0) begin
    $display("tb: superblock %0d picked at cycle %0d with %0d to %0d valid units, %0d data pages",
             block, gc_model.picks[pick].cycle, gc_model.picks[pick].valid.lo,
             gc_model.picks[pick].valid.hi, gc_model.picks[pick].data_pages);
    if (gc_model.picks[pick].valid.lo <= narrow) begin
      pair_not_reached($sformatf("superblock %0d was picked with %0d to %0d valid units, which fit one superblock of %0d",
                                 block, gc_model.picks[pick].valid.lo,
                                 gc_model.picks[pick].valid.hi, narrow));
    end
    narrow_wait_erased(block, gc_model.picks[pick].cycle, "flagged by its failed programs");
  end

  // Refused writes sent again, then every LBA, the L2P table and the table image
  narrow_resend();
  progress_polling = 1'b0;
  narrow_check_refusals();
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, %0d refusals for want of space, %0d times space made with %0d trims, STATUS %s, FREE_COUNT %0d",
           mdn_tb_pkg::cycle, u_host.no_space_refusals.size(), narrow_space_makes, narrow_trims,
           last_row_status_text(status), free_count);
  model.no_space_allowed = 1'b0;
  read_all(lba_count);
  gc_checkpoint(lba_count);
endtask
