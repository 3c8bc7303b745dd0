// Parity write-through beside the other buffer writers, included after every other test's
// processes

// Buffer write grants while slot_probe is set, each with the cycle its port began to wait
typedef struct {
  longint unsigned cycle;
  longint unsigned wait_since;
  int unsigned     port;
  bit              locked;
  int unsigned     len;
  longint unsigned handle;
} buf_grant_t;

buf_grant_t buf_grants[$];
longint unsigned buf_wait_since[4];
bit buf_waiting[4];

// Stripes whose last unit the XOR port took while slot_probe is set
typedef struct {
  longint unsigned cycle;
  slot_stripe_t    stripe;
} stripe_take_t;

stripe_take_t stripe_takes[$];
bit slot_probe;

`ifndef MDN_GATES
always @(posedge clk) begin
  if (!rst_n) begin
    buf_waiting = '{default: 1'b0};
  end else if (slot_probe) begin
    for (int port = 0; port < 4; port++) begin
      if (u_dut.buf_aw_valid[port] && !buf_waiting[port]) begin
        buf_waiting[port] = 1'b1;
        buf_wait_since[port] = mdn_tb_pkg::cycle;
      end
      if (u_dut.buf_aw_valid[port] && u_dut.buf_aw_ready[port]) begin
        buf_grants.push_back('{
            cycle: mdn_tb_pkg::cycle,
            wait_since: buf_wait_since[port],
            port: port,
            locked: u_dut.buf_aw_lock[BUF_PORT_PARITY],
            len: u_dut.buf_aw[port].len,
            handle: (u_dut.buf_aw[port].addr - cfg.buffer_base) >> 12
        });
        buf_waiting[port] = 1'b0;
      end
    end
    if (u_dut.u_parity.xor_valid_i && u_dut.u_parity.xor_ready_o &&
        u_dut.u_parity.xor_i.final_member && u_dut.u_parity.xor_i.sector == SectorW'(3)) begin
      stripe_takes.push_back('{
          cycle: mdn_tb_pkg::cycle,
          stripe: u_dut.slot_stripe[u_dut.u_parity.xor_i.slot]
      });
    end
  end
end
`endif

// Slot and quarter of a parity write-through grant, or -1 for any other grant
function automatic int slot_quarter(buf_grant_t grant);
  longint unsigned first;
  first = cfg.parity_handle_base;
  if (grant.port != BUF_PORT_PARITY || grant.len != 255 || grant.handle < first ||
      grant.handle >= first + ParitySlotCount * SectorsPerPage) begin
    return -1;
  end
  return int'(grant.handle - first);
endfunction

// Check the recorded grants. While the parity unit locks the channel, no other burst goes
// between two quarters of one slot, and a burst waits for at most one slot's four quarters.
// Count the other bursts that began to wait in the middle of a slot and were granted under
// the lock.
function automatic int unsigned check_slot_grants();
  int open_slot;
  int unsigned mid_slot;
  int unsigned split;
  open_slot = -1;
  mid_slot = 0;
  split = 0;
  foreach (buf_grants[index]) begin
    buf_grant_t grant;
    int at;
    int unsigned parity_before;
    grant = buf_grants[index];
    at = slot_quarter(grant);
    if (at >= 0) begin
      open_slot = (at % SectorsPerPage == SectorsPerPage - 1) ? -1 : at / SectorsPerPage;
      continue;
    end
    if (grant.port == BUF_PORT_PARITY || !grant.locked) begin
      continue;
    end

    // Another unit's burst under the lock
    if (open_slot >= 0) begin
      split++;
      report_error($sformatf("tb: buffer write of port %0d at cycle %0d went between quarters of parity slot %0d",
                             grant.port, grant.cycle, open_slot));
    end
    parity_before = 0;
    for (int earlier = index - 1; earlier >= 0; earlier--) begin
      if (buf_grants[earlier].cycle < grant.wait_since) begin
        break;
      end
      if (slot_quarter(buf_grants[earlier]) >= 0) begin
        parity_before++;
      end
    end
    if (parity_before > SectorsPerPage) begin
      report_error($sformatf("tb: buffer write of port %0d waited from cycle %0d to %0d behind %0d parity bursts",
                             grant.port, grant.wait_since, grant.cycle, parity_before));
    end

    // Find the first parity quarter granted after the wait began
    for (int later = 0; later < buf_grants.size(); later++) begin
      int first_quarter;
      if (buf_grants[later].cycle < grant.wait_since) begin
        continue;
      end
      first_quarter = slot_quarter(buf_grants[later]);
      if (first_quarter >= 0) begin
        if (first_quarter % SectorsPerPage != 0 && buf_grants[later].cycle < grant.cycle) begin
          mid_slot++;
          $display("tb: buffer write of port %0d waited from cycle %0d, in the middle of slot %0d, to cycle %0d behind %0d parity bursts",
                   grant.port, grant.wait_since, first_quarter / SectorsPerPage, grant.cycle,
                   parity_before);
        end
        break;
      end
    end
  end
  $display("tb: %0d buffer write grants, %0d other writes granted under the parity lock after waiting from the middle of a slot, %0d between quarters of a slot",
           buf_grants.size(), mid_slot, split);
  return mid_slot;
