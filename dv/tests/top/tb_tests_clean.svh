// Clean passes under map traffic, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Pass bound of the map cache unit guide (Clean passes) at 120-cycle DRAM reads and writes
localparam int unsigned CleanReadBound = 120;
localparam int unsigned CleanWriteBound = 120;
localparam longint unsigned CleanPassBound =
    CacheLines * (216 + CleanReadBound + 2 * CleanWriteBound) + 2 * CleanWriteBound;

// Host traffic
localparam int unsigned CleanOutstanding = 24;
localparam int unsigned CleanMaxUnits = 8;
localparam int unsigned CleanBoundLbas = 400;
localparam int unsigned CleanBoundWarmup = 40_000;
localparam int unsigned CleanBoundPasses = 4;
localparam int unsigned CleanSnapshotLbas = 256;
localparam int unsigned CleanSnapshotWarmup = 20_000;
localparam int unsigned CleanSnapshotPasses = 5;

// A clean still busy this long after its write has failed for good
localparam longint unsigned CleanPollLimit = 600_000;

// Mismatches printed in full before the rest are only counted
localparam int unsigned CleanShownErrors = 20;

// APB writes of MAP_CLEAN and reads of STATUS, at the cycle of their access phase
longint unsigned clean_write_cycle;
int unsigned clean_write_count;
longint unsigned clean_status_cycle;

