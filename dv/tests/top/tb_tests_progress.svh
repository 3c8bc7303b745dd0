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
// port, less the cycles in which the parity die is busy with other commands. A pad unit of the
// final page counts as a unit here, so a padded stripe is timed from its pad. The buffer's read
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

  // Writes and overwrites of LBAs 24 to 63, each round drained, for about three superblocks
  // and on until GC picks superblock 0. GC must make space for them all along.
  for (int unsigned round = 0; round < 6 || (round < 12 && pick_of(0) < 0); round++) begin
    write_range(24, 40);
    drain(400_000);
    u_fw.read_reg(RegFreeCount, free_count);
    $display("tb: cycle %0d, round %0d of LBAs 24 to 63 written, FREE_COUNT %0d, %0d victims picked",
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
  read_all(64);
  gc_checkpoint(64);
  entry = bench_check.read_table_entry(0);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: table image: superblock 0 %s, erase count %0d, valid count %0d; FREE_COUNT %0d",
           entry.state.name(), entry.erase_count, entry.valid_count, free_count);
  if (entry.erase_count == 0 || entry.state == SB_RELOCATING) begin
    report_error($sformatf("tb: superblock 0 is %s with erase count %0d in the saved table, so it was never erased",
                           entry.state.name(), entry.erase_count));
  end
endtask

// Values of STATUS read back to back while a test polls it, each kept with the cycle of the
// first read that returned it
typedef struct {
  longint unsigned cycle;
  logic [31:0]     value;
} progress_status_t;

progress_status_t progress_status_reads[$];
bit progress_polling;

task automatic progress_poll_status();
  progress_polling = 1'b1;
  fork
    begin
      while (progress_polling) begin
        logic [31:0] value;
        u_fw.read_reg(RegStatus, value);
        if (progress_status_reads.size() == 0 || progress_status_reads[$].value != value) begin
          progress_status_reads.push_back('{cycle: mdn_tb_pkg::cycle, value: value});
        end
      end
    end
  join_none
endtask

// Whether STATUS showed GC_NO_SPACE with host writes waiting for credits or a superblock at a
// read within a window, or at the last read before it
function automatic bit progress_no_space_between(longint unsigned first, longint unsigned last);
  foreach (progress_status_reads[index]) begin
    progress_status_t entry;
    entry = progress_status_reads[index];
    if (entry.cycle > last) begin
      break;
    end
    if (entry.cycle < first && index + 1 < progress_status_reads.size() &&
        progress_status_reads[index+1].cycle <= first) begin
      continue;
    end
    if ((entry.value & StatusGcNoSpace) != 0 &&
        (entry.value & (StatusCreditWait | StatusSbWait)) != 0) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// End the test once the host ports stay silent for the given cycles while a command is
// outstanding or offered
task automatic progress_watch_hang(longint unsigned limit);
  fork
    forever begin
      step();
      if ((u_host.outstanding() != 0 || host_cmd_valid) &&
          mdn_tb_pkg::cycle - ports_last_move > limit) begin
        logic [31:0] status;
        logic [31:0] free_count;
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegFreeCount, free_count);
        report_error($sformatf(
                     "tb: hang, no command taken or completed at the host ports for %0d cycles (since cycle %0d), %0d commands outstanding, %0d waiting to be offered, STATUS %08h, FREE_COUNT %0d, %s",
                     limit, ports_last_move, u_host.outstanding(), u_host.requests.size(), status,
                     free_count,
                     host_cmd_valid ? $sformatf("%s of LBA %0d offered and not taken",
                                                host_cmd.op.name(), host_cmd.lba) :
                                      "no command offered"));
        finish_test();
      end
    end
  join_none
endtask

// Cycles within which a command refused for want of space completes
localparam longint unsigned ProgressRefuseCycles = 2000;

