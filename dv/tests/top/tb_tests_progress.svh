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

// Program failures injected on superblock 0 until its first erase: every parity program, and
// the first program of a summary page
bit progress_fail_armed;
int unsigned progress_parity_failed;
int unsigned progress_summary_failed;

task automatic progress_fail_block0();
  fork
    begin
      int unsigned seen;
      bit summary_done;
      seen = 0;
      summary_done = 1'b0;
      while (progress_fail_armed) begin
        while (seen < chan_events.size()) begin
          mdn_tb_chan_event entry;
          entry = chan_events[seen];
          seen++;
          if (entry.cmd.block != 0) begin
            continue;
          end
          if (entry.cmd.op == CH_ERASE) begin
            $display("tb: cycle %0d, first erase of superblock 0, program failures stop",
                     entry.issue_cycle);
            progress_fail_armed = 1'b0;
            break;
          end
          if (entry.kind == mdn_tb_chan_event::KIND_PARITY ||
              (entry.kind == mdn_tb_chan_event::KIND_SUMMARY && !summary_done)) begin
            flash.program_fail_at[mdn_tb_nand::key(entry.die, 0, entry.cmd.page)] = 1'b1;
            if (entry.kind == mdn_tb_chan_event::KIND_SUMMARY) begin
              summary_done = 1'b1;
              progress_summary_failed++;
            end else begin
              progress_parity_failed++;
            end
            $display("tb: cycle %0d, %s program of die %0d page %0d of superblock 0 will fail",
                     mdn_tb_pkg::cycle,
                     entry.kind == mdn_tb_chan_event::KIND_PARITY ? "parity" : "summary",
                     entry.die, entry.cmd.page);
          end
        end
        step();
      end
    end
  join_none
endtask

// Superblock 0 loses the parity of its stripes and the first program of its summary page.
// Every sector of it can still be read, so GC must relocate its valid data and erase it
// (interface guide, Garbage collection), and error 15 is not for it. The host keeps writing and
// overwriting until GC picks superblock 0, and its writes never wait for good.
task automatic test_summary_lost_parity();
  sb_entry_t entry;
  logic [31:0] free_count;
  longint unsigned start;
  int unsigned lba_count;
  int unsigned not_empty;
  int pick;
  bit ok;
  if (NumBlocks > 8) begin
    report_error("tb: summary_lost_parity runs in the proof build only");
    return;
  end
  lba_count = 128;
  gc_world(lba_count, 4, 4);
  cfg.fail_threshold = 8'd100;
  bench_check.ordered_units = 1'b0;
  bring_up();
  u_host.quiet = 1'b1;
  progress_parity_failed = 0;
  progress_summary_failed = 0;
  progress_fail_armed = 1'b1;
  progress_fail_block0();
  ports_watch_stall(300_000);

  // Writes of four units to LBAs 0 to 23, then a flush
  write_range(0, 24);
  u_host.flush();
  drain(400_000);
  u_fw.read_log();
  $display("tb: cycle %0d, LBAs 0 to 23 written and flushed, %0d parity and %0d summary programs of superblock 0 failed, %0d errors 9 and %0d errors 11",
           mdn_tb_pkg::cycle, progress_parity_failed, progress_summary_failed,
           u_fw.count_log(ERR_UNPROTECTED), u_fw.count_log(ERR_PARITY_FAIL));

  // More writes and overwrites until GC picks superblock 0
  start = mdn_tb_pkg::cycle;
  for (int unsigned round = 0; round < 8 && pick_of(0) < 0; round++) begin
    write_range(24, lba_count - 24);
    for (int unsigned index = 0; index < 24; index++) begin
      int unsigned lba;
      lba = $urandom_range(lba_count - 4);
      u_host.write(lba, 4);
    end
    u_fw.read_reg(RegFreeCount, free_count);
    $display("tb: cycle %0d, round %0d of writes sent, FREE_COUNT %0d, %0d victims picked",
             mdn_tb_pkg::cycle, round, free_count, gc_model.picks.size());
  end
  drain(600_000);
  if (progress_summary_failed == 0 || progress_parity_failed < 2) begin
    pair_not_reached($sformatf("%0d summary and %0d parity programs of superblock 0 failed",
                               progress_summary_failed, progress_parity_failed));
  end
  wait_pick(0, 0, 400_000, ok);
  if (ok) begin
    wait_erased(0, 0, 600_000, ok);
  end
  pick = pick_of(0);
  $display("tb: cycle %0d, superblock 0 %s", mdn_tb_pkg::cycle,
           pick < 0 ? "not picked" :
           ok ? $sformatf("picked at cycle %0d and erased at %0d", gc_model.picks[pick].cycle,
                          gc_model.picks[pick].erase_done_cycle) :
           $sformatf("picked at cycle %0d and not erased", gc_model.picks[pick].cycle));

  // Error 15 must not name superblock 0
  u_fw.read_log();
  not_empty = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].code == ERR_NOT_EMPTY &&
        u_fw.log_entries[index].info[11:0] == 12'd0) begin
      not_empty++;
    end
  end
  if (not_empty != 0) begin
    report_error($sformatf("tb: error 15 logged %0d times for superblock 0, whose every sector can be read",
                           not_empty));
  end

  // Every LBA against the model, then the table image
  read_all(lba_count);
  gc_checkpoint(lba_count);
  entry = bench_check.read_table_entry(0);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: table image: superblock 0 %s, erase count %0d, valid count %0d; FREE_COUNT %0d",
           entry.state.name(), entry.erase_count, entry.valid_count, free_count);
  if (entry.erase_count == 0 || entry.state == SB_RELOCATING) begin
    report_error($sformatf("tb: superblock 0 is %s with erase count %0d in the saved table, so it was never erased",
                           entry.state.name(), entry.erase_count));
  end
endtask