always @(posedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pready === 1'b1) begin
    if (apb_pwrite && apb_paddr == RegCommand && (apb_pwdata & CommandMapClean) != 0) begin
      clean_write_cycle = mdn_tb_pkg::cycle;
      clean_write_count++;
    end
    if (!apb_pwrite && apb_paddr == RegStatus) begin
      clean_status_cycle = mdn_tb_pkg::cycle;
    end
  end
end

// DRAM bursts of the L2P table region, and the NAND programs they may name
typedef struct {
  logic [AxiAddrW-1:0] addr;
  int unsigned         beats;
} clean_aw_t;

typedef struct {
  logic [AxiDataW-1:0] data;
  logic [AxiStrbW-1:0] strb;
  longint unsigned     cycle;
} clean_beat_t;

typedef struct {
  longint unsigned start;
  bit              l2p;
} clean_open_t;

bit               clean_monitor_on;
clean_aw_t        clean_w_order    [$];
clean_beat_t      clean_w_beats    [$];
clean_open_t      clean_reads_open [int unsigned][$];
clean_open_t      clean_writes_open[int unsigned][$];
mdn_tb_chan_event clean_programs   [longint unsigned][$];
int unsigned      clean_event_cursor;

// Totals of the whole test
int unsigned      clean_lines_written;
int unsigned      clean_entries_checked;
int unsigned      clean_entries_bad;
int unsigned      clean_read_max;
int unsigned      clean_write_max;

// Figures of one measured clean, from its write on
bit               clean_window_open;
longint unsigned  clean_window_start;
int unsigned      clean_window_lines;
int unsigned      clean_window_waited;

// Pass starts and ends of the map cache, shown beside each measurement. The netlist of the
// gate-level runs has no such names, and those runs do not run these tests.
longint unsigned  clean_pass_starts[$];
longint unsigned  clean_pass_ends  [$];

`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && clean_monitor_on) begin
    if (u_dut.u_mapc.clean_pass_start_o) begin
      clean_pass_starts.push_back(mdn_tb_pkg::cycle);
    end
    if (u_dut.u_mapc.clean_pass_end_o) begin
      clean_pass_ends.push_back(mdn_tb_pkg::cycle);
    end
  end
end
`endif

// One of two texts. Verilator pads a conditional of two string literals to the longer one.
function automatic string clean_text(bit choice, string chosen, string other);
  return choice ? chosen : other;
endfunction

function automatic bit clean_in_l2p(logic [AxiAddrW-1:0] addr);
  return addr >= cfg.l2p_base && addr < cfg.l2p_base + 40'(cfg.capacity) * 4;
endfunction

// Take the programs issued since the last call into the index by page
function automatic void clean_index_programs();
  while (clean_event_cursor < chan_events.size()) begin
    mdn_tb_chan_event event_entry;
    event_entry = chan_events[clean_event_cursor];
    clean_event_cursor++;
    if (event_entry.cmd.op == CH_PROGRAM) begin
      clean_programs[mdn_tb_nand::key(event_entry.die, event_entry.cmd.block,
                                      event_entry.cmd.page)].push_back(event_entry);
    end
  end
endfunction

// Newest program of a page issued before a cycle, or null
function automatic mdn_tb_chan_event clean_program_before(int unsigned die, int unsigned block,
                                                          int unsigned page,
                                                          longint unsigned issued_by);
  longint unsigned page_key;
  clean_index_programs();
  page_key = mdn_tb_nand::key(die, block, page);
  if (!clean_programs.exists(page_key)) begin
    return null;
  end
  for (int index = clean_programs[page_key].size() - 1; index >= 0; index--) begin
    if (clean_programs[page_key][index].issue_cycle < issued_by) begin
      return clean_programs[page_key][index];
    end
  end
  return null;
endfunction

function automatic void clean_entry_error(string text);
  clean_entries_bad++;
  if (clean_entries_bad <= CleanShownErrors) begin
    report_error(text);
  end
endfunction

// One mapped entry of an L2P line write whose data beat was taken at beat_cycle: its page must
// have reported a good program before that cycle and must hold data of that LBA
function automatic void clean_check_written(int unsigned lba, logic [31:0] entry,
                                            longint unsigned beat_cycle, ref bit waited);
  l2p_entry_t where;
  mdn_tb_chan_event prog;
  mdn_tb_unit_data unit;
  string prefix;
  if (entry == L2pUnmapped || entry == L2pLost) begin
    return;
  end
  clean_entries_checked++;
  where = l2p_entry_t'(entry);
  prefix = $sformatf("tb: cycle %0d, DRAM write of the L2P entry %08h of lba %0d (die %0d block %0d page %0d sector %0d)",
                     beat_cycle, entry, lba, where.die, where.block, where.page, where.sector);
  if (where.die >= NumDies || where.block >= NumBlocks || where.page >= PagesPerBlock) begin
    clean_entry_error({prefix, " names a page outside the build"});
    return;
  end
  prog = clean_program_before(where.die, where.block, where.page, beat_cycle);
  if (prog == null) begin
    clean_entry_error({prefix, " names a page that was never programmed"});
    return;
  end
  if (clean_window_open && prog.done && prog.done_cycle >= clean_window_start) begin
    waited = 1'b1;
  end
  if (!prog.done || prog.done_cycle >= beat_cycle) begin
    clean_entry_error($sformatf("%s names a page whose program, issued at cycle %0d, had not reported",
                                prefix, prog.issue_cycle));
    return;
  end
  if (prog.status != CST_OK) begin
    clean_entry_error($sformatf("%s names a page whose program reported %s at cycle %0d", prefix,
                                prog.status.name(), prog.done_cycle));
    return;
  end
  unit = bench_check.page_sector(where.die, where.block, where.page, where.sector);
  if (unit == null || !unit.is_pattern || !model.seed_lba.exists(unit.seed) ||
      model.seed_lba[unit.seed] != lba) begin
    clean_entry_error($sformatf("%s names a sector that holds %s, not data of lba %0d", prefix,
                                unit == null ? "nothing" : unit.describe(), lba));
  end
endfunction

// Pair each write address with its data beats, in address order as AXI4 has them
function automatic void clean_pair_writes();
  while (clean_w_order.size() != 0 && clean_w_beats.size() >= clean_w_order[0].beats) begin
    clean_aw_t write;
    bit l2p;
    bit waited;
    longint unsigned first_beat;
    write = clean_w_order.pop_front();
    l2p = clean_in_l2p(write.addr);
    waited = 1'b0;
    first_beat = clean_w_beats[0].cycle;
    for (int unsigned beat = 0; beat < write.beats; beat++) begin
      clean_beat_t taken;
      taken = clean_w_beats.pop_front();
      if (!l2p) begin
        continue;
      end
      for (int unsigned slot = 0; slot < AxiDataW / 32; slot++) begin
        logic [AxiAddrW-1:0] addr;
        addr = write.addr + AxiAddrW'(beat * (AxiDataW / 8) + slot * 4);
        if (clean_in_l2p(addr) && taken.strb[slot*4+:4] == 4'hF) begin
          clean_check_written(int'((addr - cfg.l2p_base) >> 2), taken.data[slot*32+:32],
                              taken.cycle, waited);
        end
      end
    end
    if (l2p) begin
      clean_lines_written++;
      if (clean_window_open && first_beat >= clean_window_start) begin
        clean_window_lines++;
        if (waited) begin
          clean_window_waited++;
        end
      end
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    clean_w_order.delete();
    clean_w_beats.delete();
    clean_reads_open.delete();
    clean_writes_open.delete();
  end else if (clean_monitor_on) begin
    if (dram_arvalid && dram_arready) begin
      clean_reads_open[int'(dram_arid)].push_back('{start: mdn_tb_pkg::cycle,
                                                     l2p: clean_in_l2p(dram_araddr)});
    end
    if (dram_rvalid && dram_rready && dram_rlast && clean_reads_open.exists(int'(dram_rid)) &&
        clean_reads_open[int'(dram_rid)].size() != 0) begin
      clean_open_t read;
      read = clean_reads_open[int'(dram_rid)].pop_front();
      if (read.l2p && mdn_tb_pkg::cycle - read.start > clean_read_max) begin
        clean_read_max = mdn_tb_pkg::cycle - read.start;
      end
    end
    if (dram_awvalid && dram_awready) begin
      clean_w_order.push_back('{addr: dram_awaddr, beats: int'(dram_awlen) + 1});
      clean_writes_open[int'(dram_awid)].push_back('{start: mdn_tb_pkg::cycle,
                                                      l2p: clean_in_l2p(dram_awaddr)});
    end
    if (dram_wvalid && dram_wready) begin
      clean_w_beats.push_back('{data: dram_wdata, strb: dram_wstrb, cycle: mdn_tb_pkg::cycle});
    end
    if (dram_bvalid && dram_bready && clean_writes_open.exists(int'(dram_bid)) &&
        clean_writes_open[int'(dram_bid)].size() != 0) begin
      clean_open_t write;
      write = clean_writes_open[int'(dram_bid)].pop_front();
      if (write.l2p && mdn_tb_pkg::cycle - write.start > clean_write_max) begin
        clean_write_max = mdn_tb_pkg::cycle - write.start;
      end
    end
    clean_pair_writes();
  end
end

// Start the monitors on a new world
function automatic void clean_monitor_start();
  clean_w_order.delete();
  clean_w_beats.delete();
  clean_reads_open.delete();
  clean_writes_open.delete();
  clean_programs.delete();
  clean_pass_starts.delete();
  clean_pass_ends.delete();
  clean_event_cursor = 0;
  clean_lines_written = 0;
  clean_entries_checked = 0;
  clean_entries_bad = 0;
  clean_read_max = 0;
  clean_write_max = 0;
  clean_window_open = 1'b0;
  clean_monitor_on = 1'b1;
endfunction

// Totals of the write monitor, and the DRAM times that the pass bound assumes
function automatic void clean_monitor_report();
  $display("tb: %0d L2P line writes, %0d mapped entries checked, %0d bad", clean_lines_written,
           clean_entries_checked, clean_entries_bad);
  $display("tb: longest L2P line read %0d cycles and write %0d cycles, against %0d and %0d in the bound",
           clean_read_max, clean_write_max, CleanReadBound, CleanWriteBound);
  if (clean_entries_bad > CleanShownErrors) begin
    report_error($sformatf("tb: %0d more L2P entries written to DRAM broke the rules above",
                           clean_entries_bad - CleanShownErrors));
  end
  if (clean_lines_written == 0) begin
    pair_not_reached("no L2P line was written to DRAM");
  end
  // A slower DRAM raises the guide's bound, so the fixed limit only became stricter
  if (clean_read_max > CleanReadBound || clean_write_max > CleanWriteBound) begin
    $display("tb: the DRAM answered the map cache slower than the limit assumes, so the limit of %0d was stricter than the bound at these times",
             CleanPassBound);
  end
endfunction

// Tuning registers at their reset values, except GC_START and GC_THRESHOLD. GC_START is lowered
// to the superblock count less 4 and GC_THRESHOLD kept below it, as the interface guide asks of
// the proof build, because at the reset values GC runs out of victims that gain space at this
// capacity and the queued writes wait for good.
function automatic void clean_reset_knobs();
  cfg.pad_idle = 16'd1024;
  cfg.read_burst = 8'd8;
  cfg.fail_threshold = 8'd4;
  cfg.gc_threshold = NumBlocks - 5;
  cfg.wl_threshold = 1000;
  cfg.gc_start = NumBlocks - 4;
  cfg.wl_ratio = 8'd4;
endfunction

// Random host commands over a range of LBAs, with at most CleanOutstanding in flight, until
// clean_traffic_stop is set
bit clean_traffic_stop;
bit clean_traffic_running;

task automatic clean_traffic(int unsigned lba_count, int unsigned write_pct,
                             int unsigned trim_pct);
  int unsigned sent;
  clean_traffic_running = 1'b1;
  sent = 0;
  while (!clean_traffic_stop) begin
    int unsigned units;
    int unsigned lba;
    int unsigned pick;
    if (u_host.outstanding() >= CleanOutstanding) begin
      step();
      continue;
    end
    units = $urandom_range(CleanMaxUnits, 1);
    lba = $urandom_range(lba_count - units);
    pick = $urandom_range(99);
    if (pick < write_pct) begin
      u_host.write(lba, units);
    end else if (pick < write_pct + trim_pct) begin
      u_host.trim(lba, units);
    end else begin
      u_host.read(lba, units);
    end
    sent++;
    if (sent % 200 == 0) begin
      $display("tb: cycle %0d, %0d commands sent, %0d in flight", mdn_tb_pkg::cycle, sent,
               u_host.outstanding());
    end
  end
  clean_traffic_running = 1'b0;
endtask

task automatic clean_traffic_start(int unsigned lba_count, int unsigned write_pct,
                                   int unsigned trim_pct);
  clean_traffic_stop = 1'b0;
  fork
    clean_traffic(lba_count, write_pct, trim_pct);
  join_none
  step();
endtask

// Stop sending; commands already sent go on
task automatic clean_traffic_halt();
  clean_traffic_stop = 1'b1;
  while (clean_traffic_running) begin
    step();
  end
endtask

// STATUS and FREE_COUNT, as text for a progress line
task automatic clean_block_state(output string text);
  logic [31:0] status;
  logic [31:0] free_count;
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  text = $sformatf("STATUS %08h (credit wait %0d, superblock wait %0d, GC no space %0d), FREE_COUNT %0d",
                   status, (status & StatusCreditWait) != 0, (status & StatusSbWait) != 0,
                   (status & StatusGcNoSpace) != 0, free_count);
endtask

// Wait for every command, and end the test at once if some never complete
task automatic clean_drain();
  bit ok;
  string state;
  u_host.drain(800_000, ok);
  if (!ok) begin
    clean_block_state(state);
    report_error($sformatf("tb: cycle %0d, %0d commands still in flight after 800000 cycles, %s",
                           mdn_tb_pkg::cycle, u_host.outstanding(), state));
    clean_monitor_report();
    finish_test();
  end
endtask

// Write MAP_CLEAN and poll STATUS until CLEAN_BUSY reads clear. Gives the cycle of the write
// and the cycles from it to the read that found the bit clear.
task automatic clean_run(output longint unsigned write_cycle, output longint unsigned took,
                         output bit cleared);
  int unsigned writes_before;
  logic [31:0] status;
  writes_before = clean_write_count;
  clean_window_start = mdn_tb_pkg::cycle;
  clean_window_lines = 0;
  clean_window_waited = 0;
  clean_window_open = 1'b1;
  u_fw.write_reg(RegCommand, CommandMapClean);
  if (clean_write_count != writes_before + 1) begin
    report_error("tb: the MAP_CLEAN write was not seen on APB");
  end
  write_cycle = clean_write_cycle;
  clean_window_start = write_cycle;
  do begin
    u_fw.read_reg(RegStatus, status);
    cleared = (status & StatusCleanBusy) == 0;
  end while (!cleared && mdn_tb_pkg::cycle - write_cycle < CleanPollLimit);
  took = clean_status_cycle - write_cycle;
  clean_window_open = 1'b0;
endtask

// Passes of the map cache that ran between two cycles, each with its start, end and length. One
// pass runs at a time, so the starts and ends pair up in order.
function automatic string clean_passes_between(longint unsigned first, longint unsigned last);
`ifndef MDN_GATES
  string text;
  text = "";
  foreach (clean_pass_starts[index]) begin
    longint unsigned pass_end;
    bit ended;
    ended = index < clean_pass_ends.size();
    pass_end = ended ? clean_pass_ends[index] : last;
    if (clean_pass_starts[index] < last && pass_end >= first) begin
      string running;
      running = clean_text(clean_pass_starts[index] < first, ", running at the write", "");
      text = {text, $sformatf("%s%0d to %0d (%0d cycles%s%s)", clean_text(text == "", "", ", "),
                              clean_pass_starts[index], pass_end,
                              pass_end - clean_pass_starts[index], running,
                              clean_text(ended, "", ", not ended"))};
    end
  end
  return clean_text(text == "", "no pass", {"passes ", text});
`else
  return "passes not visible";
`endif
endfunction

// Longest time from issue to report of the programs that reported between two cycles
function automatic longint unsigned clean_longest_program(longint unsigned first,
                                                          longint unsigned last);
  longint unsigned longest;
  longest = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].done &&
        chan_events[index].done_cycle >= first && chan_events[index].done_cycle <= last &&
        chan_events[index].done_cycle - chan_events[index].issue_cycle > longest) begin
      longest = chan_events[index].done_cycle - chan_events[index].issue_cycle;
    end
  end
  return longest;
endfunction

// Random host writes and reads of 1 to 8 units over 400 LBAs, with GC and
// the pad at their reset values. Under the traffic, each MAP_CLEAN must see
// STATUS.CLEAN_BUSY read clear within the pass bound of the map cache unit
// guide, and every mapped L2P entry written to DRAM must name a page whose
// program has reported ok and that holds the LBA's data.
task automatic test_clean_pass_bound();
  longint unsigned write_cycle;
  longint unsigned took;
  longint unsigned worst;
  int unsigned over;
  bit cleared;
  string state;
  new_world(CleanBoundLbas);
  clean_reset_knobs();
  chan_knobs.latency(20, 60, 2_000, 6_000);
  dram_knobs.latency(20, 70, 10, 50);
  clean_monitor_start();
  bring_up();
  u_host.quiet = 1'b1;
  $display("tb: pass bound %0d cycles for %0d lines at %0d-cycle DRAM reads and writes",
           CleanPassBound, CacheLines, CleanReadBound);

  // Traffic, then the cleans under it
  clean_traffic_start(CleanBoundLbas, 70, 0);
  repeat (CleanBoundWarmup) step();
  worst = 0;
  over = 0;
  for (int unsigned pass = 0; pass < CleanBoundPasses; pass++) begin
    clean_run(write_cycle, took, cleared);
    $display("tb: clean %0d written at cycle %0d, CLEAN_BUSY %s at cycle %0d, %0d cycles, bound %0d",
             pass, write_cycle, clean_text(cleared, "read clear", "still set"), write_cycle + took, took,
             CleanPassBound);
    clean_block_state(state);
    $display("tb: clean %0d: %0d L2P line writes, %0d naming a page reported since the write, longest program %0d cycles, %s",
             pass, clean_window_lines, clean_window_waited,
             clean_longest_program(write_cycle, write_cycle + took),
             clean_passes_between(write_cycle, write_cycle + took));
    $display("tb: clean %0d: %0d commands sent, %0d completed, %0d in flight, %s", pass,
             u_host.sent, u_host.completed, u_host.outstanding(), state);
    if (!cleared) begin
      report_error($sformatf("tb: CLEAN_BUSY still set %0d cycles after the MAP_CLEAN write of cycle %0d",
                             took, write_cycle));
    end else if (took > CleanPassBound) begin
      report_error($sformatf("tb: CLEAN_BUSY read clear %0d cycles after the MAP_CLEAN write of cycle %0d, bound %0d",
                             took, write_cycle, CleanPassBound));
    end
    if (took > worst) begin
      worst = took;
    end
    if (took > CleanPassBound) begin
      over++;
    end
    repeat ($urandom_range(8_000, 2_000)) step();
  end
  $display("tb: longest clean %0d cycles, %0d of %0d over the bound of %0d", worst, over,
           CleanBoundPasses, CleanPassBound);
  $display("MEASURE top_clean_pass_longest_cycles=%0d", worst);

  // Drain, then the monitor's totals and a checkpoint
  clean_traffic_halt();
  clean_drain();
  clean_monitor_report();
  checkpoint(CleanBoundLbas);
endtask

// DRAM image of the L2P table at a clean's write, with the seed that each mapped entry named then
logic [31:0] clean_image_entry[int unsigned];
logic [63:0] clean_image_seed [int unsigned];
bit          clean_image_data [int unsigned];

function automatic void clean_take_image(int unsigned lba_count);
  clean_image_entry.delete();
  clean_image_seed.delete();
  clean_image_data.delete();
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    entry = bench_check.l2p_entry(lba);
    clean_image_entry[lba] = entry;
    clean_image_data[lba] = 1'b0;
    if (entry != L2pUnmapped && entry != L2pLost) begin
      where = l2p_entry_t'(entry);
      unit = bench_check.page_sector(where.die, where.block, where.page, where.sector);
      if (unit != null && unit.is_pattern) begin
        clean_image_seed[lba] = unit.seed;
        clean_image_data[lba] = 1'b1;
      end
    end
  end
endfunction

// An entry and the seed it names against the values the model allows
function automatic bit clean_value_allowed(logic [31:0] entry, bit has_data, logic [63:0] seed,
                                           const ref logic [63:0] seeds[$], bit unmapped);
  if (entry == L2pUnmapped) begin
    return unmapped;
  end
  if (entry == L2pLost || !has_data) begin
    return 1'b0;
  end
  foreach (seeds[index]) begin
    if (seeds[index] == seed) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Writes and trims of an LBA in acceptance order, for a mismatch
function automatic string clean_history(int unsigned lba);
  string text;
  text = "";
  if (!model.history.exists(lba)) begin
    return " (never written)";
  end
  for (int index = 0; index < model.history[lba].size(); index++) begin
    mdn_ref_model::lba_event_t step_event;
    longint unsigned done;
    step_event = model.history[lba][index];
    done = model.done_cycle(step_event.serial);
    text = {text, $sformatf("; %s serial %0d accepted %0d %s",
                            step_event.trimmed ? "trim" :
                            $sformatf("write %016h", step_event.seed), step_event.serial,
                            step_event.cycle,
                            done == '1 ? "in flight" : $sformatf("done %0d", done))};
  end
  return text;
endfunction

// Every LBA's entry in the L2P table in DRAM, once the clean written at clean_cycle has ended,
// against the model. Returns the LBAs that held a value before the write that the rule no
// longer allows, which the pass had to write.
function automatic int unsigned clean_check_snapshot(int unsigned pass,
                                                     longint unsigned clean_cycle,
                                                     int unsigned lba_count);
  int unsigned single;
  int unsigned changed;
  int unsigned needed;
  int unsigned bad;
  single = 0;
  changed = 0;
  needed = 0;
  bad = 0;
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [63:0] seeds[$];
    logic [31:0] entry;
    logic [63:0] seed;
    bit unmapped;
    bit has_data;
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    if (model.clean_values(lba, clean_cycle, seeds, unmapped) == 1) begin
      single++;
    end
    entry = bench_check.l2p_entry(lba);
    has_data = 1'b0;
    seed = '0;
    unit = null;
    if (entry != L2pUnmapped && entry != L2pLost) begin
      where = l2p_entry_t'(entry);
      unit = bench_check.page_sector(where.die, where.block, where.page, where.sector);
      if (unit != null && unit.is_pattern) begin
        has_data = 1'b1;
        seed = unit.seed;
      end
    end
    if (entry != clean_image_entry[lba]) begin
      changed++;
    end
    if (!clean_value_allowed(clean_image_entry[lba], clean_image_data[lba],
                             clean_image_data[lba] ? clean_image_seed[lba] : '0, seeds,
                             unmapped)) begin
      needed++;
    end
    if (!clean_value_allowed(entry, has_data, seed, seeds, unmapped)) begin
      bad++;
      if (bad <= CleanShownErrors) begin
        report_error($sformatf("tb: clean %0d of cycle %0d: L2P of lba %0d in DRAM is %08h%s, which is not among its %0d allowed values%s",
                               pass, clean_cycle, lba, entry,
                               entry == L2pUnmapped || entry == L2pLost ? "" :
                               $sformatf(" naming %s", unit == null ? "nothing" : unit.describe()),
                               seeds.size() + (unmapped ? 1 : 0), clean_history(lba)));
      end
    end
  end
  $display("tb: clean %0d: %0d LBAs checked, %0d with one allowed value, %0d changed in DRAM since the write, %0d held a value the pass had to replace, %0d bad",
           pass, lba_count, single, changed, needed, bad);
  if (bad > CleanShownErrors) begin
    report_error($sformatf("tb: clean %0d: %0d more L2P entries in DRAM not allowed", pass,
                           bad - CleanShownErrors));
  end
  return needed;
endfunction

// Random writes, trims and reads over 256 LBAs with GC relocating, and
// MAP_CLEAN at random points. When CLEAN_BUSY reads clear, every LBA's entry
// in the L2P table in DRAM must be one that the newest write or trim
// completed before the clean's write left, or one that a later write or trim
// left, and a mapped entry must name a sector that holds that write's data.
task automatic test_clean_snapshot();
  longint unsigned write_cycle;
  longint unsigned took;
  int unsigned needed;
  bit cleared;
  string state;
  new_world(CleanSnapshotLbas);
  cfg.gc_threshold = 2;
  cfg.gc_start = 3;
  chan_knobs.latency(20, 60, 2_000, 6_000);
  dram_knobs.latency(20, 70, 10, 50);
  clean_monitor_start();
  bring_up();
  u_host.quiet = 1'b1;

  // Traffic, then the cleans under it
  clean_traffic_start(CleanSnapshotLbas, 55, 10);
  repeat (CleanSnapshotWarmup) step();
  needed = 0;
  for (int unsigned pass = 0; pass < CleanSnapshotPasses; pass++) begin
    repeat ($urandom_range(15_000, 1_000)) step();
    clean_take_image(CleanSnapshotLbas);
    clean_run(write_cycle, took, cleared);
    $display("tb: clean %0d written at cycle %0d, CLEAN_BUSY %s at cycle %0d, %0d cycles, %s",
             pass, write_cycle, clean_text(cleared, "read clear", "still set"), write_cycle + took, took,
             clean_passes_between(write_cycle, write_cycle + took));
    if (!cleared) begin
      report_error($sformatf("tb: CLEAN_BUSY still set %0d cycles after the MAP_CLEAN write of cycle %0d",
                             took, write_cycle));
      continue;
    end

    // Read the table from the DRAM model at once, then show the block's state
    needed += clean_check_snapshot(pass, write_cycle, CleanSnapshotLbas);
    clean_block_state(state);
    $display("tb: clean %0d: %0d commands sent, %0d completed, %0d in flight, %s", pass,
             u_host.sent, u_host.completed, u_host.outstanding(), state);
  end
  if (needed == 0) begin
    pair_not_reached("no clean had to replace a value that the L2P table in DRAM held before it");
  end

  // Drain, then the monitor's totals and a checkpoint
  clean_traffic_halt();
  clean_drain();
  clean_monitor_report();
  checkpoint(CleanSnapshotLbas);
endtask
