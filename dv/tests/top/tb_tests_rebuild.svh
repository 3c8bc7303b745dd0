// Degraded-read and rebuild tests, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// NAND read time of the throughput test, the same in both phases
localparam int unsigned ThroughputTestRead = 4000;

mdn_ref_recon recon_model;
mdn_ref_cmd rebuild_commands[$];
longint unsigned first_failure_cycle;
int unsigned stripes_checked;
int unsigned gc_stripes_checked;
int unsigned stripes_skipped;
int unsigned stripes_erased;

// Superblock records read by the GC unit, which marks each relocation job
typedef struct {
  longint unsigned cycle;
  int unsigned     sb;
} record_read_t;

record_read_t rebuild_record_reads[$];

// Superblock records read by the metadata unit, which include each stream's open
record_read_t meta_record_reads[$];

always @(posedge clk) begin
  if (rst_n && dram_arvalid && dram_arready && dram_araddr >= cfg.record_base &&
      dram_araddr < cfg.record_base + 40'(NumBlocks * SbRecordBytes) &&
      ((dram_araddr - cfg.record_base) & 40'(SbRecordBytes - 1)) == 0) begin
    if (dram_arid[AxiIdW-1-:AxiPortW] == DRAM_PORT_GC) begin
      rebuild_record_reads.push_back('{cycle: mdn_tb_pkg::cycle,
                                       sb: int'((dram_araddr - cfg.record_base) >> SbRecordShift)});
    end
    if (dram_arid[AxiIdW-1-:AxiPortW] == DRAM_PORT_META) begin
      meta_record_reads.push_back('{cycle: mdn_tb_pkg::cycle,
                                    sb: int'((dram_araddr - cfg.record_base) >> SbRecordShift)});
    end
  end
end

// Cycles a rebuild may take in these tests before it counts as stalled
function automatic longint unsigned rebuild_limit();
  return NumBlocks > 8 ? 3_000_000 : 600_000;
endfunction

function automatic int unsigned rebuild_lbas();
  return NumDies >= 64 ? 960 : 200;
endfunction

function automatic void rebuild_world(int unsigned capacity);
  new_world(capacity);
  recon_model = new(model);
  rebuild_commands.delete();
  bench_check.ordered_units = 1'b0;
  first_failure_cycle = 0;
  stripes_checked = 0;
  gc_stripes_checked = 0;
  stripes_skipped = 0;
  stripes_erased = 0;
endfunction

// Issue one command and keep it for the completion-time figure
task automatic rebuild_issue(host_op_e op, int unsigned lba, int unsigned count);
  mdn_ref_cmd entry;
  u_host.issue(op, lba, count, entry);
  if (entry != null) begin
    rebuild_commands.push_back(entry);
  end
endtask

task automatic write_lbas(int unsigned first, int unsigned count);
  for (int unsigned lba = first; lba < first + count; lba += 4) begin
    rebuild_issue(HOST_WRITE, lba, first + count - lba < 4 ? first + count - lba : 4);
  end
endtask

// Completion bound with one failed die (interface guide, Performance). It
// holds at NAND reads of up to 4,000 cycles and scales with slower reads.
localparam longint unsigned FailedDieCompletionBound = 150_000;
localparam longint unsigned FailedDieBoundReadTime = 4_000;

// Slowest NAND read time of the channel model, logged at each change
typedef struct {
  longint unsigned cycle;
  int unsigned     read_max;
} read_time_t;

read_time_t read_time_log[$];

function automatic int unsigned chan_read_max();
  int unsigned slowest;
  slowest = chan_knobs.read_latency_max;
  foreach (chan_knobs.die_read_latency[die]) begin
    if (chan_knobs.die_read_latency[die] > slowest) begin
      slowest = chan_knobs.die_read_latency[die];
    end
  end
  return slowest;
endfunction

always @(posedge clk) begin
  if (read_time_log.size() == 0 || read_time_log[$].read_max != chan_read_max()) begin
    read_time_log.push_back('{cycle: mdn_tb_pkg::cycle, read_max: chan_read_max()});
  end
end

// Slowest read time in effect at any point from one cycle to another
function automatic longint unsigned read_time_peak(longint unsigned from, longint unsigned to);
  longint unsigned peak;
  peak = 0;
  foreach (read_time_log[index]) begin
    longint unsigned stop_cycle;
    stop_cycle = (index + 1 < read_time_log.size()) ? read_time_log[index+1].cycle : to + 1;
    if (read_time_log[index].cycle <= to && stop_cycle > from &&
        read_time_log[index].read_max > peak) begin
      peak = read_time_log[index].read_max;
    end
  end
  return peak;
endfunction

// Bound for a command in flight from one cycle to another
function automatic longint unsigned completion_bound(longint unsigned from, longint unsigned to);
  longint unsigned read_time;
  read_time = read_time_peak(from, to);
  if (read_time <= FailedDieBoundReadTime) begin
    return FailedDieCompletionBound;
  end
  return FailedDieCompletionBound * read_time / FailedDieBoundReadTime;
endfunction

// Worst accept-to-completion time of the commands accepted since a cycle,
// taken from every command the host sent, whichever task sent it. A command
// still in flight counts with its age so far. The bound of the interface
// guide covers commands of one to eight units, so longer ones are measured
// apart. The command furthest over its own bound, or nearest to it, gives
// the excess and its bound.
function automatic void worst_completion(longint unsigned since, output longint unsigned worst,
                                         output longint unsigned worst_long,
                                         output int unsigned counted, output int unsigned open,
                                         output longint signed excess,
                                         output longint unsigned excess_bound);
  worst      = 0;
  worst_long = 0;
  counted    = 0;
  open       = 0;
  excess_bound = completion_bound(since, mdn_tb_pkg::cycle);
  excess     = -(longint'(excess_bound));
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    longint unsigned took;
    entry = model.commands[index];
    if (entry.accept_cycle < since || entry.rejected) begin
      continue;
    end
    if (entry.completed) begin
      counted++;
      took = entry.complete_cycle - entry.accept_cycle;
    end else begin
      open++;
      took = mdn_tb_pkg::cycle - entry.accept_cycle;
    end
    if (entry.cmd.op != HOST_FLUSH && entry.cmd.count > 8) begin
      if (took > worst_long) begin
        worst_long = took;
      end
    end else begin
      longint unsigned bound;
      bound = completion_bound(entry.accept_cycle, entry.accept_cycle + took);
      if (took > worst) begin
        worst = took;
      end
      if (longint'(took) - longint'(bound) > excess) begin
        excess = longint'(took) - longint'(bound);
        excess_bound = bound;
      end
    end
  end
endfunction

function automatic void report_completion_bound(string label);
  longint unsigned worst;
  longint unsigned worst_long;
  int unsigned counted;
  int unsigned open;
  longint signed excess;
  longint unsigned excess_bound;
  worst_completion(first_failure_cycle, worst, worst_long, counted, open, excess, excess_bound);
  $display("tb: %0d commands accepted with a failed die completed, %0d still open, worst %0d cycles (%0d for commands over 8 units)",
           counted, open, worst, worst_long);
  $display("tb: closest to its bound: %0d cycles against %0d", longint'(excess_bound) + excess,
           excess_bound);
  $display("MEASURE %s_worst_completion_cycles=%0d", label, worst);
  if (counted == 0) begin
    report_error("tb: no command ran with a failed die");
  end
  if (excess > 0) begin
    report_error($sformatf("tb: a command took %0d cycles with a failed die, bound %0d",
                           longint'(excess_bound) + excess, excess_bound));
  end
endfunction

// Channel commands since the first failure, with their reports, for a
// failing run
function automatic void dump_channels(int unsigned most);
  int unsigned shown;
  shown = 0;
  $display("tb: cycle %0d, channel completions valid %b ready %b, commands valid %b ready %b",
           mdn_tb_pkg::cycle, chan_cpl_valid, chan_cpl_ready, chan_cmd_valid, chan_cmd_ready);
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle < first_failure_cycle || shown >= most) begin
      continue;
    end
    shown++;
    $display("tb: %s, %s", chan_events[index].describe(), chan_events[index].done ? $sformatf(
             "status %0d at cycle %0d", chan_events[index].status, chan_events[index].done_cycle) :
             "no report");
  end
endfunction

// The die stops answering and firmware declares it failed
task automatic declare_failed(int unsigned die);
  $display("tb: cycle %0d, die %0d fails and is declared failed", mdn_tb_pkg::cycle, die);
  if (first_failure_cycle == 0) begin
    first_failure_cycle = mdn_tb_pkg::cycle;
  end
  flash.die_dead[die] = 1'b1;
  recon_model.die_failed(die, mdn_tb_pkg::cycle);
  u_fw.write_reg(RegDieSelect, die);
  u_fw.write_reg(RegDieCommand, DieCommandDeclareFailed);
endtask

// Expectations of reads from now on
function automatic void predict_reads(int unsigned lba_count, bit settled);
  int unsigned data;
  int unsigned lost;
  int unsigned open;
  recon_model.apply(lba_count, settled, data, lost, open);
  $display("tb: cycle %0d, model over %0d LBAs: %0d readable, %0d lost, %0d open%s",
           mdn_tb_pkg::cycle, lba_count, data, lost, open, settled ? " (settled)" : "");
endfunction

// Largest number of reconstructions whose member reads overlap on the channels
function automatic int unsigned recon_overlap(longint unsigned since);
  int unsigned best;
  best = 0;
  foreach (chan_events[index]) begin
    bit contexts[int unsigned];
    mdn_tb_chan_event current;
    current = chan_events[index];
    if (current.issue_cycle < since || current.cmd.op != CH_READ) begin
      continue;
    end
    for (int other = index; other >= 0; other--) begin
      mdn_tb_chan_event earlier;
      earlier = chan_events[other];
      if (earlier.issue_cycle < since) begin
        break;
      end
      if (earlier.cmd.op != CH_READ || (earlier.done && earlier.done_cycle <= current.issue_cycle)) begin
        continue;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        if (earlier.cmd.sector_mask[sector] &&
            in_range(earlier.cmd.handle[sector], cfg.recon_handle_base, 128)) begin
          contexts[(earlier.cmd.handle[sector] - cfg.recon_handle_base) / 32] = 1'b1;
        end
      end
    end
    if (contexts.num() > best) begin
      best = contexts.num();
    end
  end
  return best;
endfunction

task automatic read_rebuild(output logic [31:0] status, output logic [31:0] checkpoint_value,
                            output logic [31:0] progress);
  logic [31:0] status_after;

  // Read again while the status moves under the reads, so that the three values agree
  for (int unsigned attempt = 0; attempt < 4; attempt++) begin
    u_fw.read_reg(RegRebuildStatus, status);
    u_fw.read_reg(RegRebuildCheckpoint, checkpoint_value);
    u_fw.read_reg(RegRebuildProgress, progress);
    u_fw.read_reg(RegRebuildStatus, status_after);
    if (status_after == status) begin
      return;
    end
  end
endtask

// Poll the rebuild registers until DONE_COUNT reaches a value, checking that
// the checkpoint and the walk only move forward and that the checkpoint never
// passes the walk
task automatic wait_rebuilds(int unsigned done_target, longint unsigned limit, output bit ok,
                             input bit drain_log = 1'b0);
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  logic [31:0] last_checkpoint;
  logic [31:0] last_progress;
  int last_die;
  longint unsigned start;
  longint unsigned next_report;
  start = mdn_tb_pkg::cycle;
  next_report = start;
  last_die = -1;
  ok = 1'b0;
  while (mdn_tb_pkg::cycle - start < limit) begin
    read_rebuild(status, checkpoint_value, progress);
    if (status[31:24] >= done_target && !status[0] && status[18:16] == 0) begin
      ok = 1'b1;
      $display("tb: cycle %0d, %0d rebuilds done, status %08h", mdn_tb_pkg::cycle, status[31:24],
               status);
      return;
    end
    if (status[0]) begin
      if (int'(status[15:8]) == last_die) begin
        if (checkpoint_value < last_checkpoint || progress < last_progress) begin
          report_error($sformatf(
                       "tb: rebuild of die %0d moved back: checkpoint %0d after %0d, walk %0d after %0d",
                       last_die, checkpoint_value, last_checkpoint, progress, last_progress));
        end
      end
      if (checkpoint_value > progress) begin
        report_error($sformatf("tb: REBUILD_CHECKPOINT %0d is past REBUILD_PROGRESS %0d",
                               checkpoint_value, progress));
      end
      last_die = status[15:8];
      last_checkpoint = checkpoint_value;
      last_progress = progress;
    end
    if (mdn_tb_pkg::cycle >= next_report) begin
      $display("tb: cycle %0d, rebuild status %08h checkpoint %0d walk %0d", mdn_tb_pkg::cycle,
               status, checkpoint_value, progress);
      next_report += limit / 10;
    end

    // Drain the error log as firmware would, so that a burst of entries is not dropped
    if (drain_log) begin
      u_fw.read_log();
    end
    repeat (drain_log ? 16 : 64) step();
  end
  report_error($sformatf(
               "tb: %0d rebuilds not done after %0d cycles: status %08h, checkpoint %0d, walk at superblock %0d",
               done_target, limit, status, checkpoint_value, progress));
endtask

// Parity of every stripe programmed ok whose pages are still in place. A
// stripe with a member never programmed on a failed die cannot be summed and
// is counted apart.
function automatic void check_stripes();
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    mdn_tb_nand_page parity_page;
    sb_record_t record;
    mdn_ref_layout layout;
    int unsigned dies[$];
    bit gc_stripe;
    bit skip;
    parity = chan_events[index];
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || !parity.done || parity.status != CST_OK) begin
      continue;
    end
    parity_page = flash.get_page(parity.die, parity.cmd.block, parity.cmd.page);
    if (parity_page == null || parity_page.program_cycle < parity.issue_cycle ||
        parity_page.program_cycle > parity.done_cycle) begin
      continue;
    end

    // Skip a stripe whose superblock was erased after its parity program. A retired block is
    // not erased, so its parity page stays on NAND after the other members are gone.
    if (erased_since(parity.cmd.block, parity.issue_cycle)) begin
      stripes_erased++;
      continue;
    end
    record = recon_model.read_record(parity.cmd.block);
    layout = new();
    layout.build(record.member, record.rotation);
    if (layout.role[parity.die] != mdn_ref_layout::Parity) begin
      report_error($sformatf("tb: parity program on a die that is no parity member: %s",
                             parity.describe()));
      continue;
    end
    layout.stripe_dies(layout.group_of_die[parity.die], dies);
    gc_stripe = 1'b0;
    skip = 1'b0;
    foreach (dies[position]) begin
      mdn_tb_nand_page page;
      page = flash.get_page(dies[position], parity.cmd.block, parity.cmd.page);
      if (page == null) begin
        if (recon_model.failed_dies.exists(dies[position])) begin
          skip = 1'b1;
        end else begin
          report_error($sformatf("tb: stripe of %s is missing data die %0d", parity.describe(),
                                 dies[position]));
          skip = 1'b1;
        end
        continue;
      end
    end
    foreach (chan_events[other]) begin
      if (chan_events[other].kind == mdn_tb_chan_event::KIND_GC_DATA &&
          chan_events[other].cmd.block == parity.cmd.block &&
          chan_events[other].cmd.page == parity.cmd.page &&
          layout.group_of_die[chan_events[other].die] == layout.group_of_die[parity.die]) begin
        gc_stripe = 1'b1;
      end
    end
    if (skip) begin
      stripes_skipped++;
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data sum;
      sum = mdn_tb_unit_data::zeros();
      foreach (dies[position]) begin
        sum = sum.xor_with(flash.get_page(dies[position], parity.cmd.block, parity.cmd.page).sector[sector]);
      end
      if (!parity_page.sector[sector].equals(sum)) begin
        report_error($sformatf(
                     "tb: %s stripe of superblock %0d row %0d: parity sector %0d on die %0d holds %s, XOR of the stripe is %s",
                     gc_stripe ? "GC" : "host", parity.cmd.block, parity.cmd.page, sector,
                     parity.die, parity_page.sector[sector].describe(), sum.describe()));
      end
    end
    stripes_checked++;
    if (gc_stripe) begin
      gc_stripes_checked++;
    end
  end
  $display("tb: %0d stripes checked against parity, %0d of them GC stripes, %0d with a member never programmed on a failed die, %0d in superblocks erased since",
           stripes_checked, gc_stripes_checked, stripes_skipped, stripes_erased);
endfunction

// An erase of the block on any die issued after a cycle
function automatic bit erased_since(int unsigned block, longint unsigned since);
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_ERASE &&
        chan_events[index].cmd.block == block && chan_events[index].issue_cycle > since) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// After every rebuild: each LBA reads back its data or uncorrectable as the
// model predicts, its L2P entry is off the failed dies or lost, each lost LBA
// is logged, and every stripe matches its parity
task automatic rebuild_final_check(int unsigned lba_count, bit rebuilt);
  int unsigned lost_lbas[$];
  drain();
  predict_reads(lba_count, 1'b1);
  read_all(lba_count);
  u_fw.read_log();
  quiesce_and_save();
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    logic [63:0] seed;
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    entry = bench_check.l2p_entry(lba);
    if (model.lost.exists(lba)) begin
      lost_lbas.push_back(lba);
      if (rebuilt && entry != L2pLost) begin
        report_error($sformatf("tb: lba %0d cannot be rebuilt but its L2P entry is %08h, not lost",
                               lba, entry));
      end
      continue;
    end
    if (!model.lbas.exists(lba) || model.lbas[lba].trimmed) begin
      if (entry != L2pUnmapped) begin
        report_error($sformatf("tb: L2P of lba %0d is %08h, expected unmapped", lba, entry));
      end
      continue;
    end
    seed = model.lbas[lba].seed;
    if (entry == L2pUnmapped || entry == L2pLost) begin
      report_error($sformatf("tb: L2P of lba %0d is %08h, expected pattern %016h", lba, entry, seed));
      continue;
    end
    where = l2p_entry_t'(entry);
    if (rebuilt && recon_model.failed_dies.exists(where.die)) begin
      report_error($sformatf("tb: lba %0d is still mapped to failed die %0d (block %0d page %0d)",
                             lba, where.die, where.block, where.page));
    end
    unit = bench_check.page_sector(where.die, where.block, where.page, where.sector);
    if (unit == null || !unit.is_seed(seed)) begin
      report_error($sformatf("tb: L2P of lba %0d points to die %0d block %0d page %0d sector %0d holding %s, expected %016h",
                             lba, where.die, where.block, where.page, where.sector,
                             unit == null ? "nothing" : unit.describe(), seed));
    end
  end
  foreach (lost_lbas[index]) begin
    bit found;
    found = 1'b0;
    foreach (u_fw.log_entries[position]) begin
      if (u_fw.log_entries[position].code == ERR_LOST &&
          u_fw.log_entries[position].info == lost_lbas[index]) begin
        found = 1'b1;
      end
    end
    if (rebuilt && !found) begin
      report_error($sformatf("tb: lost lba %0d has no error-log entry of code 10", lost_lbas[index]));
    end
  end
  check_stripes();
endtask

// Light host traffic until told to stop, with writes in the given tenths of the commands
task automatic light_traffic(int unsigned lba_count, int unsigned gap, int unsigned write_tenths,
                             ref bit stop);
  int unsigned sent;
  sent = 0;
  while (!stop) begin
    int unsigned lba;
    int unsigned count;
    int unsigned pick;
    count = $urandom_range(4, 1);
    lba = $urandom_range(lba_count - count);
    pick = $urandom_range(9);
    if (pick < write_tenths) begin
      rebuild_issue(HOST_WRITE, lba, count);
    end else if (pick == write_tenths) begin
      rebuild_issue(HOST_TRIM, lba, 1);
    end else begin
      rebuild_issue(HOST_READ, lba, count);
    end
    sent++;
    repeat ($urandom_range(2 * gap, 1)) step();
  end
  $display("tb: cycle %0d, light traffic stopped after %0d commands", mdn_tb_pkg::cycle, sent);
endtask

// A data die of superblock 0 with data on it, written and on NAND
task automatic fill_and_pick_die(output int unsigned die);
  bring_up();
  write_lbas(0, rebuild_lbas());
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  die = data_die_of_first_superblock(1);
endtask

// Reads of a failed die, one at a time, many at once and mixed with others
task automatic test_rb_degraded_read();
  int unsigned die;
  int unsigned on_die[$];
  int unsigned overlap;
  logic [31:0] value;
  rebuild_world(small_capacity());
  fill_and_pick_die(die);
  recon_model.lbas_on_die(die, rebuild_lbas(), on_die);
  $display("tb: %0d LBAs have their data on die %0d", on_die.size(), die);
  if (on_die.size() < 8) begin
    report_error($sformatf("tb: only %0d LBAs on die %0d", on_die.size(), die));
    return;
  end
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  read_die_status(die, value);
  if (!(value & DieStatusFailed)) begin
    report_error($sformatf("tb: DIE_STATUS of die %0d is %08h after DECLARE_FAILED", die, value));
  end

  // One at a time
  for (int unsigned index = 0; index < 4; index++) begin
    rebuild_issue(HOST_READ, on_die[index], 1);
    drain(NumBlocks > 8 ? 200_000 : 50_000);
    if (u_host.outstanding() != 0) begin
      dump_channels(60);
      return;
    end
  end

  // Many at once, then reads that span the failed die and others
  for (int unsigned index = 0; index < 32; index++) begin
    rebuild_issue(HOST_READ, on_die[$urandom_range(on_die.size() - 1)], 1);
  end
  for (int unsigned index = 0; index < (NumBlocks > 8 ? 120 : 60); index++) begin
    int unsigned count;
    count = $urandom_range(8, 1);
    rebuild_issue(HOST_READ, $urandom_range(rebuild_lbas() - count), count);
  end
  drain(400_000);
  if (u_host.outstanding() != 0) begin
    dump_channels(60);
  end
  overlap = recon_overlap(first_failure_cycle);
  $display("tb: up to %0d reconstructions had member reads outstanding at once", overlap);
  if (overlap < 2) begin
    report_error("tb: reconstructions never overlapped");
  end
  report_completion_bound("top_degraded_read");
  rebuild_final_check(rebuild_lbas(), 1'b0);
endtask

// Reconstructions written to host handles and waits for a quarter, watched
// inside the parity unit
int unsigned host_reconstructions;
longint unsigned quarter_wait_start;
longint unsigned quarter_wait_worst;
`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && u_dut.u_parity.rx_valid_i && u_dut.u_parity.rx_ready_o &&
      u_dut.u_parity.rx_i.last &&
      in_range(u_dut.u_parity.rx_i.dest_handle, host_handle_base, host_handle_count)) begin
    host_reconstructions <= host_reconstructions + 1;
  end
  if (!rst_n || !u_dut.u_parity.qtr_req_valid_i || u_dut.u_parity.qtr_req_ready_o) begin
    quarter_wait_start <= 0;
  end else if (quarter_wait_start == 0) begin
    quarter_wait_start <= mdn_tb_pkg::cycle;
  end else if (mdn_tb_pkg::cycle - quarter_wait_start > quarter_wait_worst) begin
    quarter_wait_worst <= mdn_tb_pkg::cycle - quarter_wait_start;
  end
end
`endif

// Number of commands of a list not completed yet
function automatic int unsigned open_commands(ref mdn_ref_cmd commands[$]);
  int unsigned count;
  count = 0;
  foreach (commands[index]) begin
    if (!commands[index].completed) begin
      count++;
    end
  end
  return count;
endfunction

// Degraded reads of the failed die while host and GC stripes hold every slot
// through slow parity programs. GC runs at GC_START 3 and GC_THRESHOLD 2 over
// a drive that is half full once the die has failed, so that victims free
// space for the writes, as the interface guide asks of firmware. The writes go
// to LBAs off the failed die, so the reads stay degraded until the rebuild
// reaches them.
task automatic test_rb_slot_pressure();
  int unsigned die;
  int unsigned lba_count;
  int unsigned on_die[$];
  int unsigned off_die[$];
  bit on_die_mark[int unsigned];
  longint unsigned phase_start;
  int unsigned recon_before;
  mdn_ref_cmd writes[$];
  mdn_ref_cmd reads[$];
  bit ok;

  // Size the data as for the held-parity test, 56 units or fewer to a proof-size superblock
  lba_count = NumBlocks > 8 ? rebuild_lbas() : 120;
  rebuild_world(small_capacity());
  cfg.gc_start = 3;
  cfg.gc_threshold = 2;
  bring_up();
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
  $display("tb: %0d of %0d LBAs have their data on die %0d", on_die.size(), lba_count, die);
  if (on_die.size() < 8) begin
    report_error($sformatf("tb: only %0d LBAs on die %0d", on_die.size(), die));
    return;
  end
  declare_failed(die);
  predict_reads(lba_count, 1'b0);

  // Hold every parity slot for the length of a slow parity program, with 16
  // reads kept in flight until the writes have completed
  chan_knobs.parity_program_latency = NumBlocks > 8 ? 40_000 : 20_000;
  phase_start = mdn_tb_pkg::cycle;
  recon_before = host_reconstructions;
  fork
    // Send runs of up to four LBAs off the failed die, four writes in flight.
    // Each write also waits for the degraded reads in flight when its program
    // reports, which take up to about 600,000 cycles here, so the proof build
    // sends 16 writes to stay within the run.
    begin
      for (int unsigned index = 0; index < (NumBlocks > 8 ? 60 : 16); index++) begin
        mdn_ref_cmd entry;
        int unsigned first;
        int unsigned count;
        first = off_die[$urandom_range(off_die.size() - 1)];
        count = 1;
        while (count < 4 && first + count < lba_count && !on_die_mark.exists(first + count)) begin
          count++;
        end
        while (open_commands(writes) >= 4) begin
          step();
        end
        u_host.issue(HOST_WRITE, first, count, entry);
        writes.push_back(entry);
        rebuild_commands.push_back(entry);
      end
      while (open_commands(writes) != 0) begin
        step();
      end
      $display("tb: cycle %0d, %0d writes completed %0d cycles after the first", mdn_tb_pkg::cycle,
               writes.size(), mdn_tb_pkg::cycle - phase_start);
    end

    // Keep 16 degraded reads in flight while the writes run
    begin
      while (open_commands(writes) != 0 || writes.size() == 0) begin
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
  join
  $display("tb: cycle %0d, %0d reads of die %0d sent while %0d writes ran, %0d of them reconstructed, longest wait for a quarter %0d cycles",
           mdn_tb_pkg::cycle, reads.size(), die, writes.size(),
           host_reconstructions - recon_before, quarter_wait_worst);
`ifndef MDN_GATES
  if (host_reconstructions - recon_before < 8) begin
    report_error($sformatf("tb: %0d host reads reconstructed while the writes ran, expected 8 or more",
                           host_reconstructions - recon_before));
  end
`endif

  // Let the reads finish under the slow parity programs, then the rebuild at normal speed
  while (open_commands(reads) != 0) begin
    step();
  end
  drain(400_000);
  if (open_commands(reads) != 0) begin
    report_error($sformatf("tb: %0d of %0d degraded reads still open", open_commands(reads),
                           reads.size()));
  end
  chan_knobs.parity_program_latency = 0;
  wait_rebuilds(1, rebuild_limit(), ok);
  report_completion_bound("top_slot_pressure");
  rebuild_final_check(lba_count, ok);
endtask

// A rebuild under light host traffic, watched through its registers and
// interrupt, then every LBA and every stripe
task automatic test_rb_rebuild();
  int unsigned die;
  logic [31:0] value;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  bit stop;
  bit ok;
  rebuild_world(small_capacity());

  // GC collects only flagged superblocks here, so the writes of the light traffic must fit
  // in the free space. The proof-size drive has one superblock of 14 data pages left for
  // them once the die has failed and the rebuild has taken its two, so there the writes are
  // fewer and fill their pages before the idle pad.
  if (NumBlocks <= 8) begin
    cfg.pad_idle = 16'd16384;
  end
  fill_and_pick_die(die);
  u_fw.write_reg(RegIntEnable, IntRebuildDone | IntSecondFailure);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  repeat (200) step();
  read_rebuild(value, checkpoint_value, progress);
  if (!value[0] || value[15:8] != die) begin
    report_error($sformatf("tb: REBUILD_STATUS %08h after die %0d failed, expected busy with it",
                           value, die));
  end
  stop = 1'b0;
  fork
    light_traffic(rebuild_lbas(), NumBlocks > 8 ? 2000 : 600, NumBlocks > 8 ? 2 : 1, stop);
    begin
      wait_rebuilds(1, rebuild_limit(), ok);
      stop = 1'b1;
    end
  join
  drain();
  predict_reads(rebuild_lbas(), 1'b0);
  report_completion_bound("top_rebuild");
  u_fw.read_reg(RegIntStatus, value);
  if (ok && (!(value & IntRebuildDone) || irq !== 1'b1)) begin
    report_error($sformatf("tb: INT_STATUS %08h and irq %b after the rebuild, expected REBUILD_DONE",
                           value, irq));
  end
  if (value & IntSecondFailure) begin
    report_error("tb: SECOND_FAILURE set with one failed die");
  end
  u_fw.write_reg(RegIntStatus, IntRebuildDone);
  step();
  if (irq !== 1'b0) begin
    report_error("tb: irq still high after REBUILD_DONE was cleared");
  end
  read_rebuild(value, checkpoint_value, progress);
  if (ok && (value[0] || value[15:8] != die || value[31:24] != 1 || checkpoint_value != 0 ||
             progress != NumBlocks)) begin
    report_error($sformatf("tb: after the rebuild status %08h checkpoint %0d walk %0d",
                           value, checkpoint_value, progress));
  end
  rebuild_final_check(rebuild_lbas(), ok);
  if (gc_stripes_checked == 0) begin
    report_error("tb: no rebuilt stripe was checked against its parity");
  end
endtask

// The last data page of a stripe fails to program, and later another member
// of that stripe fails, which leaves its sectors in the stripe lost
task automatic test_rb_prog_fail_last();
  mdn_ref_layout layout;
  int unsigned last_die;
  int unsigned other_die;
  bit ok;
  int unsigned lba_count;

  // Write 40 LBAs fewer than the other rebuild tests. Once the die has failed
  // and the die of the failed program is excluded, a new superblock of the
  // proof build has one data die, and at 200 LBAs GC ran out of victims that
  // gain space (GC_NO_SPACE) before the rebuild ended in some seeds.
  lba_count = rebuild_lbas() - 40;
  rebuild_world(small_capacity());
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  last_die = layout.data_dies[GroupWidth - 2];
  other_die = layout.data_dies[0];
  flash.program_fail_at[mdn_tb_nand::key(last_die, 0, 1)] = 1'b1;
  $display("tb: the program of die %0d page 1, the last data page of its stripe, will fail",
           last_die);
  bring_up();
  for (int unsigned lba = 0; lba < lba_count; lba += 4) begin
    rebuild_issue(HOST_WRITE, lba, 4);
    rebuild_issue(HOST_READ, lba >= 8 ? lba - 8 : lba, 4);
  end
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  if (flash.program_failures != 1) begin
    report_error($sformatf("tb: %0d program failures, expected the one injected",
                           flash.program_failures));
  end
  expect_logged(ERR_PROG_FAIL, "program failure");
  read_all(lba_count);
  declare_failed(other_die);
  predict_reads(lba_count, 1'b0);
  read_all(lba_count);
  wait_rebuilds(1, rebuild_limit(), ok);
  rebuild_final_check(lba_count, ok);
endtask

// A parity program fails and its slot is held as the stripe's parity; a data
// die of the stripe then fails, and its reads are rebuilt from the held slot.
// With +fail_die_early the die fails while the writes go on, so parity
// programs of the next superblock can still be queued on it.
task automatic test_rb_parity_held();
  mdn_ref_layout layout;
  int unsigned parity_die;
  int unsigned data_die;
  int unsigned on_die[$];
  int unsigned lba_count;
  bit early;
  bit writes_taken;
  bit ok;

  // Size the data to the drive left after the failure. With the data die failed, a proof-size
  // superblock holds 56 units or fewer, and 200 LBAs leave GC only nearly full victims, so
  // there the test writes 120.
  lba_count = NumBlocks > 8 ? rebuild_lbas() : 120;
  rebuild_world(small_capacity());
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  data_die = layout.data_dies[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  bring_up();

  // Slow reads keep the stripe repair, and so the hold, long
  chan_knobs.latency(20_000, 20_000, 60, 200);
  early = $test$plusargs("fail_die_early");
  writes_taken = 1'b0;
  // Write from a thread of its own when the die must fail between writes
  if (early) begin
    fork
      begin
        write_lbas(0, lba_count);
        writes_taken = 1'b1;
      end
    join_none
  end else begin
    write_lbas(0, lba_count);
    writes_taken = 1'b1;
  end
  while (flash.program_failures == 0) begin
    step();
  end
  $display("tb: cycle %0d, the parity program of row 0 failed", mdn_tb_pkg::cycle);

  // Declare the die early, once the hold is logged and host data has filled two rows of the
  // next superblock. Their parity programs can then still wait on the failed die.
  while (early && (u_fw.count_log(ERR_PARITY_FAIL) == 0 || !host_row_reached(1, 1))) begin
    u_fw.read_log();
    repeat (64) step();
  end
  declare_failed(data_die);

  // Wait for the writes still to be taken
  while (!writes_taken) begin
    step();
  end
  $display("tb: cycle %0d, all %0d LBAs taken", mdn_tb_pkg::cycle, lba_count);
  predict_reads(lba_count, 1'b0);
  recon_model.lbas_on_die(data_die, lba_count, on_die);

  // The held slot stands in for the parity page, so these must read back
  foreach (on_die[index]) begin
    model.unreadable.delete(on_die[index]);
  end
  for (int unsigned index = 0; index < 8 && index < on_die.size(); index++) begin
    rebuild_issue(HOST_READ, on_die[index], 1);
  end

  // Give the writes time to finish behind the 20,000-cycle rebuild reads. With every write
  // taken early, the last ones wait for the lending slot's quarters for about 650,000
  // cycles. Each command is still held to the completion bound below.
  drain(1_000_000);
  chan_knobs.latency(20, 60, 60, 200);
  expect_logged(ERR_PARITY_FAIL, "parity program failure");
  rebuild_issue(HOST_FLUSH, 0, 0);
  wait_rebuilds(1, rebuild_limit(), ok);
  report_completion_bound("top_parity_held");
  rebuild_final_check(lba_count, ok);
endtask

// A second parity program fails while a slot is already held: the first stripe
// holds its slot and logs error 11, the second is logged as unprotected with
// error 9, and every LBA still reads back
task automatic test_rb_parity_second();
  mdn_ref_layout layout;
  int unsigned parity_die;
  page_addr_t where;
  int unsigned holds;
  int unsigned unprotected;
  int unsigned failures;
  rebuild_world(small_capacity());
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 1)] = 1'b1;
  bring_up();
  chan_knobs.latency(20_000, 20_000, 60, 200);
  write_lbas(0, rebuild_lbas());
  while (flash.program_failures < 2) begin
    step();
  end
  $display("tb: cycle %0d, both parity programs failed", mdn_tb_pkg::cycle);
  chan_knobs.latency(20, 60, 60, 200);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain(400_000);

  // Check each failure logged by the scheduler, one hold and one unprotected stripe
  u_fw.read_log();
  holds = 0;
  unprotected = 0;
  failures = 0;
  foreach (u_fw.log_entries[index]) begin
    where = page_addr_t'(u_fw.log_entries[index].info[$bits(page_addr_t)-1:0]);
    case (u_fw.log_entries[index].code)
      ERR_PROG_FAIL: failures++;
      ERR_PARITY_FAIL: begin
        holds++;
        if (where.die != parity_die || where.block != 0 || where.page != 0) begin
          report_error($sformatf("tb: error 11 names die %0d block %0d page %0d, expected die %0d block 0 page 0",
                                 where.die, where.block, where.page, parity_die));
        end
      end
      ERR_UNPROTECTED: begin
        unprotected++;
        if (where.block != 0 || where.page != 1) begin
          report_error($sformatf("tb: error 9 names superblock %0d row %0d, expected superblock 0 row 1",
                                 where.block, where.page));
        end
      end
      default: ;
    endcase
  end
  $display("tb: %0d program failures, %0d parity holds and %0d unprotected stripes logged",
           failures, holds, unprotected);
  if (failures != 2) begin
    report_error($sformatf("tb: %0d program-failure entries, expected 2 from the scheduler",
                           failures));
  end
  if (holds != 1) begin
    report_error($sformatf("tb: %0d parity-failure entries, expected 1 for the held slot", holds));
  end
  if (unprotected != 1) begin
    report_error($sformatf("tb: %0d unprotected-stripe entries, expected 1 for the second failure",
                           unprotected));
  end
  rebuild_final_check(rebuild_lbas(), 1'b0);
endtask

// Firmware lets a die whose program failed back into new superblocks
task automatic clear_exclusion(int unsigned die);
  $display("tb: cycle %0d, die %0d back in new superblocks", mdn_tb_pkg::cycle, die);
  u_fw.write_reg(RegDieSelect, die);
  u_fw.write_reg(RegDieCommand, DieCommandClearExclusion);
endtask

// A host data program has reached a row of a superblock, or a later row
function automatic bit host_row_reached(int unsigned block, int unsigned row);
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA &&
        chan_events[index].cmd.block == block && chan_events[index].cmd.page >= row) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Superblock a stream places host data into now, from the newest host data
// program, or -1
function automatic int host_block_now();
  for (int index = chan_events.size() - 1; index >= 0; index--) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA) begin
      return int'(chan_events[index].cmd.block);
    end
  end
  return -1;
endfunction

// First cycle at which a program of a kind reached a block after a cycle, or 0
function automatic longint unsigned program_after(int unsigned block, mdn_tb_chan_event::kind_e kind,
                                                  longint unsigned since);
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == kind && chan_events[index].cmd.block == block &&
        chan_events[index].issue_cycle > since) begin
      return chan_events[index].issue_cycle;
    end
  end
  return 0;
endfunction

// A parity program fails and holds its slot. GC relocates and erases that
// superblock although free space is plentiful, which frees the slot: a later
// parity failure holds a slot again instead of leaving its stripe
// unprotected. The erased superblock opens again, and after a data die of its
// first stripe fails, that stripe is rebuilt from its new parity page, never
// from the old parity in the slot.
task automatic test_rb_held_release();
  mdn_ref_layout layout;
  int unsigned erase_counts[int unsigned];
  bit retired_sbs[int unsigned];
  sb_record_t record;
  int unsigned parity_die;
  int unsigned stripe[$];
  int unsigned victim_die;
  int unsigned on_row[$];
  int second_block;
  int unsigned second_parity;
  longint unsigned erase_cycle;
  longint unsigned reopen_cycle;
  longint unsigned start;
  int unsigned holds;
  int unsigned unprotected;
  rebuild_world(small_capacity());

  // Superblock 0 opens first and, once erased, again before any other
  for (int unsigned sb = 1; sb < NumBlocks; sb++) begin
    erase_counts[sb] = 3;
  end
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  $display("tb: the parity program of superblock 0 row 0 on die %0d will fail", parity_die);
  reset_dut();
  step();
  u_fw.configure();
  u_fw.prepare_dram(retired);
  bench_check.retired = retired;
  for (int unsigned word = 0; word < SbWords; word++) begin
    logic [255:0] bits;
    bits = '0;
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      sb_entry_t entry;
      int unsigned sb;
      sb = word * SbPerWord + slot;
      entry = '0;
      entry.state = sb < NumBlocks ? SB_FREE : SB_RETIRED;
      if (erase_counts.exists(sb)) begin
        entry.erase_count = EraseCountW'(erase_counts[sb]);
      end
      bits[slot*bench_check.table_entry_bits+:SbEntryW] = entry;
    end
    dram.write_beat(cfg.table_base + 40'(word * 32), bits[127:0], '1);
    dram.write_beat(cfg.table_base + 40'(word * 32 + 16), bits[255:128], '1);
  end
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();

  // Fail the parity of row 0, which closes superblock 0 early, and start the next one
  write_lbas(0, 48);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  expect_logged(ERR_PARITY_FAIL, "parity program failure");
  clear_exclusion(parity_die);
  write_lbas(48, 12);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  second_block = host_block_now();
  if (second_block <= 0) begin
    report_error($sformatf("tb: the host stream places into superblock %0d, expected a new one",
                           second_block));
    return;
  end

  // A second parity failure, late in that superblock
  record = recon_model.read_record(second_block);
  layout.build(record.member, record.rotation);
  second_parity = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(second_parity, second_block, PagesPerBlock - 2)] = 1'b1;
  $display("tb: the parity program of superblock %0d row %0d on die %0d will fail", second_block,
           PagesPerBlock - 2, second_parity);

  // GC must erase superblock 0 although free space is plentiful
  start = mdn_tb_pkg::cycle;
  erase_cycle = 0;
  while (erase_cycle == 0 && mdn_tb_pkg::cycle - start < 300_000) begin
    erase_cycle = program_after(0, mdn_tb_chan_event::KIND_ERASE, 0);
    repeat (64) step();
  end
  if (erase_cycle == 0) begin
    report_error("tb: superblock 0, flagged by its parity failure, was not erased within 300000 cycles");
    return;
  end
  $display("tb: cycle %0d, superblock 0 erased (first erase at cycle %0d)", mdn_tb_pkg::cycle,
           erase_cycle);
  repeat (2000) step();

  // Fill the second superblock up to its failure, so that superblock 0 opens again
  fork
    begin
      write_lbas(60, rebuild_lbas() - 60);
      rebuild_issue(HOST_FLUSH, 0, 0);
    end
    begin
      start = mdn_tb_pkg::cycle;
      while (flash.program_failures < 2 && mdn_tb_pkg::cycle - start < 200_000) begin
        step();
      end
      clear_exclusion(second_parity);
    end
  join
  drain();
  if (flash.program_failures != 2) begin
    report_error($sformatf("tb: %0d program failures, expected the two injected",
                           flash.program_failures));
  end
  u_fw.read_log();
  holds = 0;
  unprotected = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].code == ERR_PARITY_FAIL) begin
      holds++;
    end
    if (u_fw.log_entries[index].code == ERR_UNPROTECTED) begin
      unprotected++;
    end
  end
  $display("tb: %0d parity holds and %0d unprotected stripes logged", holds, unprotected);
  if (holds != 2 || unprotected != 0) begin
    report_error($sformatf(
                 "tb: %0d parity-failure and %0d unprotected-stripe entries, expected 2 and 0, so the first held slot was not freed at the erase",
                 holds, unprotected));
  end

  // The reopened superblock 0 and the data die of its row 0 that holds most LBAs
  reopen_cycle = program_after(0, mdn_tb_chan_event::KIND_DATA, erase_cycle);
  if (reopen_cycle == 0) begin
    reopen_cycle = program_after(0, mdn_tb_chan_event::KIND_GC_DATA, erase_cycle);
  end
  if (reopen_cycle == 0) begin
    report_error("tb: superblock 0 was not opened again after its erase");
    return;
  end
  record = recon_model.read_record(0);
  layout.build(record.member, record.rotation);
  layout.stripe_dies(0, stripe);
  victim_die = 0;
  foreach (stripe[position]) begin
    int unsigned found[$];
    found.delete();
    for (int unsigned lba = 0; lba < rebuild_lbas(); lba++) begin
      mdn_tb_nand::location_t where;
      if (lba_where(lba, where) && where.die == stripe[position] && where.block == 0 &&
          where.page == 0) begin
        found.push_back(lba);
      end
    end
    if (found.size() > on_row.size()) begin
      on_row = found;
      victim_die = stripe[position];
    end
  end
  $display("tb: superblock 0 opened again at cycle %0d, parity of row 0 on die %0d, %0d LBAs on die %0d row 0",
           reopen_cycle, layout.parity_of_group[0], on_row.size(), victim_die);
  if (on_row.size() == 0) begin
    report_error("tb: no LBA in row 0 of the reopened superblock 0, so the case is not reached");
    return;
  end

  // Fail that die and read its LBAs, which are rebuilt from row 0's stripe
  declare_failed(victim_die);
  predict_reads(rebuild_lbas(), 1'b0);
  foreach (on_row[index]) begin
    if (model.unreadable.exists(on_row[index])) begin
      report_error($sformatf("tb: the model cannot rebuild lba %0d of row 0", on_row[index]));
    end
    rebuild_issue(HOST_READ, on_row[index], 1);
  end
  drain(400_000);
  read_all(rebuild_lbas());
  report_completion_bound("top_held_release");
endtask

// Pick an LBA for the held-slot reset case: in row 0 of superblock 0 (kind 0),
// in a stripe of superblock 0 whose parity programmed (kind 1), or in such a
// stripe of another superblock (kind 2)
function automatic int held_reset_pick(int unsigned lba_count, int unsigned kind,
                                       output mdn_tb_nand::location_t where);
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    sb_record_t record;
    mdn_ref_layout layout;
    mdn_tb_nand_page parity_page;
    if (!lba_where(lba, where)) begin
      continue;
    end
    if (kind == 0) begin
      if (where.block == 0 && where.page == 0) begin
        return lba;
      end
      continue;
    end
    if ((kind == 1) != (where.block == 0)) begin
      continue;
    end
    record = recon_model.read_record(where.block);
    layout = new();
    layout.build(record.member, record.rotation);
    parity_page = flash.get_page(layout.parity_of_group[where.die/GroupWidth], where.block,
                                 where.page);
    if (parity_page != null && !parity_page.failed) begin
      return lba;
    end
  end
  return -1;
endfunction

// A parity program fails and its slot is held as the stripe's parity. The
// stop sequence, a reset and TABLE_LOAD follow, so the stripe has neither
// parity on NAND nor a slot. A read of it that fails on NAND must complete
// uncorrectable, and GC must lose the sector with error 10, while sectors of
// stripes whose parity programmed, in that superblock and in the next one, are
// still rebuilt. The failed parity page reads back blank, as after a program
// that failed before it changed a cell, so a rebuild that used it would return
// wrong data. With +parity_unreadable it reads back uncorrectable instead.
task automatic test_rb_held_reset();
  mdn_ref_layout layout;
  int unsigned parity_die;
  int unsigned lba_count;
  int held_lba;
  int good_lba;
  int next_lba;
  mdn_tb_nand::location_t held_where;
  mdn_tb_nand::location_t good_where;
  mdn_tb_nand::location_t next_where;
  sb_entry_t entry;
  longint unsigned loaded;
  longint unsigned start;
  int unsigned issued;
  int unsigned done;
  bit lost_logged;

  rebuild_world(small_capacity());
  // The injected read faults must not declare a die failed here
  cfg.fail_threshold = 8'd0;
  lba_count = NumBlocks > 8 ? 960 : 96;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  if (!$test$plusargs("parity_unreadable")) begin
    flash.program_fail_blank_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  end
  $display("tb: the parity program of superblock 0 row 0 on die %0d will fail", parity_die);
  bring_up();

  // Slow parity programs let every write be taken, and the stop begin, before the failure
  // closes superblock 0 early and flags it for GC
  chan_knobs.parity_program_latency = 5000;
  write_lbas(0, lba_count);
  rebuild_issue(HOST_FLUSH, 0, 0);
  $display("tb: cycle %0d, all %0d LBAs taken, stop", mdn_tb_pkg::cycle, lba_count);
  quiesce_and_save();
  chan_knobs.parity_program_latency = 0;
  u_fw.read_log();
  entry = bench_check.read_table_entry(0);
  $display("tb: cycle %0d, saved; superblock 0 is %s, %0d parity holds logged",
           mdn_tb_pkg::cycle, entry.state.name(), u_fw.count_log(ERR_PARITY_FAIL));
  if (u_fw.count_log(ERR_PARITY_FAIL) != 1 || u_fw.count_log(ERR_UNPROTECTED) != 0) begin
    report_error($sformatf("tb: %0d parity holds and %0d unprotected stripes logged, expected 1 and 0",
                           u_fw.count_log(ERR_PARITY_FAIL), u_fw.count_log(ERR_UNPROTECTED)));
    return;
  end
  if (entry.state != SB_CLOSED) begin
    report_error("tb: superblock 0 is not closed in the saved table, so the case is not reached");
    return;
  end

  // One sector of the held stripe, one of a stripe of superblock 0 with parity, one of the
  // next superblock
  held_lba = held_reset_pick(lba_count, 0, held_where);
  good_lba = held_reset_pick(lba_count, 1, good_where);
  next_lba = held_reset_pick(lba_count, 2, next_where);
  if (held_lba < 0 || good_lba < 0 || next_lba < 0) begin
    report_error($sformatf("tb: LBAs %0d, %0d and %0d found for the held stripe, a stripe of superblock 0 and one of another superblock",
                           held_lba, good_lba, next_lba));
    return;
  end
  $display("tb: lba %0d on die %0d block 0 page 0 (held stripe), lba %0d on die %0d block 0 page %0d, lba %0d on die %0d block %0d page %0d",
           held_lba, held_where.die, good_lba, good_where.die, good_where.page, next_lba,
           next_where.die, next_where.block, next_where.page);

  // Reset and load
  reset_dut(20);
  step();
  u_fw.configure();
  u_fw.table_load();

  // Fail the NAND reads of the three sectors. The held stripe has no parity left, so its
  // sector must complete uncorrectable; the other two are rebuilt.
  flash.read_uncorr_at[mdn_tb_nand::key(held_where.die, 0, 0)] = 4'(1 << held_where.sector);
  flash.read_uncorr_at[mdn_tb_nand::key(good_where.die, 0, good_where.page)] =
      4'(1 << good_where.sector);
  flash.read_uncorr_at[mdn_tb_nand::key(next_where.die, next_where.block, next_where.page)] =
      4'(1 << next_where.sector);
  model.lost[held_lba] = 1'b1;
  loaded = mdn_tb_pkg::cycle;
  $display("tb: after the load superblock 0 lists %0d unprotected stripes, superblock %0d (saved %s) lists %0d",
           recon_model.read_record(0).unprot_count, next_where.block,
           bench_check.read_table_entry(next_where.block).state.name(),
           recon_model.read_record(next_where.block).unprot_count);
  enable_allowed = 1'b1;
  u_fw.enable();
  u_host.read(held_lba, 1);
  u_host.read(good_lba, 1);
  u_host.read(next_lba, 1);
  drain();

  // GC takes the flagged superblock 0 again and loses the held stripe's sector
  start = mdn_tb_pkg::cycle;
  do begin
    repeat (64) step();
    block_erases(0, loaded, issued, done);
  end while ((issued == 0 || done < issued) && mdn_tb_pkg::cycle - start < 200_000);
  $display("tb: cycle %0d, %0d erases of superblock 0 after the load", mdn_tb_pkg::cycle, done);
  if (done == 0) begin
    report_error("tb: GC did not relocate and erase the flagged superblock 0 after the load");
  end
  u_fw.read_log();
  lost_logged = 1'b0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == ERR_SRC_GC && u_fw.log_entries[index].code == ERR_LOST) begin
      if (u_fw.log_entries[index].info != 32'(held_lba)) begin
        report_error($sformatf("tb: GC lost lba %0d, expected only lba %0d",
                               u_fw.log_entries[index].info, held_lba));
      end
      lost_logged = 1'b1;
    end
  end
  if (!lost_logged) begin
    report_error($sformatf("tb: GC logged no error 10 for lba %0d of the held stripe", held_lba));
  end

  // The lost sector stays uncorrectable, the others read back from their new pages
  flash.read_uncorr_at.delete();
  read_all(lba_count);
  quiesce_and_save();
endtask

// Every buffer read fails while the first stripe is summed, so the parity
// unit gives the stripe up as unprotected. The host stream must close that
// superblock early, and GC must relocate and erase it although free space is
// plentiful, rather than wait until the stream has filled it.
task automatic test_rb_unprot_relocate();
  longint unsigned start;
  longint unsigned erase_cycle;
  rebuild_world(small_capacity());
  bring_up();
  buf_knobs.read_error_ppm = 1_000_000;
  $display("tb: cycle %0d, every buffer read fails while superblock 0 row 0 is written",
           mdn_tb_pkg::cycle);
  write_lbas(0, 12);
  start = mdn_tb_pkg::cycle;
  while (u_fw.count_log(ERR_UNPROTECTED) == 0 && mdn_tb_pkg::cycle - start < 50_000) begin
    repeat (500) step();
    u_fw.read_log();
  end
  buf_knobs.read_error_ppm = 0;
  if (u_fw.count_log(ERR_UNPROTECTED) == 0) begin
    report_error("tb: no stripe was reported unprotected, so the case is not reached");
    return;
  end
  $display("tb: cycle %0d, a stripe was reported unprotected, buffer reads work again",
           mdn_tb_pkg::cycle);
  write_lbas(12, 36);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  start = mdn_tb_pkg::cycle;
  erase_cycle = 0;
  while (erase_cycle == 0 && mdn_tb_pkg::cycle - start < 300_000) begin
    erase_cycle = program_after(0, mdn_tb_chan_event::KIND_ERASE, 0);
    repeat (64) step();
  end
  if (erase_cycle == 0) begin
    report_error("tb: superblock 0, flagged unprotected, was not erased within 300000 cycles");
  end else begin
    $display("tb: superblock 0 erase issued at cycle %0d", erase_cycle);
  end
  read_all(48);
endtask

// Overwrites and trims of LBAs on the failed die while the rebuild relocates
// them; the host must win every race
task automatic test_rb_reloc_race();
  int unsigned die;
  int unsigned on_die[$];
  int unsigned races;
  bit stop;
  bit ok;
  rebuild_world(small_capacity());

  // The overwrites fill the drive, so GC must run as in a drive in service
  cfg.gc_start = 3;
  cfg.gc_threshold = 2;
  fill_and_pick_die(die);
  recon_model.lbas_on_die(die, rebuild_lbas(), on_die);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);
  stop = 1'b0;
  fork
    begin
      int unsigned index;
      index = 0;
      while (!stop) begin
        int unsigned lba;
        lba = on_die[$urandom_range(on_die.size() - 1)];
        if ($urandom_range(3) == 0) begin
          rebuild_issue(HOST_TRIM, lba, 1);
        end else begin
          rebuild_issue(HOST_WRITE, lba, 1);
        end
        rebuild_issue(HOST_READ, lba, 1);
        repeat ($urandom_range(NumBlocks > 8 ? 3000 : 400, 50)) step();
        index++;
      end
    end
    begin
      wait_rebuilds(1, rebuild_limit(), ok);
      stop = 1'b1;
    end
  join

  // Relocated copies of data the host had already replaced
  races = 0;
  foreach (chan_events[index]) begin
    mdn_tb_chan_event event_entry;
    mdn_tb_nand_page page;
    event_entry = chan_events[index];
    if (event_entry.kind != mdn_tb_chan_event::KIND_GC_DATA) begin
      continue;
    end
    page = flash.get_page(event_entry.die, event_entry.cmd.block, event_entry.cmd.page);
    if (page == null) begin
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      int unsigned lba;
      if (page.sector[sector] == null || !page.sector[sector].is_pattern ||
          !model.seed_lba.exists(page.sector[sector].seed)) begin
        continue;
      end
      lba = model.seed_lba[page.sector[sector].seed];
      for (int position = 0; position + 1 < model.history[lba].size(); position++) begin
        if (model.history[lba][position].seed == page.sector[sector].seed &&
            model.history[lba][position+1].cycle < event_entry.issue_cycle) begin
          races++;
        end
      end
    end
  end
  $display("tb: %0d relocated sectors carried data the host had replaced before their program",
           races);
  if (races == 0) begin
    report_error("tb: no relocation met a host write or trim of its LBA");
  end
  report_completion_bound("top_reloc_race");
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// A second die fails while the first is rebuilt. In the same group its
// sectors that share a stripe with the first die are lost and never wrong;
// in another group it waits in the queue and both are rebuilt.
task automatic test_rb_second_failure();
  int unsigned first_die;
  int unsigned second_die;
  bit same_group;
  bit reads_done;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  logic [31:0] value;
  bit ok;
  same_group = !$test$plusargs("other_group");
  rebuild_world(small_capacity());
  fill_and_pick_die(first_die);
  if (same_group) begin
    second_die = data_die_of_first_superblock(2);
  end else begin
    second_die = NumDies - 1;
    if (second_die / GroupWidth == first_die / GroupWidth) begin
      report_error($sformatf("tb: this build has one group, so dies %0d and %0d share it",
                             first_die, second_die));
      return;
    end
  end
  u_fw.write_reg(RegIntEnable, IntRebuildDone | IntSecondFailure);
  declare_failed(first_die);
  predict_reads(rebuild_lbas(), 1'b0);
  read_all(rebuild_lbas());

  // The second failure, with the first rebuild under way
  repeat (NumBlocks > 8 ? 20_000 : 3000) step();
  read_rebuild(status, checkpoint_value, progress);
  $display("tb: rebuild status %08h checkpoint %0d walk %0d before the second failure", status,
           checkpoint_value, progress);
  if (!status[0]) begin
    report_error("tb: the first rebuild ended before the second failure, so the case is not reached");
  end
  for (int unsigned lba = 0; lba < rebuild_lbas(); lba++) begin
    model.unreadable[lba] = 1'b1;
  end
  declare_failed(second_die);
  repeat (100) step();
  read_rebuild(status, checkpoint_value, progress);
  u_fw.read_reg(RegIntStatus, value);
  if (!(value & IntSecondFailure) || irq !== 1'b1) begin
    report_error($sformatf("tb: INT_STATUS %08h irq %b after a second failure during a rebuild",
                           value, irq));
  end
  if (status[0] && status[15:8] == first_die && status[18:16] != 1) begin
    report_error($sformatf("tb: REBUILD_STATUS %08h shows %0d queued dies, expected 1", status,
                           status[18:16]));
  end

  // Drain the log while the reads run, because the sixteen-entry log overflows otherwise
  reads_done = 1'b0;
  fork
    begin
      read_all(rebuild_lbas());
      reads_done = 1'b1;
    end
    begin
      while (!reads_done) begin
        u_fw.read_log();
        repeat (16) step();
      end
    end
  join
  u_fw.read_log();
  wait_rebuilds(2, rebuild_limit(), ok, 1'b1);
  u_fw.read_log();
  predict_reads(rebuild_lbas(), 1'b1);

  // Check that the log kept every entry, so that the check of code 10 per lost LBA is complete
  u_fw.read_reg(RegErrLogCount, value);
  if (value[31:16] != 0) begin
    report_error($sformatf("tb: the error log dropped %0d entries, so lost LBAs may lack code 10",
                           value[31:16]));
  end
  if (same_group && model.lost.num() == 0) begin
    report_error("tb: no LBA lost two members of its stripe, so the case is not reached");
  end
  if (!same_group && model.lost.num() != 0) begin
    report_error($sformatf("tb: %0d LBAs lost with the two failed dies in different groups",
                           model.lost.num()));
  end
  report_completion_bound(same_group ? "top_second_same_group" : "top_second_other_group");
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// A second die of another group fails while the first rebuild waits for its first
// superblock to close early, after the host stream has opened a superblock that holds the
// second die. The host then stays idle, so nothing but the rebuild can close that superblock,
// and both rebuilds must still finish.
task automatic test_rb_queued_open();
  int unsigned first_die;
  int unsigned second_die;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  bit opened;
  bit ok;
  rebuild_world(small_capacity());
  fill_and_pick_die(first_die);
  second_die = NumDies - 1;
  if (second_die / GroupWidth == first_die / GroupWidth) begin
    report_error($sformatf("tb: this build has one group, so dies %0d and %0d share it",
                           first_die, second_die));
    return;
  end
  declare_failed(first_die);
  predict_reads(rebuild_lbas(), 1'b0);

  // Two pages of writes open a host superblock without the first die. The second die fails
  // once that superblock's record has been read, while the walk still waits for the first
  // superblock to close.
  meta_record_reads.delete();
  write_lbas(0, 8);
  opened = 1'b0;
  for (int unsigned waited = 0; waited < 20_000 && !opened; waited++) begin
    foreach (meta_record_reads[index]) begin
      if (meta_record_reads[index].sb != 0) begin
        opened = 1'b1;
      end
    end
    step();
  end
  if (!opened) begin
    report_error("tb: the host stream opened no superblock after the first failure");
  end
  repeat (200) step();
  read_rebuild(status, checkpoint_value, progress);
  $display("tb: rebuild status %08h checkpoint %0d walk %0d before the second failure", status,
           checkpoint_value, progress);
  if (!status[0] || status[15:8] != first_die || progress != 0) begin
    report_error("tb: the first walk has left superblock 0 before the second failure, so the case is not reached");
  end
  declare_failed(second_die);
  predict_reads(rebuild_lbas(), 1'b0);

  // No host command from here on
  wait_rebuilds(2, rebuild_limit(), ok);
  predict_reads(rebuild_lbas(), 1'b1);
  if (model.lost.num() != 0) begin
    report_error($sformatf("tb: %0d LBAs lost with the two failed dies in different groups",
                           model.lost.num()));
  end
  report_completion_bound("top_queued_open");
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// Reset in mid-rebuild and resume from the saved checkpoint. With +abrupt
// the block is not quiesced before the reset.
task automatic test_rb_reset_resume();
  int unsigned die;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  logic [31:0] saved;
  longint unsigned resumed;
  int unsigned program_latency;
  int unsigned default_program_min;
  int unsigned default_program_max;
  mdn_tb_chan_event in_flight;
  bit abrupt;
  bit ok;
  abrupt = $test$plusargs("abrupt");
  rebuild_world(small_capacity());
  default_program_min = chan_knobs.program_latency_min;
  default_program_max = chan_knobs.program_latency_max;
  fill_and_pick_die(die);
  declare_failed(die);
  predict_reads(rebuild_lbas(), 1'b0);

  // Wait until the first job has finished
  checkpoint_value = 0;
  for (int unsigned poll = 0; poll < 20_000 && checkpoint_value == 0; poll++) begin
    read_rebuild(status, checkpoint_value, progress);
    repeat (16) step();
  end
  $display("tb: cycle %0d, rebuild status %08h checkpoint %0d walk %0d", mdn_tb_pkg::cycle, status,
           checkpoint_value, progress);
  if (checkpoint_value == 0 || !status[0]) begin
    report_error("tb: no rebuild with a finished job to reset in");
  end

  // Hold a GC data program on NAND, with its map updates made, while the clean runs
  if ($value$plusargs("program_latency=%d", program_latency)) begin
    chan_knobs.program_latency_min = program_latency;
    chan_knobs.program_latency_max = program_latency;
    wait_gc_program_in_flight(program_latency, in_flight);
  end

  if (abrupt) begin
    u_fw.read_reg(RegRebuildCheckpoint, saved);
    u_fw.map_clean();

    // The clean may not put the entries of a page still being programmed into DRAM, so it ends
    // only after the held program has reported
    if (in_flight != null && !in_flight.done) begin
      report_error($sformatf("tb: the map clean ended with the GC program of die %0d block %0d page %0d still running",
                             in_flight.die, in_flight.cmd.block, in_flight.cmd.page));
    end
    u_fw.table_save();
  end else begin
    quiesce_and_save();
    u_fw.read_reg(RegRebuildCheckpoint, saved);
  end
  $display("tb: cycle %0d, checkpoint %0d saved, reset", mdn_tb_pkg::cycle, saved);

  reset_dut(20);
  quiesced = 1'b0;
  chan_knobs.program_latency_min = default_program_min;
  chan_knobs.program_latency_max = default_program_max;
  step();
  u_fw.configure();
  u_fw.table_load();
  u_fw.write_reg(RegDieSelect, die);
  u_fw.write_reg(RegDieCommand, DieCommandDeclareFailed);
  u_fw.write_reg(RegRebuildCheckpoint, saved);
  resumed = mdn_tb_pkg::cycle;
  enable_allowed = 1'b1;
  u_fw.enable();
  wait_rebuilds(1, rebuild_limit(), ok);

  // The resumed walk issues no job below the checkpoint
  foreach (rebuild_record_reads[index]) begin
    if (rebuild_record_reads[index].cycle > resumed && rebuild_record_reads[index].sb < saved) begin
      report_error($sformatf("tb: after the resume the GC unit read the record of superblock %0d, below checkpoint %0d",
                             rebuild_record_reads[index].sb, saved));
      break;
    end
  end
  rebuild_final_check(rebuild_lbas(), ok);
endtask

// Wait for a GC data program issued at the slow latency, then until its map updates are made
task automatic wait_gc_program_in_flight(int unsigned program_latency,
                                         output mdn_tb_chan_event in_flight);
  longint unsigned slow_from;
  bit found;
  slow_from = mdn_tb_pkg::cycle;
  found = 1'b0;
  in_flight = null;
  for (int unsigned poll = 0; poll < 200_000 && !found; poll++) begin
    step();
    for (int index = chan_events.size() - 1; index >= 0 && !found; index--) begin
      if (chan_events[index].issue_cycle <= slow_from) begin
        break;
      end
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA && !chan_events[index].done) begin
        $display("tb: cycle %0d, %s in flight", mdn_tb_pkg::cycle, chan_events[index].describe());
        in_flight = chan_events[index];
        found = 1'b1;
      end
    end
  end
  if (!found) begin
    report_error("tb: no GC data program issued at the slow latency");
  end
  repeat (program_latency / 8) step();
endtask

// Random reads with no fault, then with a die failed and its rebuild running
task automatic test_rb_read_throughput();
  int unsigned die;
  int unsigned lbas;
  int unsigned reads;
  real fault_free;
  real degraded;
  logic [31:0] status;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  if (!$value$plusargs("reads=%d", reads)) begin
    reads = NumBlocks > 8 ? 1200 : 300;
  end
  lbas = rebuild_lbas();
  rebuild_world(small_capacity());
  chan_knobs.latency(ThroughputTestRead, ThroughputTestRead, 150, 400);
  fill_and_pick_die(die);
  u_host.quiet = 1'b1;
  random_read_rate(lbas, reads, fault_free);
  declare_failed(die);
  predict_reads(lbas, 1'b0);
  random_read_rate(lbas, reads, degraded);
  read_rebuild(status, checkpoint_value, progress);
  $display("tb: rebuild status %08h checkpoint %0d walk %0d at the end of the degraded reads",
           status, checkpoint_value, progress);
  if (!status[0]) begin
    report_error("tb: the rebuild was not running through the degraded reads");
  end
  $display("MEASURE top_random_reads_per_mcycle_fault_free=%0.1f", fault_free);
  $display("MEASURE top_random_reads_per_mcycle_rebuild=%0.1f", degraded);
  $display("MEASURE top_rebuild_read_ratio=%0.3f", degraded / fault_free);
  if (degraded < fault_free / 2.0) begin
    report_error($sformatf("tb: %0.1f reads per million cycles during the rebuild, below half of %0.1f",
                           degraded, fault_free));
  end
  report_completion_bound("top_read_throughput");
endtask

// Reads per million cycles over a burst of single-unit random reads
task automatic random_read_rate(int unsigned lbas, int unsigned reads, output real rate);
  longint unsigned first_accept;
  longint unsigned start;
  int unsigned counted;
  u_host.accept_cycles.delete();
  u_host.record_accepts = 1'b1;
  start = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < reads; index++) begin
    rebuild_issue(HOST_READ, $urandom_range(lbas - 1), 1);
  end
  drain(2_000_000);
  u_host.record_accepts = 1'b0;
  first_accept = u_host.accept_cycles[reads / 4];
  counted = reads - 1 - reads / 4;
  rate = 1.0e6 * real'(counted) / real'(u_host.accept_cycles[reads - 1] - first_accept);
  $display("tb: %0d reads in %0d cycles", counted, u_host.accept_cycles[reads - 1] - first_accept);
endtask
