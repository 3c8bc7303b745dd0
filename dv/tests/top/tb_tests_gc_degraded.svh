// GC stream pads and free superblocks with a failed die, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// Row of a block between two erases, as a key
function automatic string gc_row_key(mdn_tb_chan_event current, int unsigned erases);
  return $sformatf("%0d.%0d.%0d", current.cmd.block, current.cmd.page, erases);
endfunction

// Pad units of the GC stream since a cycle, from the NAND model. A data page is the GC
// stream's when it holds a GC handle, and a page of pad alone is counted with the stream
// that last placed data into its block since the block's erase. The pad pages of a summary
// row are left out, because a superblock's data space leaves that row out.
function automatic void gc_stream_pads(longint unsigned since, output int unsigned data_pages,
                                       output int unsigned partial_pages,
                                       output int unsigned one_unit_pages,
                                       output int unsigned data_units,
                                       output int unsigned pad_units);
  bit gc_owner[int unsigned];
  int unsigned erases[int unsigned];
  bit summary_rows[string];
  data_pages = 0;
  partial_pages = 0;
  one_unit_pages = 0;
  data_units = 0;
  pad_units = 0;

  // Find the summary rows
  foreach (chan_events[index]) begin
    mdn_tb_chan_event current;
    current = chan_events[index];
    if (!erases.exists(current.cmd.block)) begin
      erases[current.cmd.block] = 0;
    end
    if (current.cmd.op == CH_ERASE) begin
      erases[current.cmd.block]++;
    end else if (current.kind == mdn_tb_chan_event::KIND_SUMMARY) begin
      summary_rows[gc_row_key(current, erases[current.cmd.block])] = 1'b1;
    end
  end

  // Count data and pad units
  erases.delete();
  foreach (chan_events[index]) begin
    mdn_tb_chan_event current;
    current = chan_events[index];
    if (!erases.exists(current.cmd.block)) begin
      erases[current.cmd.block] = 0;
    end
    if (current.cmd.op == CH_ERASE) begin
      erases[current.cmd.block]++;
      gc_owner.delete(current.cmd.block);
      continue;
    end
    if (current.kind == mdn_tb_chan_event::KIND_DATA) begin
      gc_owner[current.cmd.block] = 1'b0;
      continue;
    end
    if (current.kind == mdn_tb_chan_event::KIND_GC_DATA) begin
      int unsigned units;
      gc_owner[current.cmd.block] = 1'b1;
      if (current.issue_cycle < since) begin
        continue;
      end
      units = held_page_units(current);
      data_pages++;
      data_units += units;
      pad_units += SectorsPerPage - units;
      partial_pages += units < SectorsPerPage;
      one_unit_pages += units == 1;
      continue;
    end
    if (current.kind == mdn_tb_chan_event::KIND_PAD && current.issue_cycle >= since &&
        gc_owner.exists(current.cmd.block) && gc_owner[current.cmd.block] &&
        !summary_rows.exists(gc_row_key(current, erases[current.cmd.block]))) begin
      pad_units += SectorsPerPage;
    end
  end
endfunction

// Relocation jobs since a cycle: the superblock records that the GC unit reads, one at the
// start of each victim's or rebuild job's relocation
function automatic int unsigned relocations_since(longint unsigned since);
  int unsigned jobs;
  jobs = 0;
  foreach (rebuild_record_reads[index]) begin
    jobs += rebuild_record_reads[index].cycle >= since;
  end
  return jobs;
endfunction

// Only the pad that ends a relocation may waste GC stream space, at most one stripe less one
// unit (interface guide, Garbage collection). Two more pads are allowed for the early closes
// of GC superblocks that hold the failed die, at the rebuild's start and when its walk reaches
// a superblock that was being opened.
function automatic void check_gc_stream_pads(string label, longint unsigned since);
  int unsigned data_pages;
  int unsigned partial_pages;
  int unsigned one_unit_pages;
  int unsigned data_units;
  int unsigned pad_units;
  int unsigned jobs;
  int unsigned stripe_units;
  int unsigned pad_allowed;
  gc_stream_pads(since, data_pages, partial_pages, one_unit_pages, data_units, pad_units);
  jobs = relocations_since(since);
  stripe_units = (GroupWidth - 1) * SectorsPerPage;
  pad_allowed = (jobs + 2) * (stripe_units - 1);
  $display("tb: cycle %0d, GC stream since cycle %0d: %0d data pages, %0d data units, %0d pad units, %0d partial pages (%0d with one unit), %0d relocation jobs",
           mdn_tb_pkg::cycle, since, data_pages, data_units, pad_units, partial_pages,
           one_unit_pages, jobs);
  $display("MEASURE %s_gc_pad_units=%0d", label, pad_units);
  $display("MEASURE %s_gc_one_unit_pages=%0d", label, one_unit_pages);
  if (pad_units > pad_allowed) begin
    report_error($sformatf(
                 "tb: the GC stream wasted %0d pad units over %0d relocation jobs, expected at most %0d, one stripe less one unit (%0d) for each relocation's closing pad and two early closes (interface guide, Garbage collection)",
                 pad_units, jobs, pad_allowed, stripe_units - 1));
  end
  if (partial_pages > jobs + 2) begin
    report_error($sformatf(
                 "tb: %0d GC data pages went out part filled (%0d with one unit) over %0d relocation jobs, expected at most %0d, one closing pad a relocation and two early closes; PAD_IDLE is the wait of a host page (register table)",
                 partial_pages, one_unit_pages, jobs, jobs + 2));
  end
