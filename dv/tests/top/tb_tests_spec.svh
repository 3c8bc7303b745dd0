// Tests of the scheduling, write-queue and XOR-port rules, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Cycles after which a waiting write or read counts as held at the port
localparam int unsigned SpecPortHold = 3000;

// Bench bound for a read answered from a waiting write. The interface guide
// says the read completes at once; a NAND read alone takes longer than this.
localparam int unsigned SpecForwardBound = 200;

// Parity-port reads of the start of each handle, and write responses into
// the parity handles, by handle
longint unsigned spec_unit_reads[int unsigned][$];
longint unsigned spec_parity_done[int unsigned][$];
logic [AxiAddrW-1:0] spec_buf_aw[int unsigned][$];

// First cycle at which each final page of a stream is offered at the parity
// unit's XOR port, taken or not
longint unsigned spec_final_offers[2][$];
bit spec_final_waiting;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    spec_buf_aw.delete();
    spec_final_waiting = 1'b0;
  end else begin
    int unsigned handle;
`ifndef MDN_GATES
    // Probe the XOR port here, since a process of its own would move the bench's random seeds
    if (u_dut.u_parity.xor_valid_i && u_dut.u_parity.xor_i.final_member &&
        u_dut.u_parity.xor_i.sector == '0) begin
      if (!spec_final_waiting) begin
        spec_final_offers[u_dut.u_parity.xor_i.stream].push_back(mdn_tb_pkg::cycle);
      end
      spec_final_waiting = !u_dut.u_parity.xor_ready_o;
    end
`endif
    if (buf_arvalid && buf_arready && buf_arid[AxiIdW-1-:AxiPortW] == BUF_PORT_PARITY &&
        buf_araddr >= cfg.buffer_base && ((buf_araddr - cfg.buffer_base) & 40'hFFF) == 0) begin
      handle = int'((buf_araddr - cfg.buffer_base) >> 12);
      spec_unit_reads[handle].push_back(mdn_tb_pkg::cycle);
    end
    if (buf_awvalid && buf_awready) begin
      spec_buf_aw[int'(buf_awid)].push_back(buf_awaddr);
    end
    if (buf_bvalid && buf_bready && spec_buf_aw.exists(int'(buf_bid)) &&
        spec_buf_aw[int'(buf_bid)].size() != 0) begin
      logic [AxiAddrW-1:0] addr;
      addr = spec_buf_aw[int'(buf_bid)].pop_front();
      if (addr >= cfg.buffer_base + 40'(cfg.parity_handle_base) * 4096 &&
          addr < cfg.buffer_base + 40'(cfg.parity_handle_base + 20) * 4096) begin
        handle = int'((addr - cfg.buffer_base) >> 12);
        spec_parity_done[handle].push_back(mdn_tb_pkg::cycle);
      end
    end
  end
end

// Latest parity-unit read of a handle before a cycle, or 0
function automatic longint unsigned spec_latest_read(int unsigned handle, longint unsigned limit);
  longint unsigned found;
  found = 0;
  if (spec_unit_reads.exists(handle)) begin
    for (int index = 0; index < spec_unit_reads[handle].size(); index++) begin
      if (spec_unit_reads[handle][index] < limit && spec_unit_reads[handle][index] > found) begin
        found = spec_unit_reads[handle][index];
      end
    end
  end
  return found;
endfunction

// Latest write response into a parity handle before a cycle, or 0
function automatic longint unsigned spec_latest_done(int unsigned handle, longint unsigned limit);
  longint unsigned found;
  found = 0;
  if (spec_parity_done.exists(handle)) begin
    for (int index = 0; index < spec_parity_done[handle].size(); index++) begin
      if (spec_parity_done[handle][index] < limit && spec_parity_done[handle][index] > found) begin
        found = spec_parity_done[handle][index];
      end
    end
  end
  return found;
endfunction

// Latest NAND read before a cycle that filled a handle, or 0
function automatic longint unsigned spec_fill_before(int unsigned handle, longint unsigned limit);
  longint unsigned found;
  found = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op != CH_READ || !chan_events[index].done ||
        chan_events[index].done_cycle >= limit) begin
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (chan_events[index].cmd.sector_mask[sector] && chan_events[index].cmd.handle[sector] == handle &&
          chan_events[index].done_cycle > found) begin
        found = chan_events[index].done_cycle;
      end
    end
  end
  return found;
endfunction

// First parity-unit read of a handle after one cycle and before another, or 0
function automatic longint unsigned spec_first_unit_read(int unsigned handle,
                                                         longint unsigned after,
                                                         longint unsigned limit);
  if (!spec_unit_reads.exists(handle)) begin
    return 0;
  end
  for (int index = 0; index < spec_unit_reads[handle].size(); index++) begin
    if (spec_unit_reads[handle][index] > after && spec_unit_reads[handle][index] < limit) begin
      return spec_unit_reads[handle][index];
    end
  end
  return 0;
endfunction

// Error-log entries of one source and code with a page address in the info word
function automatic int unsigned spec_logged_at(logic [3:0] source, logic [4:0] code,
                                               page_addr_t where);
  int unsigned found;
  found = 0;
  foreach (u_fw.log_entries[index]) begin
    if (u_fw.log_entries[index].src == source && u_fw.log_entries[index].code == code &&
        u_fw.log_entries[index].info == 32'(where)) begin
      found++;
    end
  end
  return found;
endfunction

function automatic page_addr_t spec_page(int unsigned die, int unsigned block, int unsigned page);
  page_addr_t where;
  where.die = DieW'(die);
  where.block = BlockW'(block);
  where.page = PageW'(page);
  return where;
endfunction

// A program issued since a cycle that carries any unit of a failed page
function automatic mdn_tb_chan_event spec_program_with(mdn_tb_nand_page failed,
                                                      longint unsigned since);
  foreach (chan_events[index]) begin
    mdn_tb_chan_event event_entry;
    event_entry = chan_events[index];
    if (event_entry.cmd.op != CH_PROGRAM || event_entry.issue_cycle <= since) begin
      continue;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data unit;
      unit = buffer.get_unit(event_entry.cmd.handle[sector]);
      for (int unsigned other = 0; other < SectorsPerPage; other++) begin
        if (unit != null && unit.is_pattern && failed.sector[other] != null &&
            failed.sector[other].is_pattern && unit.seed == failed.sector[other].seed &&
            event_entry.cmd.handle[sector] != cfg.pad_handle) begin
          return event_entry;
        end
      end
    end
  end
  return null;
endfunction

// The last data page of a stripe fails to program, its rewrite fails too, and
// the stripe's parity page fails. The default build keeps enough dies for the
// exclusions that the three failures leave.
task automatic test_sp_fail_last_rewrite();
  mdn_ref_layout layout;
  int unsigned last_die;
  int unsigned parity_die;
  mdn_tb_chan_event first_fail;
  mdn_tb_chan_event rewrite;
  mdn_tb_chan_event second_rewrite;
  mdn_tb_nand_page failed_page;
  page_addr_t failed[3];
  bit watch_done;
  new_world(small_capacity());
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 200, 400);
  bring_up();
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  last_die = layout.data_dies[GroupWidth-2];
  parity_die = layout.parity_of_group[0];
  flash.program_fail_at[mdn_tb_nand::key(last_die, 0, 0)] = 1'b1;
  flash.program_fail_at[mdn_tb_nand::key(parity_die, 0, 0)] = 1'b1;
  failed[0] = spec_page(last_die, 0, 0);
  failed[2] = spec_page(parity_die, 0, 0);
  $display("tb: die %0d page 0, the last data page of stripe 0, and its parity on die %0d will fail",
           last_die, parity_die);

  // Fail the first rewrite of the failed page as soon as it is issued
  watch_done = 1'b0;
  rewrite = null;
  second_rewrite = null;
  fork
    begin
      while (!watch_done) begin
        step();
        if (first_fail == null) begin
          foreach (chan_events[index]) begin
            if (chan_events[index].die == last_die && chan_events[index].cmd.op == CH_PROGRAM &&
                chan_events[index].cmd.block == 0 && chan_events[index].cmd.page == 0 &&
                chan_events[index].done) begin
              first_fail = chan_events[index];
            end
          end
          if (first_fail != null) begin
            failed_page = flash.get_page(last_die, 0, 0);
            $display("tb: cycle %0d, the program of die %0d page 0 reported status %0d",
                     mdn_tb_pkg::cycle, last_die, first_fail.status);
          end
        end else if (rewrite == null) begin
          rewrite = spec_program_with(failed_page, first_fail.issue_cycle);
          if (rewrite != null) begin
            flash.program_fail_at[mdn_tb_nand::key(rewrite.die, rewrite.cmd.block,
                                                   rewrite.cmd.page)] = 1'b1;
            failed[1] = spec_page(rewrite.die, rewrite.cmd.block, rewrite.cmd.page);
            $display("tb: the rewrite goes to die %0d block %0d page %0d at cycle %0d and will fail",
                     rewrite.die, rewrite.cmd.block, rewrite.cmd.page, rewrite.issue_cycle);
          end
        end else if (second_rewrite == null) begin
          second_rewrite = spec_program_with(failed_page, rewrite.issue_cycle);
          if (second_rewrite != null) begin
            $display("tb: the second rewrite goes to die %0d block %0d page %0d at cycle %0d",
                     second_rewrite.die, second_rewrite.cmd.block, second_rewrite.cmd.page,
                     second_rewrite.issue_cycle);
          end
        end
      end
    end
    begin
      for (int unsigned lba = 0; lba < 64; lba += 4) begin
        u_host.write(lba, 4);
        u_host.read(lba >= 8 ? lba - 8 : lba, 4);
      end
      u_host.flush();
      drain(200_000);
      watch_done = 1'b1;
    end
  join

  // Every read against the model, also of the rewritten units
  read_all(64);
  if (first_fail == null || rewrite == null || second_rewrite == null) begin
    pair_not_reached("the failed page was not rewritten twice");
  end
  if (flash.program_failures != 3) begin
    report_error($sformatf("tb: %0d program failures, expected the three injected",
                           flash.program_failures));
  end

  // Each failure once from the scheduler and once from the allocator
  u_fw.read_log();
  for (int unsigned index = 0; index < 3; index++) begin
    int unsigned from_sched;
    int unsigned from_alloc;
    if (index == 1 && rewrite == null) begin
      continue;
    end
    from_sched = spec_logged_at(ERR_SRC_SCHED, ERR_PROG_FAIL, failed[index]) +
        spec_logged_at(ERR_SRC_SCHED, ERR_PARITY_FAIL, failed[index]);
    from_alloc = spec_logged_at(ERR_SRC_ALLOC, index == 2 ? ERR_PARITY_FAIL : ERR_PROG_FAIL,
                                failed[index]);
    $display("tb: failure at die %0d block %0d page %0d logged %0d times by the scheduler, %0d by the allocator",
             failed[index].die, failed[index].block, failed[index].page, from_sched, from_alloc);
    if (from_sched != 1 || from_alloc != 1) begin
      report_error($sformatf(
                   "tb: failure at die %0d block %0d page %0d logged %0d times by the scheduler and %0d by the allocator, expected once each",
                   failed[index].die, failed[index].block, failed[index].page, from_sched,
                   from_alloc));
    end
  end
  if (count_log_from(ERR_SRC_ALLOC, ERR_UNPROTECTED) != 0) begin
    report_error("tb: a stripe was logged unprotected, although no slot was held before");
  end
  u_host.write(100, 12);
  u_host.flush();
  drain();
  read_all(112);
  checkpoint(cfg.capacity);
endtask

// A rebuild held at a free count of 2 in a drive whose closed superblocks are
// all full. Firmware takes the GC_NO_SPACE interrupt and trims one
// superblock's worth of LBAs at each one, and the rebuild then finishes.
task automatic test_sp_gc_no_space_trim();
  int unsigned per_sb;
  int unsigned lba_count;
  int unsigned die;
  int unsigned interrupts;
  int unsigned trimmed;
  logic [31:0] value;
  logic [31:0] causes;
  logic [31:0] checkpoint_value;
  logic [31:0] progress;
  longint unsigned start;
  bit done;
  per_sb = units_per_superblock();
  lba_count = 6 * per_sb;
  rebuild_world(lba_count);
  bring_up();
  u_host.quiet = 1'b1;
  u_fw.write_reg(RegIntEnable, IntGcNoSpace);

  // Fill six superblocks, which leaves the two kept for GC
  $display("tb: filling %0d LBAs, six superblocks of %0d units", lba_count, per_sb);
  write_lbas(0, lba_count);
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  u_fw.read_reg(RegFreeCount, value);
  $display("tb: cycle %0d, free count %0d", mdn_tb_pkg::cycle, value);
  if (value > 2) begin
    pair_not_reached($sformatf("the free count is %0d, above 2", value));
  end
  if (irq !== 1'b0) begin
    report_error("tb: the interrupt is high before any cause was enabled");
  end

  // Fail a data die, then answer every GC_NO_SPACE interrupt with trims
  die = data_die_of_first_superblock(1);
  declare_failed(die);
  predict_reads(lba_count, 1'b0);
  interrupts = 0;
  trimmed = 0;
  done = 1'b0;
  start = mdn_tb_pkg::cycle;
  while (!done && mdn_tb_pkg::cycle - start < rebuild_limit()) begin
    if (irq === 1'b1) begin
      interrupts++;
      u_fw.read_reg(RegIntStatus, causes);
      u_fw.read_reg(RegStatus, value);
      $display("tb: cycle %0d, interrupt %0d: INT_STATUS %08h, STATUS %08h", mdn_tb_pkg::cycle,
               interrupts, causes, value);
      if ((causes & IntGcNoSpace) == 0) begin
        report_error($sformatf("tb: interrupt with INT_STATUS %08h and only GC_NO_SPACE enabled",
                               causes));
      end

      // Before the first trim nothing can give space, so the status bit must still be set
      if (trimmed == 0 && (value & StatusGcNoSpace) == 0) begin
        report_error($sformatf("tb: GC_NO_SPACE interrupt but STATUS %08h", value));
      end
      if (trimmed + per_sb <= lba_count / 2) begin
        $display("tb: trimming LBAs %0d to %0d", trimmed, trimmed + per_sb - 1);
        for (int unsigned lba = trimmed; lba < trimmed + per_sb; lba += 4) begin
          rebuild_issue(HOST_TRIM, lba, 4);
        end
        trimmed += per_sb;
      end
      u_fw.write_reg(RegIntStatus, IntGcNoSpace);
      predict_reads(lba_count, 1'b0);
    end
    read_rebuild(value, checkpoint_value, progress);
    if (value[31:24] >= 1 && !value[0]) begin
      done = 1'b1;
      $display("tb: cycle %0d, rebuild done, status %08h", mdn_tb_pkg::cycle, value);
    end else begin
      repeat (64) step();
    end
  end
  if (!done) begin
    report_error($sformatf(
                 "tb: rebuild not done after %0d cycles: status %08h, checkpoint %0d, walk %0d, %0d LBAs trimmed",
                 rebuild_limit(), value, checkpoint_value, progress, trimmed));
  end
  $display("tb: %0d GC_NO_SPACE interrupts, %0d LBAs trimmed", interrupts, trimmed);
  if (interrupts == 0) begin
    pair_not_reached("the rebuild was never held for space");
  end
  drain();
  predict_reads(lba_count, 1'b0);
  report_completion_bound("top_sp_gc_no_space_trim");
  rebuild_final_check(lba_count, done);
endtask

// Reads, parity programs and other programs on one die. A parity program
// goes after at most one read that was dispatched while it waited, and any
// other program or erase after at most READ_BURST reads and parity programs
// since the die's last program or erase that is not parity. A program only
// counts as waiting from a margin after the bench can see that it exists:
// for parity, the write responses of its parity handles, and for a GC data
// page, the parity unit's read of each of its units. A parity program is
// taken by its die only while one of the die's two records is free. If it
// finds both in use, it takes the one freed by the die's next program
// completion, so it counts as waiting only from a margin after that
// completion. SpecRecordSlack covers a completion shortly before the margin
// ends that the scheduler has not yet processed.
localparam int unsigned SpecQueueMargin = 300;
localparam int unsigned SpecRecordSlack = 64;

// First completion of another program on a die inside a window, or 0
function automatic longint unsigned spec_first_program_done(int unsigned event_index,
                                                            longint unsigned after);
  longint unsigned found;
  mdn_tb_chan_event current;
  current = chan_events[event_index];
  found = 0;
  for (int other = event_index - 1; other >= 0; other--) begin
    mdn_tb_chan_event earlier;
    earlier = chan_events[other];
    if (earlier.die != current.die || earlier.cmd.op != CH_PROGRAM || !earlier.done) begin
      continue;
    end
    if (earlier.done_cycle > after && earlier.done_cycle < current.issue_cycle &&
        (found == 0 || earlier.done_cycle < found)) begin
      found = earlier.done_cycle;
    end
  end
  return found;
endfunction

function automatic bit spec_is_plain_write(mdn_tb_chan_event event_entry);
  return event_entry.cmd.op == CH_ERASE ||
      (event_entry.cmd.op == CH_PROGRAM && event_entry.kind != mdn_tb_chan_event::KIND_PARITY);
endfunction

task automatic spec_check_die_priority(longint unsigned since, int unsigned target_die,
                                       output int unsigned gc_checked,
                                       output int unsigned parity_checked,
                                       output int unsigned worst_gc);
  gc_checked = 0;
  parity_checked = 0;
  worst_gc = 0;
  foreach (chan_events[index]) begin
    mdn_tb_chan_event current;
    longint unsigned queued;
    longint unsigned last_plain;
    int unsigned reads;
    int unsigned others;
    current = chan_events[index];
    if (current.issue_cycle < since || current.cmd.op == CH_READ) begin
      continue;
    end

    // Earliest cycle at which the program surely waited
    queued = 0;
    if (current.kind == mdn_tb_chan_event::KIND_PARITY) begin
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned done_at;
        done_at = spec_latest_done(current.cmd.handle[sector], current.issue_cycle);
        if (done_at > queued) begin
          queued = done_at;
        end
      end
    end else if (current.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned read_at;
        if (current.cmd.handle[sector] == cfg.pad_handle) begin
          continue;
        end
        read_at = spec_first_unit_read(current.cmd.handle[sector],
                                       spec_fill_before(current.cmd.handle[sector],
                                                        current.issue_cycle),
                                       current.issue_cycle);
        if (read_at == 0) begin
          queued = current.issue_cycle;
        end else if (read_at > queued) begin
          queued = read_at;
        end
      end
    end else begin
      continue;
    end
    if (queued == 0 || queued + SpecQueueMargin >= current.issue_cycle) begin
      continue;
    end
    queued += SpecQueueMargin;

    // Wait for a record while two programs of the die are pending
    if (current.kind == mdn_tb_chan_event::KIND_PARITY) begin
      longint unsigned freed;
      freed = spec_first_program_done(index, queued - SpecRecordSlack);
      if (freed != 0 && freed + SpecQueueMargin > queued) begin
        queued = freed + SpecQueueMargin;
      end
      if (queued >= current.issue_cycle) begin
        continue;
      end
    end

    // Dispatches on the die while it waited
    last_plain = 0;
    reads = 0;
    others = 0;
    for (int other = index - 1; other >= 0; other--) begin
      mdn_tb_chan_event earlier;
      earlier = chan_events[other];
      if (earlier.die != current.die) begin
        continue;
      end
      if (earlier.issue_cycle <= queued) begin
        break;
      end
      if (current.kind != mdn_tb_chan_event::KIND_PARITY && spec_is_plain_write(earlier)) begin
        break;
      end
      if (earlier.cmd.op == CH_READ) begin
        reads++;
      end else if (earlier.kind == mdn_tb_chan_event::KIND_PARITY) begin
        others++;
      end
    end
    if (current.kind == mdn_tb_chan_event::KIND_PARITY) begin
      parity_checked++;
      if (reads > 1) begin
        report_error($sformatf(
                     "tb: %0d reads went ahead of a parity program waiting since cycle %0d: %s",
                     reads, queued, current.describe()));
      end
    end else begin
      gc_checked++;
      if (current.die == target_die && reads + others > worst_gc) begin
        worst_gc = reads + others;
      end
      if (reads + others > cfg.read_burst) begin
        report_error($sformatf(
                     "tb: %0d reads and %0d parity programs went ahead of a GC program waiting since cycle %0d, READ_BURST %0d: %s",
                     reads, others, queued, cfg.read_burst, current.describe()));
      end
    end
  end
endtask

// A die that is parity in the host stream's superblock and data in the GC
// stream's, with reads and parity programs always queued on it
task automatic test_sp_parity_priority();
  int unsigned by_die[int unsigned][$];
  int unsigned target_die;
  int unsigned gc_checked;
  int unsigned parity_checked;
  int unsigned worst_gc;
  int unsigned gc_on_die;
  int unsigned parity_on_die;
  longint unsigned since;
  mdn_ref_cmd reads[$];
  mdn_ref_cmd first_write;
  bit writes_done;
  bit ok;
  gc_world(256, 0, 0);
  bench_check.ordered_units = 1'b0;
  cfg.read_burst = 8'd2;
  cfg.pad_idle = 16'd16384;
  chan_knobs.latency(1500, 1500, 200, 400);
  bring_up();
  u_host.quiet = 1'b1;

  // Two host superblocks at rotations 0 and 1, then a third at rotation 2
  write_range(0, 2 * 84);
  drain();
  u_host.issue(HOST_WRITE, 168, 12, first_write);
  while (program_of_handle(first_write.cmd.handle, first_write.accept_cycle) == null) begin
    step();
  end
  lbas_by_die(84, by_die);
  target_die = 2;
  if (!by_die.exists(target_die) || by_die[target_die].size() < 8) begin
    pair_not_reached($sformatf("superblock 0 holds no data on die %0d", target_die));
    return;
  end
  $display("tb: die %0d holds %0d LBAs of superblock 0", target_die, by_die[target_die].size());

  // Flag superblock 1 so that GC relocates it into a superblock at rotation 3
  chan_knobs.parity_program_latency = 2500;
  since = mdn_tb_pkg::cycle;
  flag_by_read(90);
  writes_done = 1'b0;
  fork
    begin
      write_range(180, 72);
      writes_done = 1'b1;
    end
    begin
      while (!writes_done || open_commands(reads) != 0) begin
        if (!writes_done && open_commands(reads) < 8) begin
          mdn_ref_cmd entry;
          u_host.issue(HOST_READ, by_die[target_die][$urandom_range(by_die[target_die].size() - 1)],
                       1, entry);
          reads.push_back(entry);
        end else begin
          step();
        end
      end
    end
  join
  wait_erased(1, since, 400_000, ok);
  u_host.flush();
  drain();
  chan_knobs.parity_program_latency = 0;

  // Rule checks over every die, with the count on the target die reported
  spec_check_die_priority(since, target_die, gc_checked, parity_checked, worst_gc);
  gc_on_die = 0;
  parity_on_die = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].issue_cycle >= since && chan_events[index].die == target_die) begin
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        gc_on_die++;
      end
      if (chan_events[index].kind == mdn_tb_chan_event::KIND_PARITY) begin
        parity_on_die++;
      end
    end
  end
  $display("tb: die %0d: %0d GC data programs, %0d parity programs, %0d reads sent to it",
           target_die, gc_on_die, parity_on_die, reads.size());
  $display("tb: %0d GC programs and %0d parity programs checked, worst %0d dispatches ahead of a GC program on die %0d",
           gc_checked, parity_checked, worst_gc, target_die);
  $display("MEASURE top_sp_dispatches_before_gc_program=%0d", worst_gc);
  if (gc_on_die == 0 || parity_on_die == 0) begin
    pair_not_reached($sformatf("die %0d did not take both GC data and parity programs",
                               target_die));
  end
  if (gc_checked == 0 || parity_checked == 0) begin
    pair_not_reached("no GC or parity program was seen waiting");
  end
  read_all(252);
  gc_checkpoint(252);
endtask

// Proof-build drive at its credit threshold: two full superblocks and no
// victim that gains space, so the next host units wait for credits
function automatic void spec_credit_world();
  gc_world(256, 5, 5);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(20, 60, 200, 400);
endfunction

// Writes sent in order without waiting for their handshakes
mdn_ref_cmd spec_posted[$];

task automatic spec_post_writes(int unsigned first_lba, int unsigned commands);
  spec_posted.delete();
  for (int unsigned index = 0; index < commands; index++) begin
    automatic int unsigned lba = first_lba + 4 * index;
    fork
      begin
        mdn_ref_cmd entry;
        u_host.issue(HOST_WRITE, lba, 4, entry);
        spec_posted.push_back(entry);
      end
    join_none
    #0;
  end
endtask

// Fill two superblocks, then post nine writes of four units that need
// credits, 36 units against the 32 of the write window
localparam int unsigned SpecWaitingWrites = 9;

task automatic spec_fill_to_credit_wait(output bit waiting);
  logic [31:0] value;
  longint unsigned start;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 168);
  drain();
  spec_post_writes(168, SpecWaitingWrites);
  start = mdn_tb_pkg::cycle;
  waiting = 1'b0;
  while (!waiting && mdn_tb_pkg::cycle - start < 20_000) begin
    u_fw.read_reg(RegStatus, value);
    waiting = (value & StatusCreditWait) != 0;
  end
  while (spec_posted.size() < SpecWaitingWrites && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  $display("tb: cycle %0d, STATUS %08h, %0d of %0d writes of LBAs 168 to %0d taken",
           mdn_tb_pkg::cycle, value, spec_posted.size(), SpecWaitingWrites,
           168 + 4 * SpecWaitingWrites - 1);
  if (!waiting) begin
    pair_not_reached("host writes never waited for credits");
  end
  if (spec_posted.size() < SpecWaitingWrites) begin
    report_error($sformatf(
                 "tb: %0d of %0d writes taken within %0d cycles while writes wait for credits",
                 spec_posted.size(), SpecWaitingWrites, SpecPortHold));
  end
endtask

// Accept cycles of reads sent from now, up to a deadline
task automatic spec_read_burst(int unsigned count, int unsigned first_lba, int unsigned lba_span,
                               longint unsigned limit, output int unsigned accepted,
                               output longint unsigned span);
  longint unsigned start;
  bit sent;
  u_host.accept_cycles.delete();
  u_host.record_accepts = 1'b1;
  start = mdn_tb_pkg::cycle;
  sent = 1'b0;
  fork
    begin
      for (int unsigned index = 0; index < count; index++) begin
        u_host.read(first_lba + $urandom_range(lba_span - 1), 1);
      end
      sent = 1'b1;
    end
  join_none
  while (!sent && mdn_tb_pkg::cycle - start < limit) begin
    step();
  end
  u_host.record_accepts = 1'b0;
  accepted = u_host.accept_cycles.size();
  span = 0;
  if (accepted > 1) begin
    span = u_host.accept_cycles[accepted-1] - u_host.accept_cycles[0];
  end
endtask

// Trim superblock 0, which lets GC grant credits, and check everything
task automatic spec_release_credits(int unsigned lba_count);
  bit ok;
  for (int unsigned lba = 0; lba < 84; lba += 4) begin
    u_host.trim(lba, 4);
  end
  wait_erased(0, 0, 400_000, ok);
  drain(400_000);
  read_all(lba_count);
  gc_checkpoint(lba_count);
endtask

// Random reads at full rate while host writes wait for credits, against the
// same reads with no write waiting
localparam int unsigned SpecRateReads = 200;

task automatic test_sp_reads_past_credit_wait();
  int unsigned accepted[2];
  longint unsigned span[2];
  real per_cycle[2];
  logic [31:0] value;
  bit ok;
  spec_credit_world();
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 168);
  drain();

  // Reads alone
  spec_read_burst(SpecRateReads, 0, 168, 100_000, accepted[0], span[0]);
  drain();
  per_cycle[0] = real'(accepted[0] - 1) / real'(span[0]);
  $display("tb: %0d reads alone accepted in %0d cycles", accepted[0], span[0]);

  // The same with writes waiting for credits
  spec_post_writes(168, SpecWaitingWrites);
  ok = 1'b0;
  for (int unsigned poll = 0; poll < 2000 && !ok; poll++) begin
    u_fw.read_reg(RegStatus, value);
    ok = (value & StatusCreditWait) != 0;
  end
  if (!ok) begin
    pair_not_reached("host writes never waited for credits");
  end
  spec_read_burst(SpecRateReads, 0, 168, 4 * span[0] + SpecPortHold, accepted[1], span[1]);
  u_fw.read_reg(RegStatus, value);
  per_cycle[1] = accepted[1] > 1 ? real'(accepted[1] - 1) / real'(span[1]) : 0.0;
  $display("tb: %0d of %0d writes taken, %0d of %0d reads accepted in %0d cycles, STATUS %08h after",
           spec_posted.size(), SpecWaitingWrites, accepted[1], SpecRateReads, span[1], value);
  $display("MEASURE top_sp_reads_per_kcycle_alone=%0.2f", 1000.0 * per_cycle[0]);
  $display("MEASURE top_sp_reads_per_kcycle_credit_wait=%0.2f", 1000.0 * per_cycle[1]);
  if (accepted[1] < SpecRateReads) begin
    report_error($sformatf("tb: %0d of %0d reads accepted while writes waited for credits",
                           accepted[1], SpecRateReads));
    return;
  end
  if ((value & StatusCreditWait) == 0) begin
    pair_not_reached("the writes stopped waiting for credits before the reads were in");
  end
  if (per_cycle[1] < 0.9 * per_cycle[0]) begin
    report_error($sformatf("tb: %0.2f reads per kcycle with writes waiting, %0.2f without",
                           1000.0 * per_cycle[1], 1000.0 * per_cycle[0]));
  end
  spec_release_credits(168 + 4 * SpecWaitingWrites);
endtask

// A read inside the youngest write waiting for credits completes at once
// from the write's handle plus the unit's offset
task automatic test_sp_read_in_waiting_write();
  mdn_ref_cmd read_entry;
  mdn_ref_cmd span_entry;
  int unsigned youngest;
  logic [31:0] value;
  longint unsigned start;
  bit ok;
  spec_credit_world();
  chan_knobs.latency(300, 600, 200, 400);
  spec_fill_to_credit_wait(ok);

  // Unit 3 of the youngest write, and a read across its end
  youngest = 168 + 4 * (SpecWaitingWrites - 1);
  start = mdn_tb_pkg::cycle;
  read_entry = null;
  span_entry = null;
  // Copy each entry out of a local, because Verilator drops a task's
  // output to a variable of this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, youngest + 3, 1, entry);
      read_entry = entry;
    end
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, youngest + 2, 4, entry);
      span_entry = entry;
    end
  join_none
  while ((read_entry == null || !read_entry.completed || span_entry == null ||
          !span_entry.completed) && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  u_fw.read_reg(RegStatus, value);
  if (read_entry == null || span_entry == null) begin
    report_error($sformatf("tb: reads inside the youngest waiting write not taken within %0d cycles",
                           SpecPortHold));
    return;
  end
  $display("tb: reads of LBA %0d and %0d to %0d accepted at cycles %0d and %0d, completed at %0d and %0d, STATUS %08h",
           youngest + 3, youngest + 2, youngest + 5, read_entry.accept_cycle,
           span_entry.accept_cycle, read_entry.complete_cycle, span_entry.complete_cycle, value);
  if (!read_entry.completed || read_entry.complete_cycle - read_entry.accept_cycle > SpecForwardBound) begin
    report_error($sformatf("tb: the read of LBA %0d took more than %0d cycles", youngest + 3,
                           SpecForwardBound));
  end
  if (!span_entry.completed || span_entry.complete_cycle - span_entry.accept_cycle > SpecForwardBound) begin
    report_error($sformatf("tb: the read of LBAs %0d to %0d took more than %0d cycles",
                           youngest + 2, youngest + 5, SpecForwardBound));
  end
  if ((value & StatusCreditWait) == 0 || spec_posted[$].completed) begin
    pair_not_reached("the write was no longer waiting when the reads completed");
  end
  spec_release_credits(youngest + 8);
endtask

// Writes wait for a free superblock past the write window, a read inside the
// youngest of them, and a victim emptied by trims that reaches its erase
task automatic test_sp_wait_superblock();
  mdn_ref_cmd waiting_writes[$];
  mdn_ref_cmd read_entry;
  logic [31:0] value;
  longint unsigned start;
  longint unsigned mark;
  bit sb_wait;
  bit ok;
  gc_world(512, 0, 2);
  bench_check.ordered_units = 1'b0;
  chan_knobs.latency(300, 600, 200, 400);
  bring_up();
  u_host.quiet = 1'b1;

  // Six full superblocks leave the two kept for GC
  write_range(0, 6 * 84);
  drain();
  u_fw.read_reg(RegFreeCount, value);
  $display("tb: cycle %0d, free count %0d", mdn_tb_pkg::cycle, value);

  // Nine writes of four units, one more than the 32-unit window holds
  start = mdn_tb_pkg::cycle;
  for (int unsigned index = 0; index < 9; index++) begin
    automatic int unsigned lba = 100 + 4 * index;
    fork
      begin
        mdn_ref_cmd entry;
        u_host.issue(HOST_WRITE, lba, 4, entry);
        waiting_writes.push_back(entry);
      end
    join_none
    #0;
  end
  sb_wait = 1'b0;
  while (waiting_writes.size() < 9 && mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  for (int unsigned poll = 0; poll < 20 && !sb_wait; poll++) begin
    u_fw.read_reg(RegStatus, value);
    sb_wait = (value & StatusSbWait) != 0;
  end
  $display("tb: cycle %0d, %0d of 9 writes taken, STATUS %08h", mdn_tb_pkg::cycle,
           waiting_writes.size(), value);
  if (!sb_wait) begin
    pair_not_reached("the host stream never waited for a superblock");
  end

  // Read unit 2 of the youngest write
  start = mdn_tb_pkg::cycle;
  read_entry = null;
  // Copy each entry out of a local, because Verilator drops a task's
  // output to a variable of this task from fork...join_none
  fork
    begin
      mdn_ref_cmd entry;
      u_host.issue(HOST_READ, 134, 1, entry);
      read_entry = entry;
    end
  join_none
  while ((read_entry == null || !read_entry.completed) &&
         mdn_tb_pkg::cycle - start < SpecPortHold) begin
    step();
  end
  if (read_entry == null) begin
    // The trims that would give space queue behind the held write too, so stop here
    report_error($sformatf(
                 "tb: the read of LBA 134 was not taken within %0d cycles while %0d writes waited for a superblock at the port",
                 SpecPortHold, 9 - waiting_writes.size()));
    return;
  end else if (!read_entry.completed ||
               read_entry.complete_cycle - read_entry.accept_cycle > SpecForwardBound) begin
    report_error($sformatf("tb: the read of LBA 134 did not complete within %0d cycles",
                           SpecForwardBound));
  end else begin
    $display("tb: the read of LBA 134 took %0d cycles",
             read_entry.complete_cycle - read_entry.accept_cycle);
  end

  // Trim superblock 0 so that GC picks and erases it, then every write completes
  mark = mdn_tb_pkg::cycle;
  for (int unsigned lba = 0; lba < 84; lba += 4) begin
    u_host.trim(lba, 4);
  end
  wait_erased(0, mark, 400_000, ok);
  drain(400_000);
  foreach (waiting_writes[index]) begin
    if (!waiting_writes[index].completed) begin
      report_error($sformatf("tb: %s never completed", waiting_writes[index].describe()));
    end
  end
  read_all(6 * 84);
  gc_checkpoint(6 * 84);
endtask

// Cycle at which the last unit of a stripe was in the buffer: the acceptance
// of its host write, or the NAND read that filled its GC handle
mdn_tb_chan_event spec_members[int unsigned];

function automatic longint unsigned spec_stripe_arrival(longint unsigned limit);
  longint unsigned arrival;
  arrival = 0;
  foreach (spec_members[die]) begin
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_nand_page page;
      longint unsigned ready;
      if (spec_members[die].cmd.handle[sector] == cfg.pad_handle) begin
        continue;
      end
      ready = 0;
      if (spec_members[die].kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        longint unsigned read_at;
        read_at = spec_latest_read(spec_members[die].cmd.handle[sector], limit);
        ready = spec_fill_before(spec_members[die].cmd.handle[sector], read_at + 1);
      end else begin
        page = flash.get_page(spec_members[die].die, spec_members[die].cmd.block, spec_members[die].cmd.page);
        if (page != null && page.sector[sector] != null && page.sector[sector].is_pattern &&
            model.seed_serial.exists(page.sector[sector].seed)) begin
          ready = model.serial_cycle[model.seed_serial[page.sector[sector].seed]];
        end
      end
      if (ready > arrival) begin
        arrival = ready;
      end
    end
  end
  return arrival;
endfunction

// A GC data program issued since a cycle that is the second data page of its row
function automatic bit spec_gc_second_page(longint unsigned since);
  foreach (chan_events[index]) begin
    int unsigned earlier;
    if (chan_events[index].kind != mdn_tb_chan_event::KIND_GC_DATA ||
        chan_events[index].issue_cycle < since) begin
      continue;
    end
    earlier = 0;
    for (int other = index - 1; other >= 0; other--) begin
      if (chan_events[other].kind == mdn_tb_chan_event::KIND_GC_DATA &&
          chan_events[other].cmd.block == chan_events[index].cmd.block &&
          chan_events[other].cmd.page == chan_events[index].cmd.page) begin
        earlier++;
      end
    end
    if (earlier == 1) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Both streams close stripes close together. Each parity program is timed
// from the parity unit's buffer read of the last data unit of its stripe,
// which comes no earlier than that unit's acceptance at the XOR port, so a
// time over the target is a miss.
task automatic test_sp_two_streams_close();
  longint unsigned since;
  longint unsigned worst[2];
  longint unsigned closest;
  int unsigned measured[2];
  bit ok;
  gc_world(256, 0, 0);
  bench_check.ordered_units = 1'b0;
  parity_conditions();
  cfg.pad_idle = 16'hFFFF;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 2 * 84);
  drain();

  // Relocate superblocks 0 and 1. For each host stripe, write its first two
  // pages, let the XOR take them, and send the final page at a different
  // delay after a GC stripe has programmed its second data page, so that the
  // two final pages meet at the XOR port in either order.
  since = mdn_tb_pkg::cycle;
  flag_by_read(10);
  flag_by_read(100);
  for (int unsigned stripe = 0; stripe < 7; stripe++) begin
    longint unsigned mark;
    u_host.write(168 + 12 * stripe, 8);
    repeat (8 * 256 + 500) step();
    mark = mdn_tb_pkg::cycle;
    while (!spec_gc_second_page(mark) && mdn_tb_pkg::cycle - mark < 20_000) begin
      step();
    end
    repeat (200 * stripe) step();
    u_host.write(168 + 12 * stripe + 8, 4);
  end
  wait_erased(0, since, 400_000, ok);
  wait_erased(1, since, 400_000, ok);
  u_host.flush();
  drain();

  // Time every parity program from the last data unit read for its stripe
  worst = '{0, 0};
  measured = '{0, 0};
  foreach (chan_events[index]) begin
    mdn_tb_chan_event parity;
    longint unsigned last_read;
    longint unsigned arrival;
    longint unsigned idle;
    int stream;
    bit complete;
    parity = chan_events[index];
    if (parity.kind != mdn_tb_chan_event::KIND_PARITY || parity.issue_cycle < since) begin
      continue;
    end
    last_read = 0;
    arrival = 0;
    stream = -1;
    complete = 1'b1;
    spec_members.delete();
    foreach (chan_events[other]) begin
      if (chan_events[other].cmd.op == CH_PROGRAM &&
          chan_events[other].cmd.block == parity.cmd.block &&
          chan_events[other].cmd.page == parity.cmd.page &&
          chan_events[other].die / GroupWidth == parity.die / GroupWidth &&
          chan_events[other].kind != mdn_tb_chan_event::KIND_PARITY &&
          chan_events[other].issue_cycle < parity.issue_cycle) begin
        spec_members[chan_events[other].die] = chan_events[other];
      end
    end
    foreach (spec_members[die]) begin
      mdn_tb_chan_event data;
      data = spec_members[die];
      if (data.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
        stream = 1;
      end else if (data.kind == mdn_tb_chan_event::KIND_DATA && stream < 0) begin
        stream = 0;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        longint unsigned read_at;
        if (data.cmd.handle[sector] == cfg.pad_handle) begin
          continue;
        end
        read_at = spec_latest_read(data.cmd.handle[sector], parity.issue_cycle);
        if (read_at == 0) begin
          complete = 1'b0;
        end else if (read_at > last_read) begin
          last_read = read_at;
        end
      end
    end
    arrival = spec_stripe_arrival(parity.issue_cycle);
    if (stream < 0 || !complete || last_read == 0) begin
      continue;
    end
    idle = (parity.issue_cycle - last_read) -
        bench_check.busy_cycles(parity.die, last_read, parity.issue_cycle);
    measured[stream]++;
    $display("tb: %s parity of superblock %0d row %0d on die %0d: last unit in the buffer at cycle %0d and read at %0d, parity %0d cycles after the read, %0d with the die idle",
             stream == 1 ? "GC" : "host", parity.cmd.block, parity.cmd.page, parity.die, arrival,
             last_read, parity.issue_cycle - last_read, idle);
    if (idle > worst[stream]) begin
      worst[stream] = idle;
    end
    if (idle > ParityTarget) begin
      report_error($sformatf("tb: %s parity of superblock %0d row %0d issued %0d cycles after its last unit was read, target %0d",
                             stream == 1 ? "GC" : "host", parity.cmd.block, parity.cmd.page,
                             idle, ParityTarget));
    end
  end

  // Closest pair of host and GC final pages offered at the XOR port
  closest = '1;
  foreach (spec_final_offers[0][host]) begin
    foreach (spec_final_offers[1][gc]) begin
      longint unsigned gap;
      if (spec_final_offers[0][host] < since || spec_final_offers[1][gc] < since) begin
        continue;
      end
      gap = spec_final_offers[0][host] > spec_final_offers[1][gc] ?
          spec_final_offers[0][host] - spec_final_offers[1][gc] :
          spec_final_offers[1][gc] - spec_final_offers[0][host];
      if (gap < closest) begin
        closest = gap;
      end
    end
  end
  $display("tb: %0d host and %0d GC parity programs measured, closest final pages of the two streams offered at the XOR port %0d cycles apart",
           measured[0], measured[1], closest);
  $display("MEASURE top_sp_parity_after_xor_host_max=%0d", worst[0]);
  $display("MEASURE top_sp_parity_after_xor_gc_max=%0d", worst[1]);
  $display("MEASURE top_sp_closest_final_pages=%0d", closest);
  if (measured[0] == 0 || measured[1] == 0) begin
    pair_not_reached("no parity program of one of the streams could be measured");
  end else if (closest > 1024) begin
    pair_not_reached("no host and GC final pages met within one page of XOR");
  end
  read_all(252);
  gc_checkpoint(252);
endtask

// Name the slowest read and write of one to eight units accepted since a cycle
function automatic void spec_show_slowest(longint unsigned since);
  mdn_ref_cmd slowest[2];
  longint unsigned took[2];
  took = '{0, 0};
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    int kind;
    entry = model.commands[index];
    if (entry.accept_cycle < since || entry.rejected || !entry.completed ||
        !(entry.cmd.op inside {HOST_READ, HOST_WRITE}) || entry.cmd.count > 8) begin
      continue;
    end
    kind = entry.cmd.op == HOST_WRITE;
    if (entry.complete_cycle - entry.accept_cycle > took[kind]) begin
      took[kind] = entry.complete_cycle - entry.accept_cycle;
      slowest[kind] = entry;
    end
  end
  foreach (slowest[kind]) begin
    if (slowest[kind] != null) begin
      $display("tb: slowest %s, accepted at cycle %0d, completed at %0d",
               slowest[kind].describe(), slowest[kind].accept_cycle,
               slowest[kind].complete_cycle);
    end
  end
endfunction

// Sequential host writes faster than the slots turn over, GC and the
// rebuild running, and degraded reads of the failed die, each command within
// the completion bound
task automatic test_sp_seq_write_degraded();
  int unsigned die;
  int unsigned lba_count;
  int unsigned on_die[$];
  int unsigned off_die[$];
  bit on_die_mark[int unsigned];
  mdn_ref_cmd writes[$];
  mdn_ref_cmd reads[$];
  longint unsigned deadline;
  longint unsigned phase_start;
  int unsigned erases_before;
  int unsigned erases_after;
  int unsigned units_written;
  real rate;
  real bound;
  bit ok;
  lba_count = 120;
  rebuild_world(small_capacity());
  cfg.gc_start = 3;
  cfg.gc_threshold = 2;
  bring_up();
  u_host.quiet = 1'b1;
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
  $display("tb: %0d of %0d LBAs on die %0d", on_die.size(), lba_count, die);
  declare_failed(die);
  predict_reads(lba_count, 1'b0);

  // Program times long against the XOR fill of a stripe, reads inside the bound's 4,000 cycles
  chan_knobs.latency(1000, 4000, 6000, 6000);
  erases_before = flash.erases;
  phase_start = mdn_tb_pkg::cycle;
  deadline = phase_start + 400_000;
  units_written = 0;
  fork
    begin
      int unsigned position;
      position = 0;
      for (int unsigned index = 0; index < 48; index++) begin
        mdn_ref_cmd entry;
        int unsigned first;
        int unsigned count;
        first = off_die[position % off_die.size()];
        count = 1;
        while (count < 4 && first + count < lba_count && !on_die_mark.exists(first + count)) begin
          count++;
        end
        position += count;
        while (open_commands(writes) >= 16 && mdn_tb_pkg::cycle < deadline) begin
          step();
        end
        u_host.issue(HOST_WRITE, first, count, entry);
        writes.push_back(entry);
        rebuild_commands.push_back(entry);
        units_written += count;
      end
      while (open_commands(writes) != 0 && mdn_tb_pkg::cycle < deadline) begin
        step();
      end
    end
    begin
      while (mdn_tb_pkg::cycle < deadline && (open_commands(writes) != 0 || writes.size() == 0)) begin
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
  erases_after = flash.erases;
  rate = real'(units_written) / real'(mdn_tb_pkg::cycle - phase_start);
  bound = real'((NumSlots - 1) * (GroupWidth - 1) * SectorsPerPage) / 6000.0;
  $display("tb: cycle %0d, %0d writes (%0d units) and %0d degraded reads, %0d erases, %0.4f units per cycle against a slot bound of %0.4f",
           mdn_tb_pkg::cycle, writes.size(), units_written, reads.size(),
           erases_after - erases_before, rate, bound);
  // Report the writes still open when the reads stop. Only the completion bound of the
  // interface guide, checked below, binds them, and the drain fails the run if any hangs.
  $display("tb: %0d of %0d writes open after %0d cycles", open_commands(writes), writes.size(),
           deadline - phase_start);
  $display("MEASURE top_sp_seq_write_degraded_writes_open=%0d", open_commands(writes));
  if (erases_after == erases_before) begin
    pair_not_reached("GC erased no victim while the writes ran");
  end
  drain(400_000);
  chan_knobs.latency(20, 60, 60, 200);
  wait_rebuilds(1, rebuild_limit(), ok);
  report_completion_bound("top_sp_seq_write_degraded");
  spec_show_slowest(first_failure_cycle);
  rebuild_final_check(lba_count, ok);
endtask
