// Tests of the design-review findings, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned CompletionSlack = 256;

// Program latency of the page holding an LBA, from the channel port
function automatic longint unsigned program_time_of(int unsigned lba);
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  if (model.expect_lba(lba, seed) != 1 || flash.find_seed(seed, where) == 0) begin
    return 0;
  end
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].die == where.die &&
          chan_events[index].cmd.block == where.block &&
          chan_events[index].cmd.page == where.page && chan_events[index].done) begin
      return chan_events[index].done_cycle - chan_events[index].issue_cycle;
    end
  end
  return 0;
endfunction

// A lone write at queue depth 1 completes within PAD_IDLE plus its program
task automatic test_tr_lone_write();
  new_world(small_capacity());
  cfg.pad_idle = 16'd600;
  bring_up();
  for (int unsigned round = 0; round < 5; round++) begin
    mdn_ref_cmd entry;
    longint unsigned took;
    longint unsigned bound;
    u_host.issue(HOST_WRITE, 40 + round * 3, 1, entry);
    drain(20_000);
    took  = entry.complete_cycle - entry.accept_cycle;
    bound = cfg.pad_idle + program_time_of(40 + round * 3) + CompletionSlack;
    $display("tb: lone write %0d completed in %0d cycles, bound %0d", round, took, bound);
    if (!entry.completed || took > bound) begin
      report_error($sformatf(
                   "tb: lone write took %0d cycles, PAD_IDLE %0d plus its program allow %0d",
                   took,
                   cfg.pad_idle,
                   bound
                   ));
    end
  end
  read_all(64);
  checkpoint(cfg.capacity);
endtask

// A write followed by more trims than the window holds, some of them on
// the write's own LBA
task automatic test_tr_trims_behind_write();
  mdn_ref_cmd entry;
  longint unsigned bound;
  new_world(small_capacity());
  cfg.pad_idle = 16'd800;
  bring_up();
  u_host.issue(HOST_WRITE, 3, 1, entry);
  for (int unsigned index = 0; index < WindowDepth + 16; index++) begin
    u_host.trim(100 + index, 1);
  end
  u_host.trim(3, 1);
  u_host.write(4, 1);
  u_host.read(3, 2);
  drain(40_000);
  bound = cfg.pad_idle + chan_knobs.program_latency_max + 2 * CompletionSlack;
  if (!entry.completed || entry.complete_cycle - entry.accept_cycle > bound) begin
    report_error($sformatf(
                 "tb: the write ahead of the trims took %0d cycles, bound %0d",
                 entry.complete_cycle - entry.accept_cycle,
                 bound
                 ));
  end
  read_all(160);
  checkpoint(cfg.capacity);
endtask

// A read with one unit forwarded to a pending write and one slow NAND unit;
// the write must not complete before the read
task automatic test_tr_fwd_handle();
  logic [63:0] seed;
  mdn_tb_nand::location_t where;
  int unsigned forwarded_before;
  new_world(small_capacity());
  bring_up();
  u_host.write(0, 4);
  u_host.flush();
  drain();
  void'(model.expect_lba(3, seed));
  void'(flash.find_seed(seed, where));
  chan_knobs.die_read_latency[where.die] = 4000;
  chan_knobs.latency(20, 60, 100, 200);
  forwarded_before = u_host.loc_count[LOC_WRITE];
  u_host.write(4, 4);
  u_host.read(3, 2);
  drain(40_000);
  if (u_host.loc_count[LOC_WRITE] == forwarded_before) begin
    report_error("tb: the read of lba 4 was not forwarded to the pending write");
  end
  chan_knobs.die_read_latency.delete();
  read_all(8);
  checkpoint(cfg.capacity);
endtask

// Two consecutive program failures on one die, with more pages queued on it
task automatic test_tr_two_fails();
  int unsigned die;
  logic [31:0] value;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 400, 600);
  bring_up();
  die = data_die_of_first_superblock(0);
  flash.program_fails_on_die[die] = 2;
  $display("tb: the next two programs on die %0d will fail", die);
  for (int unsigned lba = 0; lba < 96; lba += 4) begin
    u_host.write(lba, 4);
  end
  u_host.flush();
  drain(100_000);
  if (flash.program_failures != 2) begin
    report_error($sformatf(
                 "tb: %0d program failures, expected the two injected", flash.program_failures));
  end
  read_die_status(die, value);
  $display("tb: DIE_STATUS of die %0d is %08h", die, value);
  if (value & DieStatusFailed) begin
    report_error("tb: two failures declared the die failed below the threshold");
  end
  read_all(96);
  checkpoint(cfg.capacity);
endtask