// Sequential writes run into STATUS.GC_NO_SPACE with ten writes waiting for credits in the
// write queue. Once no write has been taken for 30,000 cycles, or one is refused for want of
// space, the host offers nothing new beyond the command it already offers and queues trims
// of LBAs 0 to 199 behind it. The port must take that command, refusing it at once with status
// 6 when it finds no room in the write queue while GC_NO_SPACE is set and writes wait, and then
// the trims, so that GC makes space. Every queued write must complete ok, and each refused write
// is sent again until it completes ok.
task automatic test_port_no_space_trims();
  mdn_ref_cmd queued[$];
  mdn_ref_cmd trims[$];
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned start;
  longint unsigned stop_cycle;
  longint unsigned clear_cycle;
  int unsigned lba_end;
  int unsigned resent;
  int unsigned logged;
  logic [31:0] log_count;
  bit stop_writes;
  bit writer_done;
  bit trims_taken;
  bit dropped;
  if (NumBlocks > 8) begin
    report_error("tb: port_no_space_trims runs in the proof build only");
    return;
  end
  gc_world(600, 4, 4);
  cfg.pad_idle = 16'd60000;
  bring_up();
  u_host.quiet = 1'b1;
  model.no_space_allowed = 1'b1;
  progress_status_reads.delete();
  progress_poll_status();
  progress_watch_hang(300_000);

  // Sequential writes of four units, at most 16 outstanding
  lba_end = 0;
  stop_writes = 1'b0;
  writer_done = 1'b0;
  fork
    begin
      while (!stop_writes && lba_end + 4 <= 600) begin
        mdn_ref_cmd entry;
        ports_wait_below(16);
        if (stop_writes) begin
          break;
        end
        lba_end += 4;
        u_host.issue(HOST_WRITE, lba_end - 4, 4, entry);
        queued.push_back(entry);
      end
      writer_done = 1'b1;
    end
  join_none
  start = mdn_tb_pkg::cycle;
  while (!writer_done && !stop_writes) begin
    step();
    if (u_host.no_space_refusals.size() != 0 ||
        mdn_tb_pkg::cycle - u_host.last_accept_cycle > 30_000) begin
      stop_writes = 1'b1;
    end
  end
  stop_cycle = mdn_tb_pkg::cycle;
  u_fw.read_reg(RegStatus, status);
  u_fw.read_reg(RegFreeCount, free_count);
  $display("tb: cycle %0d, writes stop: last write taken at cycle %0d, %0d writes taken, LBAs up to %0d sent, %0d refused, %0d outstanding, STATUS %08h, FREE_COUNT %0d",
           stop_cycle, u_host.last_accept_cycle, queued.size(), lba_end - 1,
           u_host.no_space_refusals.size(), u_host.outstanding(), status, free_count);
  if (!progress_no_space_between(0, stop_cycle)) begin
    pair_not_reached("STATUS.GC_NO_SPACE was never set while the host wrote");
  end

  // Trims of LBAs 0 to 199 behind the command already offered
  trims_taken = 1'b0;
  fork
    begin
      for (int unsigned lba = 0; lba < 200; lba += 8) begin
        mdn_ref_cmd entry;
        u_host.issue(HOST_TRIM, lba, 8, entry);
        trims.push_back(entry);
      end
      trims_taken = 1'b1;
    end
  join_none
  while (!trims_taken || !writer_done) begin
    step();
  end
  $display("tb: cycle %0d, the 25 trims taken", mdn_tb_pkg::cycle);
  start = mdn_tb_pkg::cycle;
  while (mdn_tb_pkg::cycle - start < 600_000) begin
    bit done;
    done = 1'b1;
    foreach (trims[index]) begin
      done &= trims[index].completed;
    end
    if (done) begin
      break;
    end
    repeat (16) step();
  end
  foreach (trims[index]) begin
    if (!trims[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d has not completed",
                             trims[index].describe(), trims[index].accept_cycle));
    end
  end
  $display("tb: cycle %0d, every trim completed", mdn_tb_pkg::cycle);

  // Each refusal comes at once, while GC_NO_SPACE is set and writes wait
  foreach (u_host.no_space_refusals[index]) begin
    mdn_ref_cmd refused;
    refused = u_host.no_space_refusals[index];
    if (refused.complete_cycle - refused.accept_cycle > ProgressRefuseCycles) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, not at once",
                             refused.describe(), refused.accept_cycle, refused.complete_cycle));
    end
    if (!progress_no_space_between(refused.accept_cycle - 16, refused.complete_cycle + 64)) begin
      report_error($sformatf("tb: %s taken at cycle %0d was refused for want of space at cycle %0d, and STATUS did not show GC_NO_SPACE with writes waiting then",
                             refused.describe(), refused.accept_cycle, refused.complete_cycle));
    end
  end

  // STATUS.GC_NO_SPACE clears once the trims have made space
  start = mdn_tb_pkg::cycle;
  clear_cycle = 0;
  while (clear_cycle == 0 && mdn_tb_pkg::cycle - start < 400_000) begin
    u_fw.read_reg(RegStatus, status);
    if ((status & StatusGcNoSpace) == 0) begin
      clear_cycle = mdn_tb_pkg::cycle;
    end
    repeat (100) step();
  end
  u_fw.read_reg(RegFreeCount, free_count);
  if (clear_cycle == 0) begin
    report_error($sformatf("tb: STATUS.GC_NO_SPACE still set %0d cycles after the trims completed, FREE_COUNT %0d",
                           mdn_tb_pkg::cycle - start, free_count));
  end else begin
    $display("tb: cycle %0d, STATUS.GC_NO_SPACE clear, FREE_COUNT %0d, %0d victims picked",
             clear_cycle, free_count, gc_model.picks.size());
  end

  // Send the refused commands again, at most 16 outstanding, until none is refused
  resent = 0;
  for (int round = 0; round < 20 && resent < u_host.no_space_refusals.size(); round++) begin
    int unsigned first;
    int unsigned last;
    first = resent;
    last = u_host.no_space_refusals.size();
    for (int unsigned index = first; index < last; index++) begin
      mdn_ref_cmd refused;
      refused = u_host.no_space_refusals[index];
      ports_wait_below(16);
      if (refused.cmd.op == HOST_WRITE) begin
        u_host.write(refused.cmd.lba, refused.cmd.count);
      end else begin
        u_host.flush();
      end
    end
    resent = last;
    drain(600_000);
    $display("tb: cycle %0d, round %0d: %0d refused commands sent again, %0d refused again",
             mdn_tb_pkg::cycle, round, last - first, u_host.no_space_refusals.size() - last);
    if (u_host.no_space_refusals.size() != last) begin
      repeat (20_000) step();
    end
  end
  if (resent != u_host.no_space_refusals.size()) begin
    report_error($sformatf("tb: %0d commands still refused for want of space after 20 rounds of sending them again",
                           u_host.no_space_refusals.size() - resent));
  end
  foreach (queued[index]) begin
    if (!queued[index].completed) begin
      report_error($sformatf("tb: %s taken at cycle %0d has not completed",
                             queued[index].describe(), queued[index].accept_cycle));
    end
  end
  progress_polling = 1'b0;

  // Each refusal is logged with its command, as the other refusals are, unless the log was full
  u_fw.read_log();
  u_fw.read_reg(RegErrLogCount, log_count);
  logged = 0;
  dropped = log_count[31:16] != 0;
  foreach (u_fw.log_entries[position]) begin
    dropped |= u_fw.log_entries[position].info[31];
  end
  foreach (u_host.no_space_refusals[index]) begin
    mdn_ref_cmd refused;
    bit found;
    refused = u_host.no_space_refusals[index];
    found = 1'b0;
    foreach (u_fw.log_entries[position]) begin
      logic [31:0] info;
      info = u_fw.log_entries[position].info;
      if (info[26:24] == refused.cmd.op && info[23:16] == refused.cmd.tag &&
          info[15:0] == refused.cmd.count) begin
        found = 1'b1;
      end
    end
    logged += found;
  end
  $display("tb: %0d commands refused for want of space, %0d of them found in the error log (%0d entries dropped), %0d sent again",
           u_host.no_space_refusals.size(), logged, log_count[31:16], resent);
  if (logged == 0 && u_host.no_space_refusals.size() != 0 ||
      logged != u_host.no_space_refusals.size() && !dropped) begin
    report_error($sformatf("tb: %0d of %0d refusals for want of space are not in the error log",
                           u_host.no_space_refusals.size() - logged,
                           u_host.no_space_refusals.size()));
  end

  // Every LBA against the model
  model.no_space_allowed = 1'b0;
  read_all(lba_end > 300 ? lba_end : 300);
  gc_checkpoint(lba_end > 300 ? lba_end : 300);
endtask