endfunction

// Both streams close stripes back to back while the metadata unit copies
// summary pages to the buffer. Each stream's row 6 stripe closes its
// superblock, whose summary copy then waits at the buffer's write arbiter
// behind the parity write-through of that stripe and of the other stream's
// stripe that follows it. Every parity program is measured from the
// acceptance of its stripe's last unit at the XOR port, with its die idle.
task automatic test_parity_summary_wait();
  int unsigned measured[2];
  longint unsigned probe_start;
  longint unsigned worst;
  int unsigned mid_slot;
  bit ok;
  if (NumBlocks > 8) begin
    report_error("tb: parity_summary_wait runs in the proof build only");
    return;
  end
  gc_world(256, 0, 0);
  bench_check.ordered_units = 1'b0;
  parity_conditions();
  cfg.pad_idle = 16'hFFFF;
  bring_up();
  u_host.quiet = 1'b1;
  write_range(0, 2 * 84);
  drain();

  // Relocate superblocks 0 and 1. For each host stripe, write its first two
  // pages, let the XOR take them, and send the final page as soon as a GC
  // stripe has programmed its second data page.
  slot_probe = 1'b1;
  buf_grants.delete();
  stripe_takes.delete();
  probe_start = mdn_tb_pkg::cycle;
  flag_by_read(10);
  flag_by_read(100);
  for (int unsigned stripe = 0; stripe < 7; stripe++) begin
    longint unsigned mark;
    $display("tb: cycle %0d, host stripe %0d", mdn_tb_pkg::cycle, stripe);
    u_host.write(168 + 12 * stripe, 8);
    repeat (8 * 256 + 500) step();
    mark = mdn_tb_pkg::cycle;
    while (!spec_gc_second_page(mark) && mdn_tb_pkg::cycle - mark < 20_000) begin
      step();
    end
    u_host.write(168 + 12 * stripe + 8, 4);
  end
  wait_erased(0, probe_start, 400_000, ok);
  wait_erased(1, probe_start, 400_000, ok);
  u_host.flush();
  drain();
  wait_gc_settled(400_000);
  slot_probe = 1'b0;
  mid_slot = check_slot_grants();

  // Time the parity program of every data stripe from its last unit's take
  worst = 0;
  measured = '{0, 0};
  foreach (stripe_takes[index]) begin
    stripe_take_t take;
    mdn_tb_chan_event parity;
    bit data_stripe;
    longint unsigned idle;
    take = stripe_takes[index];
    parity = null;
    data_stripe = 1'b0;
    foreach (chan_events[event_index]) begin
      mdn_tb_chan_event entry;
      entry = chan_events[event_index];
      if (entry.cmd.op != CH_PROGRAM || entry.cmd.block != take.stripe.sb ||
          entry.cmd.page != take.stripe.row ||
          entry.die / GroupWidth != take.stripe.group_base / GroupWidth) begin
        continue;
      end
      if (entry.kind == mdn_tb_chan_event::KIND_PARITY && entry.issue_cycle > take.cycle &&
          parity == null) begin
        parity = entry;
      end
      if (entry.kind inside {mdn_tb_chan_event::KIND_DATA, mdn_tb_chan_event::KIND_GC_DATA}) begin
        data_stripe = 1'b1;
      end
    end
    if (parity == null) begin
      report_error($sformatf("tb: no parity program for superblock %0d row %0d", take.stripe.sb,
                             take.stripe.row));
      continue;
    end
    if (!data_stripe) begin
      continue;
    end
    idle = (parity.issue_cycle - take.cycle) -
        bench_check.busy_cycles(parity.die, take.cycle, parity.issue_cycle);
    measured[take.stripe.stream]++;
    $display("tb: %s stripe of superblock %0d row %0d: last unit at %0d, parity %0d cycles later, %0d with the die idle",
             take.stripe.stream == STREAM_GC ? "GC" : "host", take.stripe.sb, take.stripe.row,
             take.cycle, parity.issue_cycle - take.cycle, idle);
    if (idle > worst) begin
      worst = idle;
    end
    if (idle > ParityTarget) begin
      report_error($sformatf("tb: parity of superblock %0d row %0d %0d cycles after its stripe's last unit, target %0d",
                             take.stripe.sb, take.stripe.row, idle, ParityTarget));
    end
  end
  $display("MEASURE top_parity_summary_wait_max=%0d", worst);
  if (measured[STREAM_HOST] == 0 || measured[STREAM_GC] == 0) begin
    report_error("tb: both streams must close stripes");
  end
  if (mid_slot == 0) begin
    pair_not_reached("no summary burst began to wait in the middle of a slot's write-through");
  end
  read_all(252);
  gc_checkpoint(252);
endtask

// Process of this test, after those of the other tests so that their random
// streams stay as they were
initial begin
  wait (test_chosen);
  if (test_name == "parity_summary_wait") begin
    test_claimed = 1'b1;
    test_parity_summary_wait();
    finish_test();
  end
end