// The program pool full of slow data programs must not hold back parity.
// Writes come at the required rate, so the XOR keeps up, while data
// programs take so long that the pool fills; parity programs are quick, so
// the slots do not run out first.
task automatic test_tr_pool_full();
  int unsigned pages;
  new_world(small_capacity());
  parity_conditions();
  chan_knobs.latency(20, 60, 90_000, 100_000);
  chan_knobs.parity_program_latency = 300;
  cfg.pad_idle = 16'hFFFF;
  bring_up();
  u_host.quiet = 1'b1;
  pages = NumBlocks > 8 ? 100 : 24;
  for (int unsigned page = 0; page < pages; page++) begin
    u_host.write(page * 4, 4);
    repeat (4 * CyclesPerUnitAtTarget) step();
  end
  $display("tb: %0d programs outstanding at most on a channel", max_outstanding_programs());
  drain(400_000);
  checkpoint(cfg.capacity);
  bench_check.measure_parity();
  report_parity_worst("with the program pool full");
endtask

function automatic int unsigned max_outstanding_programs();
  int unsigned most;
  int unsigned open;
  longint unsigned ends[$];
  most = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op != CH_PROGRAM) begin
      continue;
    end
    ends.push_back(chan_events[index].done_cycle);
    open = 0;
    foreach (ends[slot]) begin
      if (ends[slot] > chan_events[index].issue_cycle) begin
        open++;
      end
    end
    if (open > most) begin
      most = open;
    end
  end
  return most;
endfunction

function automatic void report_parity_worst(string what);
  longint unsigned worst;
  worst = 0;
  foreach (bench_check.parity_samples[index]) begin
    mdn_tb_checker::parity_sample_t sample;
    sample = bench_check.parity_samples[index];
    $display(
        "tb: parity of superblock %0d row %0d on die %0d: %0d cycles, %0d with the die idle%s",
        sample.sb, sample.row, sample.die, sample.issue_cycle - sample.start_cycle,
        sample.idle_cycles,
        sample.padded ? (sample.flushed ? " (from the flush)" : " (padded, not counted)") : "");
    if (!(bench_check.parity_samples[index].padded && !bench_check.parity_samples[index].flushed) &&
          bench_check.parity_samples[index].idle_cycles > worst) begin
      worst = bench_check.parity_samples[index].idle_cycles;
    end
  end
  $display("tb: worst parity latency %s: %0d cycles with the die idle, over %0d programs", what,
           worst, bench_check.parity_samples.size());
  if (worst > ParityTarget) begin
    report_error($sformatf(
                 "tb: parity program latency %0d cycles %s, target %0d", worst, what, ParityTarget
                 ));
  end
endfunction

// Sequential write throughput against the bound the parity slots set
task automatic test_tr_slot_bound();
  longint unsigned program_times[2];

  // Program times long enough that the slots, not the XOR datapath at one
  // unit per 256 cycles, set the rate
  program_times[0] = NumBlocks > 8 ? 80_000 : 20_000;
  program_times[1] = NumBlocks > 8 ? 160_000 : 40_000;
  foreach (program_times[pass]) begin
    int unsigned unit_count;
    int unsigned stripe_units;
    longint unsigned start;
    real measured;
    real bound;
    new_world(small_capacity());
    parity_conditions();
    chan_knobs.latency(20, 60, program_times[pass], program_times[pass]);
    cfg.pad_idle = 16'hFFFF;
    bring_up();
    u_host.quiet = 1'b1;
    stripe_units = (GroupWidth - 1) * SectorsPerPage;
    unit_count = 12 * stripe_units;
    u_host.record_accepts = 1'b1;
    u_host.accept_cycles.delete();
    for (int unsigned lba = 0; lba < unit_count; lba += 4) begin
      u_host.write(lba, 4);
    end
    drain(1_000_000);

    // Rate at which intake goes on once the first four stripes hold the
    // slots, from the first unit of stripe 4 to the last unit of stripe 11
    start = u_host.accept_cycles[4*stripe_units/4];
    measured = real'(8 * stripe_units - 4) / real'(u_host.accept_cycles[unit_count/4-1] - start);
    bound = real'((NumSlots - 1) * stripe_units) / real'(program_times[pass]);
    $display("MEASURE top_seq_write_units_per_kcycle_prog%0d=%0.3f", program_times[pass],
             measured * 1000.0);
    $display("tb: sequential write at program time %0d: %0.5f units per cycle, slot bound %0.5f",
             program_times[pass], measured, bound);
    if (measured > bound * 1.02) begin
      report_error($sformatf("tb: write rate %0.3f passes the slot bound %0.3f", measured, bound));
    end
  end
endtask