endfunction

// Every command accepted with the failed die within the interface guide's bound (Performance:
// completion of any command with one failed die within 150,000 cycles at NAND reads of 4,000
// cycles or less, scaled above that). The guide gives no other bound for writes that wait for
// credits. Without enforce the worst time is only reported.
function automatic void check_degraded_completion(string label, longint unsigned since,
                                                  bit enforce = 1'b1);
  int unsigned counted;
  int unsigned over;
  longint unsigned worst;
  counted = 0;
  over = 0;
  worst = 0;
  foreach (model.commands[index]) begin
    mdn_ref_cmd entry;
    longint unsigned took;
    longint unsigned bound;
    entry = model.commands[index];
    if (entry.accept_cycle < since || entry.rejected ||
        (entry.cmd.op != HOST_FLUSH && entry.cmd.count > 8)) begin
      continue;
    end
    took = entry.completed ? entry.complete_cycle - entry.accept_cycle :
                             mdn_tb_pkg::cycle - entry.accept_cycle;
    bound = completion_bound(entry.accept_cycle, entry.accept_cycle + took);
    counted++;
    if (took > worst) begin
      worst = took;
    end
    if (took > bound) begin
      over++;
      if (enforce && over <= 5) begin
        report_error($sformatf(
                     "tb: %s accepted at cycle %0d %s after %0d cycles, expected within %0d with one failed die (interface guide, Performance: completion of any command with one failed die)",
                     entry.describe(), entry.accept_cycle,
                     entry.completed ? $sformatf("completed at cycle %0d", entry.complete_cycle) :
                                       "still open", took, bound));
      end
    end
  end
  $display("tb: %0d commands accepted with the failed die, %0d over the completion bound, worst %0d cycles",
           counted, over, worst);
  $display("MEASURE %s_worst_completion_cycles=%0d", label, worst);
  if (counted == 0) begin
    report_error("tb: no command ran with a failed die");
  end
  if (!enforce) begin
    return;
  end
  if (over > 5) begin
    report_error($sformatf("tb: %0d more commands over the completion bound", over - 5));
  end
endfunction

// Hang window of the GC stream pad tests. The interface guide gives no time for a hang, so a
// stop is a window with no host command taken or completed and no NAND program or erase, which
// is over 30 programs of 6,000 cycles. A slow relocation programs meanwhile and is no stop. The
// completion bound is checked apart, with +check_latency.
localparam longint unsigned GcDegradedHangCycles = 200_000;

// Last cycle at which a NAND program or erase was issued, or 0
function automatic longint unsigned last_nand_work();
  for (int index = chan_events.size() - 1; index >= 0; index--) begin
    if (chan_events[index].cmd.op != CH_READ) begin
      return chan_events[index].issue_cycle;
    end
  end
  return 0;
endfunction

// True when an outstanding write covers an LBA
function automatic bit write_covers(ref mdn_ref_cmd writes[$], input int unsigned lba);
  foreach (writes[index]) begin
    if (!writes[index].completed && lba >= writes[index].cmd.lba &&
        lba < writes[index].cmd.lba + writes[index].cmd.count) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Proof build, CAPACITY = LBAs + 8, GC_START 3, GC_THRESHOLD 2 and 32 GC handles. The drive is
// written in order, die 0 is declared failed, and then 16 single-unit reads of die 0 stay in
// flight with writes of one to four units off die 0 beside them, on slow NAND. The bench acts
// as firmware until the rebuild ends and trims LBAs off die 0 while GC_NO_SPACE is set. Every
// command must complete and the rebuild must progress, so the block must never stop, and a
// stop at or below GC_START must show GC_NO_SPACE. The rebuild must end and every LBA must
// read back as the model predicts. Only the pad that ends a relocation may waste GC stream
// space. With +check_latency every command accepted with the failed die is also held to the
// completion bound.
task automatic test_gc_degraded_pad();
  localparam int unsigned FailedDie = 0;
  longint unsigned hang_limit;
  longint unsigned traffic_cycles;
  int unsigned lba_count;
  int unsigned on_die[$];
  int unsigned off_die[$];
  bit on_die_mark[int unsigned];
  mdn_ref_cmd writes[$];
  mdn_ref_cmd reads[$];
  longint unsigned phase_start;
  longint unsigned deadline;
  longint unsigned quiet_worst;
  int unsigned units_written;
  int unsigned trims;
  int unsigned trim_cursor;
  int unsigned no_space_polls;
  int unsigned free_min;
  bit rebuild_busy;
  bit stop;
  bit check_latency;
  bit ok;
  string label;
  if (!$value$plusargs("lbas=%d", lba_count)) begin
    lba_count = 300;
  end
  if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) begin
    traffic_cycles = 420_000;
  end
  if (!$value$plusargs("hang_cycles=%d", hang_limit)) begin
    hang_limit = GcDegradedHangCycles;
  end
  check_latency = $test$plusargs("check_latency");
  label = check_latency ? "top_gc_degraded_pad_latency" : "top_gc_degraded_pad";
  rebuild_world(lba_count + 8);
  cfg.gc_start = 3;
  cfg.gc_threshold = 2;
  $display("tb: CAPACITY %0d, %0d LBAs, GC_START %0d, GC_THRESHOLD %0d, PAD_IDLE %0d, %0d GC handles, hang window %0d cycles",
           cfg.capacity, lba_count, cfg.gc_start, cfg.gc_threshold, cfg.pad_idle,
           cfg.gc_handle_count, hang_limit);
  bring_up();
  u_host.quiet = 1'b1;

  // Fill in order, four units a write and at most 12 open
  for (int unsigned lba = 0; lba < lba_count; lba += 4) begin
    mdn_ref_cmd entry;
    while (open_commands(writes) >= 12) begin
      step();
    end
    u_host.issue(HOST_WRITE, lba, lba_count - lba < 4 ? lba_count - lba : 4, entry);
    writes.push_back(entry);
    rebuild_commands.push_back(entry);
  end
  rebuild_issue(HOST_FLUSH, 0, 0);
  drain();
  writes.delete();

  // Fail die 0 and slow the NAND down
  recon_model.lbas_on_die(FailedDie, lba_count, on_die);
  foreach (on_die[index]) begin
    on_die_mark[on_die[index]] = 1'b1;
  end
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    if (!on_die_mark.exists(lba)) begin
      off_die.push_back(lba);
    end
  end
  $display("tb: %0d of %0d LBAs on die %0d", on_die.size(), lba_count, FailedDie);
  if (on_die.size() == 0) begin
    pair_not_reached("no LBA on the failed die");
    return;
  end
  declare_failed(FailedDie);
  predict_reads(lba_count, 1'b0);
  chan_knobs.latency(1000, 4000, 6000, 6000);

  phase_start = mdn_tb_pkg::cycle;
  deadline = phase_start + traffic_cycles;
  quiet_worst = 0;
  units_written = 0;
  trims = 0;
  trim_cursor = 0;
  no_space_polls = 0;
  free_min = NumBlocks;
  rebuild_busy = 1'b1;
  stop = 1'b0;
  fork
    // Writes of one to four LBAs off the failed die, at most 16 open
    begin
      while (mdn_tb_pkg::cycle < deadline && !stop) begin
        mdn_ref_cmd entry;
        int unsigned first;
        int unsigned count;
        int unsigned want;
        first = off_die[$urandom_range(off_die.size() - 1)];
        want = $urandom_range(4, 1);
        count = 1;
        while (count < want && first + count < lba_count && !on_die_mark.exists(first + count)) begin
          count++;
        end
        while (open_commands(writes) >= 16 && mdn_tb_pkg::cycle < deadline && !stop) begin
          step();
        end
        if (mdn_tb_pkg::cycle >= deadline || stop) begin
          break;
        end
        u_host.issue(HOST_WRITE, first, count, entry);
        writes.push_back(entry);
        rebuild_commands.push_back(entry);
        units_written += count;
      end
    end

    // Sixteen single-unit reads of the failed die in flight
    begin
      while (mdn_tb_pkg::cycle < deadline && !stop) begin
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

    // Act as firmware until the rebuild ends: while GC_NO_SPACE is set, trim LBAs off the
    // failed die to make space (interface guide, Garbage collection)
    begin
      longint unsigned next_report;
      next_report = phase_start;
      while (!stop) begin
        logic [31:0] status;
        logic [31:0] free_count;
        logic [31:0] rebuild_status;
        u_fw.read_reg(RegStatus, status);
        u_fw.read_reg(RegFreeCount, free_count);
        u_fw.read_reg(RegRebuildStatus, rebuild_status);
        rebuild_busy = rebuild_status[0];
        if (free_count < free_min) begin
          free_min = free_count;
        end
        if (mdn_tb_pkg::cycle >= next_report) begin
          $display("tb: cycle %0d, FREE_COUNT %0d, STATUS %08h, REBUILD_STATUS %08h, %0d writes (%0d units), %0d reads and %0d trims sent, %0d and %0d open",
                   mdn_tb_pkg::cycle, free_count, status, rebuild_status, writes.size(),
                   units_written, reads.size(), trims, open_commands(writes),
                   open_commands(reads));
          next_report += 50_000;
        end

        // Trim no LBA that an outstanding write covers, because such a trim joins the write
        // queue and holds the commands behind it (interface guide, Host command port)
        if ((status & StatusGcNoSpace) != 0) begin
          int unsigned sent;
          no_space_polls++;
          sent = 0;
          for (int unsigned tried = 0; tried < off_die.size() && sent < 4; tried++) begin
            int unsigned lba;
            lba = off_die[trim_cursor];
            trim_cursor = (trim_cursor + 1) % off_die.size();
            if (!write_covers(writes, lba)) begin
              rebuild_issue(HOST_TRIM, lba, 1);
              trims++;
              sent++;
            end
          end
          repeat (4096) step();
        end
        repeat (512) step();
      end
    end

    // Hang watch: a command open or the rebuild busy, with no port move and no NAND program
    // or erase for the hang window
    begin
      while (!stop) begin
        longint unsigned last_move;
        repeat (256) step();
        last_move = last_nand_work() > ports_last_move ? last_nand_work() : ports_last_move;
        if (mdn_tb_pkg::cycle - last_move > quiet_worst) begin
          quiet_worst = mdn_tb_pkg::cycle - last_move;
        end
        if ((u_host.outstanding() != 0 || rebuild_busy) && !stop &&
            mdn_tb_pkg::cycle - last_move > hang_limit) begin
          logic [31:0] status;
          logic [31:0] free_count;
          logic [31:0] rebuild_status;
          u_fw.read_reg(RegStatus, status);
          u_fw.read_reg(RegFreeCount, free_count);
          u_fw.read_reg(RegRebuildStatus, rebuild_status);
          report_error($sformatf(
                       "tb: hang, every accepted command must complete (interface guide, Host command port) and a rebuild must make progress (interface guide, Garbage collection), but for %0d cycles no command was taken or completed (last at cycle %0d) and no NAND program or erase was issued, expected a move within %0d, with %0d commands outstanding: FREE_COUNT %0d, STATUS %08h (GC_NO_SPACE %0d), REBUILD_STATUS %08h, %0d trims sent, %s",
                       mdn_tb_pkg::cycle - last_move, ports_last_move, hang_limit,
                       u_host.outstanding(),
                       free_count, status, (status & StatusGcNoSpace) != 0, rebuild_status,
                       trims,
                       host_cmd_valid ? $sformatf("%s of LBA %0d offered and not taken",
                                                  host_cmd.op.name(), host_cmd.lba) :
                                        "no command offered"));
          if (free_count <= cfg.gc_start && (status & StatusGcNoSpace) == 0) begin
            report_error($sformatf(
                         "tb: the block stopped at FREE_COUNT %0d, at or below GC_START %0d, with GC_NO_SPACE clear, expected GC to make space or to set GC_NO_SPACE so that firmware can (interface guide, Garbage collection)",
                         free_count, cfg.gc_start));
          end
          check_gc_stream_pads(label, phase_start);
          if (check_latency) begin
            check_degraded_completion(label, phase_start);
          end
          finish_test();
        end
      end
    end
  join_none
  while (mdn_tb_pkg::cycle < deadline) begin
    step();
  end
  $display("tb: cycle %0d, traffic stopped: %0d writes (%0d units), %0d degraded reads, %0d trims after GC_NO_SPACE, FREE_COUNT at least %0d",
           mdn_tb_pkg::cycle, writes.size(), units_written, reads.size(), trims, free_min);

  // Every accepted command must complete. The hang watch fails a stop, and this limit a
  // block that keeps NAND busy without ever completing them.
  drain(rebuild_limit());

  // Restore fast NAND once every command has drained, to shorten the rest of the rebuild
  chan_knobs.latency(20, 60, 60, 200);
  wait_rebuilds(1, rebuild_limit(), ok);
  stop = 1'b1;
  $display("tb: cycle %0d, %0d trims after GC_NO_SPACE in all, FREE_COUNT at least %0d, longest window without a port move or NAND program or erase %0d cycles",
           mdn_tb_pkg::cycle, trims, free_min, quiet_worst);
  $display("MEASURE %s_longest_quiet_cycles=%0d", label, quiet_worst);
  check_gc_stream_pads(label, phase_start);
  check_degraded_completion(label, phase_start, check_latency);
  rebuild_final_check(lba_count, ok);
endtask
