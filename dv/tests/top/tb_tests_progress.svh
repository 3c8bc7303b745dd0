// Parity programs behind slow dies, commands that make space, and a lost summary page, included
// in the bench module after every other test's processes

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Every unit the XOR port takes, with the stripe of its slot
typedef struct {
  longint unsigned cycle;
  slot_stripe_t    stripe;
  bit              pad;
} progress_take_t;

progress_take_t progress_takes[$];
bit progress_probe;

`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && progress_probe && u_dut.u_parity.xor_valid_i && u_dut.u_parity.xor_ready_o) begin
    progress_takes.push_back('{
        cycle: mdn_tb_pkg::cycle,
        stripe: u_dut.slot_stripe[u_dut.u_parity.xor_i.slot],
        pad: u_dut.u_parity.xor_i.pad
    });
  end
end
`endif

// Parity program of every stripe, timed as the interface guide (Performance, Buffer use) counts
// it: from the XOR port's take of the stripe's last unit to the program's issue at the channel
// port, less the cycles in which the parity die is busy with other commands. The buffer's read
// latency plus write-response latency stays within 128 cycles, and NAND programs much more
// slowly than the host writes, so programs queue at every die.
task automatic test_parity_prog_wait();
  longint unsigned since;
  longint unsigned worst;
  longint unsigned worst_raw;
  int unsigned measured;
  int unsigned padded;
  int unsigned misses;
  string worst_text;
  if (NumBlocks > 8) begin
    report_error("tb: parity_prog_wait runs in the proof build only");
    return;
  end
`ifdef MDN_GATES
  report_error("tb: parity_prog_wait probes the XOR port, which a netlist does not show");
  return;
`endif
  gc_world(128, 4, 4);
  buf_knobs.no_backpressure();
  buf_knobs.latency(8, 64, 4, 48);
  chan_knobs.cmd_ready_pct = 100;
  chan_knobs.latency(300, 1500, 2000, 6000);
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 96);
  drain(400_000);
  $display("tb: cycle %0d, LBAs 0 to 95 written", mdn_tb_pkg::cycle);

  // Random writes while GC relocates, then a flush
  progress_takes.delete();
  progress_probe = 1'b1;
  since = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < 80; index++) begin
    int unsigned count;
    count = $urandom_range(8, 1);
    ports_wait_below(24);
    u_host.write($urandom_range(96 - count), count);
    if (index % 20 == 19) begin
      $display("tb: cycle %0d, %0d random writes sent, %0d completed", mdn_tb_pkg::cycle,
               index + 1, u_host.completed);
    end
  end
  u_host.flush();
  drain(1_000_000);
  progress_probe = 1'b0;
  $display("tb: cycle %0d, 80 writes and the flush done, %0d victims picked, %0d XOR takes",
           mdn_tb_pkg::cycle, gc_model.picks.size(), progress_takes.size());

  // Pair each parity program with the last take of its stripe since the stripe's previous
  // parity program
  worst = 0;
  worst_raw = 0;
  measured = 0;
  padded = 0;
  misses = 0;
  worst_text = "none";
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    longint unsigned previous;
    longint unsigned take;
    longint unsigned busy;
    longint unsigned idle;
    bit has_pad;
    parity = chan_events[index];
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || parity.issue_cycle < since) begin
      continue;
    end

    // Previous parity program of the same stripe address
    previous = since;
    for (int other = index - 1; other >= 0; other--) begin
      if (chan_events[other].kind == mdn_tb_chan_event::KIND_PARITY &&
          chan_events[other].cmd.block == parity.cmd.block &&
          chan_events[other].cmd.page == parity.cmd.page &&
          chan_events[other].die / GroupWidth == parity.die / GroupWidth) begin
        previous = chan_events[other].issue_cycle;
        break;
      end
    end

    // Last unit of the stripe taken at the XOR port in between
    take = 0;
    has_pad = 1'b0;
    foreach (progress_takes[position]) begin
      progress_take_t entry;
      entry = progress_takes[position];
      if (entry.cycle < previous || entry.cycle >= parity.issue_cycle ||
          entry.stripe.sb != parity.cmd.block || entry.stripe.row != parity.cmd.page ||
          entry.stripe.group_base / GroupWidth != parity.die / GroupWidth) begin
        continue;
      end
      take = entry.cycle;
      has_pad |= entry.pad;
    end
    if (take == 0) begin
      continue;
    end
    measured++;
    if (has_pad) begin
      padded++;
    end
    busy = bench_check.busy_cycles(parity.die, take, parity.issue_cycle);
    idle = (parity.issue_cycle - take) - busy;
    if (parity.issue_cycle - take > worst_raw) begin
      worst_raw = parity.issue_cycle - take;
    end
    if (idle > ParityTarget) begin
      misses++;
      $display("tb: superblock %0d row %0d parity on die %0d%s: last unit taken at cycle %0d, program issued at %0d, die busy %0d cycles, %0d cycles",
               parity.cmd.block, parity.cmd.page, parity.die, has_pad ? " (padded)" : "", take,
               parity.issue_cycle, busy, idle);
    end
    if (idle > worst) begin
      worst = idle;
      worst_text = $sformatf("superblock %0d row %0d, parity die %0d, last unit taken at cycle %0d, program issued at %0d, die busy %0d cycles",
                             parity.cmd.block, parity.cmd.page, parity.die, take,
                             parity.issue_cycle, busy);
    end
  end
  $display("tb: %0d parity programs measured (%0d with pad units), %0d over %0d cycles, worst %0d (%0d with the die's busy time)",
           measured, padded, misses, ParityTarget, worst, worst_raw);
  $display("tb: worst stripe: %s", worst_text);
  $display("MEASURE top_parity_prog_wait_max=%0d", worst);
  if (measured == 0 || gc_model.picks.size() == 0) begin
    report_error("tb: no stripe measured or no victim picked, so the case is not reached");
  end
  if (worst > ParityTarget) begin
    report_error($sformatf("tb: %0d parity programs issued more than %0d cycles after their stripe's last unit, less the die's busy time, worst %0d (%s)",
                           misses, ParityTarget, worst, worst_text));
  end
  read_all(96);
endtask
