// L2P write-back order against program reports, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

// LBAs between two lines of one map-cache set, and the lines used in that set
localparam int unsigned OrderSetStride = CacheLines / 4 * 8;
localparam int unsigned OrderSetLines = 5;
localparam int unsigned OrderLongProgram = 150_000;

// L2P entries in DRAM that name a data page still running on NAND
function automatic int unsigned order_unreported_entries(int unsigned first_lba,
                                                         int unsigned count);
  int unsigned found;
  found = 0;
  for (int unsigned lba = first_lba; lba < first_lba + count; lba++) begin
    l2p_entry_t where;
    where = l2p_entry_t'(bench_check.l2p_entry(lba));
    foreach (chan_events[index]) begin
      if (!chan_events[index].done && chan_events[index].cmd.op == CH_PROGRAM &&
          chan_events[index].die == where.die && chan_events[index].cmd.block == where.block &&
          chan_events[index].cmd.page == where.page) begin
        $display("tb: cycle %0d, L2P of lba %0d in DRAM names die %0d block %0d page %0d, whose program has not reported",
                 mdn_tb_pkg::cycle, lba, where.die, where.block, where.page);
        found++;
      end
    end
  end
  return found;
endfunction

// A line dirtied by a host write whose program is still running is evicted by
// misses into its set after a clean and a save. The reset then ends the
// program, and after the load the written LBAs must read their data from
// before the write, never the erased page.
task automatic test_l2p_evict_pending();
  longint unsigned clean_cycle;
  longint unsigned start;
  int unsigned early;
  new_world(OrderSetStride * OrderSetLines);
  chan_knobs.latency(40, 200, 400, 1000);
  bring_up();
  u_host.quiet = 1'b1;

  // One page in each line of set 0, then a clean and a save at rest
  $display("tb: %0d lines of one map-cache set, %0d LBAs apart", OrderSetLines, OrderSetStride);
  for (int unsigned line = 0; line < OrderSetLines; line++) begin
    u_host.write(line * OrderSetStride, SectorsPerPage);
  end
  u_host.flush();
  drain(400_000);
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();

  // Overwrite the first line with a program that outlasts the test
  chan_knobs.latency(40, 200, OrderLongProgram, OrderLongProgram);
  u_host.write(0, SectorsPerPage);
  start = mdn_tb_pkg::cycle;
  while (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0 &&
         mdn_tb_pkg::cycle - start < 20_000) begin
    step();
  end
  if (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0) begin
    pair_not_reached("the overwrite never reached NAND");
  end
  repeat (200) step();
  $display("tb: cycle %0d, overwrite of lbas 0 to %0d on NAND", mdn_tb_pkg::cycle,
           SectorsPerPage - 1);

  // Miss into the set until the dirty line has been chosen as a victim
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned line = 1; line < OrderSetLines; line++) begin
      u_host.read(line * OrderSetStride, 1);
      repeat (300) step();
    end
  end
  repeat (2_000) step();
  early = order_unreported_entries(0, SectorsPerPage);
  if (count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1) == 0) begin
    pair_not_reached("the overwrite reported before the reset");
  end
  if (early != 0) begin
    report_error($sformatf("tb: %0d L2P entries in DRAM name a page whose program has not reported",
                           early));
  end

  // Reset without quiesce, load the saved table and read every written LBA
  u_host.abort();
  $display("tb: cycle %0d, reset with %0d commands in flight", mdn_tb_pkg::cycle,
           u_host.outstanding());
  show_pending_programs();
  reset_dut(20);
  model.reset_without_quiesce(clean_cycle);
  u_host.resume();
  chan_knobs.latency(40, 200, 400, 1000);
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  for (int unsigned line = 0; line < OrderSetLines; line++) begin
    u_host.read(line * OrderSetStride, SectorsPerPage);
  end
  drain(400_000);
  quiesce_and_save();
  reload_check_l2p(OrderSetStride * OrderSetLines);
endtask

// Erases that ran on NAND after the given cycle and have reported
function automatic int unsigned order_erases_since(longint unsigned since);
  int unsigned total;
  total = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].cmd.op == CH_ERASE && chan_events[index].done &&
        chan_events[index].issue_cycle > since) begin
      total++;
    end
  end
  return total;
endfunction

// After a clean and a save at rest, overwrites make GC relocate and erase a
// victim. A reset after the erase, with no clean since, must leave no LBA
// whose L2P entry in DRAM still names the erased victim.
task automatic test_l2p_victim_erased();
  longint unsigned clean_cycle;
  int unsigned rounds;
  new_world(ReloadLbas);
  cfg.gc_threshold = 2;
  cfg.gc_start = 3;
  cfg.gc_handle_count = 64;
  chan_knobs.latency(40, 200, 400, 1000);
  bring_up();
  u_host.quiet = 1'b1;

  // Fill every LBA, then clean and save at rest
  write_range(0, ReloadLbas);
  drain(400_000);
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();

  // Overwrite until GC has erased a victim
  rounds = 0;
  while (order_erases_since(clean_cycle) == 0 && rounds < 12) begin
    write_range(0, ReloadLbas - 16);
    drain(400_000);
    rounds++;
    $display("tb: cycle %0d, overwrite round %0d, %0d erases since the clean", mdn_tb_pkg::cycle,
             rounds, order_erases_since(clean_cycle));
  end
  if (order_erases_since(clean_cycle) == 0) begin
    pair_not_reached("GC erased no victim after the clean");
  end
  repeat (2_000) step();

  // Reset without quiesce, load the saved table and read every LBA
  u_host.abort();
  $display("tb: cycle %0d, reset after %0d erases since the clean", mdn_tb_pkg::cycle,
           order_erases_since(clean_cycle));
  reset_dut(20);
  model.reset_without_quiesce(clean_cycle);
  u_host.resume();
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  read_all(ReloadLbas);
  drain(400_000);
  quiesce_and_save();
  reload_check_l2p(ReloadLbas);
endtask
