// Measured figures, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned ParityTarget = 1200;
localparam real ReadRateTarget = 8.0;

// 6 GB/s at 533 MHz is one 4 KiB unit every 364 cycles
localparam int unsigned CyclesPerUnitAtTarget = 364;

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
