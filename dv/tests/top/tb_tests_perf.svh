// Measured figures, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned ParityTarget = 1200;
localparam real ReadRateTarget = 8.0;

// 6 GB/s at 533 MHz is one 4 KiB unit every 364 cycles
localparam int unsigned CyclesPerUnitAtTarget = 364;
localparam real WriteBytesPerCycleTarget = 6.0e9 / 533.0e6;
localparam real ReadsPerSecondTarget = 2.0e6;
localparam real ClockHz = 533.0e6;

// Commands the write queue holds ahead of the write window
localparam int unsigned HostQueueCommands = 16;

// Parity slots of every build
localparam int unsigned ParitySlotCount = 5;

// Bytes per cycle of the XOR datapath, which fills a stripe while it holds its slot
localparam int unsigned XorBytesPerCycle = 16;

// Most stripes live at once, each from its first data program to the report of its parity
// program. A stripe holds its slot at least that long, so this cannot pass the slot count.
function automatic int unsigned most_live_stripes(output longint unsigned at_cycle);
  longint unsigned opened[longint unsigned];
  longint unsigned closed[longint unsigned];
  longint signed edges[$];
  int signed live;
  int unsigned most;
  foreach (chan_events[index]) begin
    longint unsigned key;
    if (chan_events[index].cmd.op != CH_PROGRAM) begin
      continue;
    end
    key = (longint'(chan_events[index].cmd.block) * PagesPerBlock + chan_events[index].cmd.page) *
        MaxDies + chan_events[index].die / GroupWidth;
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY && chan_events[index].done) begin
      closed[key] = chan_events[index].done_cycle;
    end else if (chan_events[index].kind != mdn_tb_chan_event::KIND_PARITY &&
                 (!opened.exists(key) || chan_events[index].issue_cycle < opened[key])) begin
      opened[key] = chan_events[index].issue_cycle;
    end
  end

  // Opens sort after closes of the same cycle
  foreach (closed[key]) begin
    if (opened.exists(key)) begin
      edges.push_back(longint'(opened[key]) * 2 + 1);
      edges.push_back(longint'(closed[key]) * 2);
    end
  end
  edges.sort();
  live = 0;
  most = 0;
  at_cycle = 0;
  foreach (edges[index]) begin
    live += edges[index][0] ? 1 : -1;
    if (live > most) begin
      most = live;
      at_cycle = edges[index] / 2;
    end
  end
  return most;
endfunction

// NAND timing of the throughput tests, in cycles at 533 MHz: programs of
// 120 us (inside the slot bound) and reads of 45 us
localparam int unsigned ThroughputProgramCycles = 64_000;
localparam int unsigned ThroughputReadCycles = 24_000;

// Buffer latencies inside the bound of the parity target. With +parity_edge
// the read latency is short and read plus write response sits at the bound.
function automatic void parity_conditions();
  buf_knobs.no_backpressure();
  buf_knobs.latency(8, 64, 4, 48);
  if ($test$plusargs("parity_edge")) begin
    buf_knobs.latency(4, 8, 120, 124);
  end
  dram_knobs.latency(8, 40, 4, 30);
  chan_knobs.cmd_ready_pct = 100;
  chan_knobs.latency(20, 60, 150, 400);
endfunction

// Parity-program latency over sequential writes, a flush after one page and
// a 16 KiB write closing a stripe
task automatic test_parity_latency();
  int unsigned lba;
  int unsigned stripe_units;
  longint unsigned worst;
  longint unsigned worst_raw;
  int unsigned counted;
  new_world(small_capacity());
  parity_conditions();
  cfg.pad_idle = 16'hFFFF;
  bring_up();
  u_host.quiet = 1'b1;
  stripe_units = (GroupWidth - 1) * SectorsPerPage;
  lba = 0;

  // Sequential stream in 16 KiB commands at the required write rate
  for (int unsigned index = 0; index < (NumBlocks > 8 ? 3 : 6) * stripe_units / 4; index++) begin
    u_host.write(lba, 4);
    lba += 4;
    repeat (4 * CyclesPerUnitAtTarget) step();
  end
  drain();

  // Flush after one page
  u_host.write(lba, 4);
  lba += 4;
  u_host.flush();
  drain();

  // A 16 KiB write that closes a stripe, once the rest of it has been taken in
  for (int unsigned index = 0; index < stripe_units / 4 - 1; index++) begin
    u_host.write(lba, 4);
    lba += 4;
  end
  repeat (stripe_units * 256 + 1000) step();
  u_host.write(lba, 4);
  lba += 4;
  drain();
  u_host.flush();
  drain();
  read_all(lba);
  checkpoint(cfg.capacity);
  bench_check.measure_parity();

  worst = 0;
  worst_raw = 0;
  counted = 0;
  foreach (bench_check.parity_samples[index]) begin
    mdn_tb_checker::parity_sample_t sample;
    sample = bench_check.parity_samples[index];
    if (sample.padded && !sample.flushed) begin
      continue;
    end
    counted++;
    if (sample.idle_cycles > worst) begin
      worst = sample.idle_cycles;
    end
    if (sample.issue_cycle - sample.start_cycle > worst_raw) begin
      worst_raw = sample.issue_cycle - sample.start_cycle;
    end
    $display("tb: parity of superblock %0d row %0d on die %0d: %0d cycles, %0d with the die idle%s",
             sample.sb, sample.row, sample.die, sample.issue_cycle - sample.start_cycle,
             sample.idle_cycles, sample.flushed ? " (from the flush)" : "");
  end
  $display("tb: %0d parity programs measured, worst %0d cycles with the die idle, %0d in all",
           counted, worst, worst_raw);
  $display("MEASURE top_parity_program_latency_max=%0d", worst);
  if (counted == 0) begin
    report_error("tb: no parity program could be measured");
  end
  if (worst > ParityTarget) begin
    report_error($sformatf("tb: parity program latency %0d cycles, target %0d", worst, ParityTarget
                 ));
  end
endtask

// Random single-unit reads over a large premapped range, every lookup
// missing, with a 120-cycle DRAM and no other backpressure
task automatic test_read_rate();
  int unsigned reads;
  int unsigned warmup;
  longint unsigned span;
  real rate;
  longint unsigned lbas;
  lbas = NumBlocks > 8 ? (1 << 20) : 240;
  new_world(lbas);
  dram.l2p_base = cfg.l2p_base;
  dram.premapped = lbas;
  flash.premapped_from = NumBlocks / 2;
  model.premapped = lbas;
  dram_knobs.no_backpressure();
  dram_knobs.latency(120, 120, 4, 20);
  dram_knobs.max_reads = 256;
  buf_knobs.no_backpressure();
  chan_knobs.cmd_ready_pct = 100;
  chan_knobs.latency(20, 60, 150, 400);
  bring_up();
  u_host.quiet = 1'b1;
  u_host.record_accepts = 1'b1;
  reads = NumBlocks > 8 ? 3000 : 1500;
  warmup = reads / 3;
  for (int unsigned index = 0; index < reads; index++) begin
    u_host.read($urandom_range(lbas - 1), 1);
  end
  drain();
  span = u_host.accept_cycles[reads-1] - u_host.accept_cycles[warmup];
  rate = real'(span) / real'(reads - 1 - warmup);
  $display("tb: %0d reads, %0d map lookups missed the cache of %0d", reads, u_dram.read_bursts,
           reads);
  $display("MEASURE top_cycles_per_random_read=%0.2f", rate);
  if (rate > ReadRateTarget) begin
    report_error($sformatf("tb: %0.2f cycles per random read, target %0.1f", rate, ReadRateTarget));
  end
endtask

// Sequential writes of +write_units units per command at queue depth 256,
// with the program time inside the slot bound, then every unit read back.
// +total_units sets the length of the run.
task automatic test_seq_write_rate();
  int unsigned units;
  int unsigned total;
  int unsigned commands;
  int unsigned first;
  int unsigned last;
  int unsigned pages;
  longint unsigned done[$];
  longint unsigned last_accept;
  longint unsigned span;
  real bytes_per_cycle;
  real port_bytes_per_cycle;
  real queue_share;
  int unsigned live;
  longint unsigned live_cycle;
  real stripe_bytes;
  real slot_bound;
  real slot_gap;
  real window_bound;
  if (!$value$plusargs("write_units=%d", units)) begin
    units = 4;
  end
  if (!$value$plusargs("total_units=%d", total)) begin
    total = NumBlocks > 8 ? 1440 : 192;
  end
  commands = total / units;
  new_world(small_capacity());
  parity_conditions();
  chan_knobs.latency(20, 60, ThroughputProgramCycles, ThroughputProgramCycles);
  cfg.pad_idle = 16'hFFFF;
  bring_up();
  u_host.quiet = 1'b1;

  // Write at full rate
  $display("tb: %0d sequential writes of %0d units, program time %0d cycles", commands, units,
           ThroughputProgramCycles);
  for (int unsigned index = 0; index < commands; index++) begin
    u_host.write(index * units, units);
    if (index % 64 == 63) begin
      $display("tb: cycle %0d, %0d writes accepted, %0d completed", mdn_tb_pkg::cycle, index + 1,
               u_host.completed);
    end
  end
  last_accept = u_host.last_accept_cycle;
  drain(4_000_000);

  // Count completions from the first quarter of them to the last acceptance. While the host
  // still has writes to offer the write queue stays full, so it adds nothing to the count.
  foreach (model.commands[index]) begin
    if (model.commands[index].cmd.op == HOST_WRITE && model.commands[index].completed) begin
      done.push_back(model.commands[index].complete_cycle);
    end
  end
  done.sort();
  first = commands / 4;
  last = first;
  foreach (done[index]) begin
    if (done[index] <= last_accept) begin
      last = index;
    end
  end
  span = done[last] - done[first];
  if (done.size() != commands || span < 3 * ThroughputProgramCycles) begin
    report_error($sformatf("tb: %0d of %0d writes completed, over %0d cycles before the last acceptance at cycle %0d, less than three program times",
                           done.size(), commands, span, last_accept));
    return;
  end
  bytes_per_cycle = real'((last - first) * units * 4096) / real'(span);
  queue_share = real'(HostQueueCommands) / real'(last - first);

  // Data pages programmed at the channel ports in the same window
  pages = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == mdn_tb_chan_event::KIND_DATA && chan_events[index].done &&
        chan_events[index].done_cycle > done[first] && chan_events[index].done_cycle <= done[last]) begin
      pages++;
    end
  end
  port_bytes_per_cycle = real'(pages) * real'(SectorsPerPage * 4096) / real'(span);
  $display("tb: writes %0d to %0d completed from cycle %0d to %0d (last acceptance at %0d), %0.1f program times",
           first + 1, last + 1, done[first], done[last], last_accept,
           real'(span) / real'(ThroughputProgramCycles));
  $display("tb: %0.2f bytes per cycle at the completions, %0.2f GB/s; %0d data pages programmed meanwhile, %0.2f bytes per cycle",
           bytes_per_cycle, bytes_per_cycle * ClockHz / 1.0e9, pages, port_bytes_per_cycle);
  $display("tb: the %0d commands of the write queue are %0.1f %% of the counted ones",
           HostQueueCommands, 100.0 * queue_share);
  $display("MEASURE top_seq_write_%0dk_bytes_per_cycle=%0.2f", units * 4, bytes_per_cycle);
  $display("MEASURE top_seq_write_%0dk_gbps=%0.2f", units * 4, bytes_per_cycle * ClockHz / 1.0e9);
  $display("MEASURE top_seq_write_%0dk_port_bytes_per_cycle=%0.2f", units * 4,
           port_bytes_per_cycle);
  if (bytes_per_cycle < WriteBytesPerCycleTarget) begin
    report_error($sformatf("tb: sequential write %0.2f bytes per cycle, target %0.2f",
                           bytes_per_cycle, WriteBytesPerCycleTarget));
  end

  // Check the figure against the slot bound of the interface guide (Performance), allowing the
  // one idle gap of the stream that a window between two completions can leave out
  stripe_bytes = real'((GroupWidth - 1) * SectorsPerPage * 4096);
  slot_bound = real'(ParitySlotCount) * stripe_bytes /
      (stripe_bytes / real'(XorBytesPerCycle) + real'(ThroughputProgramCycles));
  slot_gap = real'(ThroughputProgramCycles) -
      real'(ParitySlotCount - 1) * stripe_bytes / real'(XorBytesPerCycle);
  window_bound = slot_bound * (real'(span) + slot_gap) / real'(span);
  $display("tb: slot bound %0.2f bytes per cycle, %0.2f over this window with a gap of %0.0f cycles",
           slot_bound, window_bound, slot_gap);
  $display("MEASURE top_seq_write_%0dk_slot_bound=%0.2f", units * 4, slot_bound);
  if (bytes_per_cycle > window_bound) begin
    report_error($sformatf("tb: sequential write %0.2f bytes per cycle over %0d cycles, above the slot bound of %0.2f (%0.2f with one gap)",
                           bytes_per_cycle, span, slot_bound, window_bound));
  end

  // Check the slot count against the stripes seen at the ports
  live = most_live_stripes(live_cycle);
  $display("tb: at most %0d stripes live at once (cycle %0d), %0d parity slots", live, live_cycle,
           ParitySlotCount);
  if (live > ParitySlotCount) begin
    report_error($sformatf("tb: %0d stripes live at cycle %0d, from a data program to the report of the parity program, with %0d parity slots",
                           live, live_cycle, ParitySlotCount));
  end

  // Read every unit back against the model
  $display("tb: reading back %0d units", commands * units);
  u_host.flush();
  drain();
  read_all(commands * units);
endtask

// Random 4 KiB reads at queue depth 256, each in its own L2P line so that
// every lookup misses, with a fixed NAND read time
task automatic test_random_read_iops();
  int unsigned reads;
  int unsigned first;
  longint unsigned lbas;
  longint unsigned span;
  bit line_used[int unsigned];
  real reads_per_second;
  lbas = NumBlocks > 8 ? (1 << 20) : 240;
  new_world(lbas);
  dram.l2p_base = cfg.l2p_base;
  dram.premapped = lbas;
  flash.premapped_from = NumBlocks / 2;
  model.premapped = lbas;
  dram_knobs.no_backpressure();
  dram_knobs.latency(120, 120, 4, 20);
  dram_knobs.max_reads = 256;
  buf_knobs.no_backpressure();
  chan_knobs.cmd_ready_pct = 100;
  chan_knobs.latency(ThroughputReadCycles, ThroughputReadCycles, 150, 400);
  bring_up();
  u_host.quiet = 1'b1;
  u_host.record_accepts = 1'b1;
  u_host.accept_cycles.delete();
  reads = NumBlocks > 8 ? 2000 : 400;
  $display("tb: %0d random reads, read time %0d cycles", reads, ThroughputReadCycles);
  for (int unsigned index = 0; index < reads; index++) begin
    int unsigned line;
    line = $urandom_range(lbas / 8 - 1);
    while (line_used.exists(line) && NumBlocks > 8) begin
      line = $urandom_range(lbas / 8 - 1);
    end
    line_used[line] = 1'b1;
    u_host.read(line * 8 + $urandom_range(7), 1);
  end
  drain(2_000_000);

  // Time intake once the queue depth is reached
  first = reads / 4;
  span = u_host.accept_cycles[reads-1] - u_host.accept_cycles[first];
  reads_per_second = real'(reads - 1 - first) * ClockHz / real'(span);
  $display("tb: %0d map lines fetched for %0d reads", u_dram.read_bursts, reads);
  $display("tb: %0d reads in %0d cycles, %0.1f cycles per read", reads - 1 - first, span,
           real'(span) / real'(reads - 1 - first));
  $display("MEASURE top_random_read_iops=%0.0f", reads_per_second);
  if (NumBlocks > 8 && u_dram.read_bursts < reads) begin
    report_error($sformatf("tb: %0d of %0d lookups missed the map cache", u_dram.read_bursts,
                           reads));
  end
  if (reads_per_second < ReadsPerSecondTarget) begin
    report_error($sformatf("tb: %0.0f random reads per second, target %0.0f", reads_per_second,
                           ReadsPerSecondTarget));
  end
endtask
