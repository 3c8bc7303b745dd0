// Reset without quiesce, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

localparam int unsigned ReloadLbas = 128;

bit reload_stop;
bit reload_running;
int unsigned reload_sent;

// Random writes, trims and reads until reload_stop is set
task automatic reload_traffic(int unsigned lba_count);
  reload_running = 1'b1;
  reload_sent = 0;
  while (!reload_stop) begin
    int unsigned count;
    int unsigned lba;
    int unsigned pick;
    count = $urandom_range(4, 1);
    lba = $urandom_range(lba_count - count);
    pick = $urandom_range(99);
    if (pick < 55) begin
      u_host.write(lba, count);
    end else if (pick < 65) begin
      u_host.trim(lba, count);
    end else begin
      u_host.read(lba, count);
    end
    reload_sent++;
    if (reload_sent % 100 == 0) begin
      $display("tb: cycle %0d, %0d commands sent, %0d in flight", mdn_tb_pkg::cycle, reload_sent,
               u_host.outstanding());
    end
    repeat ($urandom_range(60)) step();
  end
  reload_running = 1'b0;
endtask

// Data programs running on NAND, with the LBAs of their sectors
function automatic void show_pending_programs();
  foreach (chan_events[index]) begin
    string lbas;
    if (chan_events[index].done || !(chan_events[index].kind inside {mdn_tb_chan_event::KIND_DATA,
                                                                   mdn_tb_chan_event::KIND_GC_DATA})) begin
      continue;
    end
    lbas = "";
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      mdn_tb_unit_data unit;
      unit = buffer.get_unit(chan_events[index].cmd.handle[sector]);
      if (unit != null && unit.is_pattern && model.seed_lba.exists(unit.seed)) begin
        lbas = {lbas, $sformatf(" %0d", model.seed_lba[unit.seed])};
      end else begin
        lbas = {lbas, " -"};
      end
    end
    $display("tb: on NAND at the reset: %s, LBAs%s", chan_events[index].describe(), lbas);
  end
endfunction

// Programs and erases of one page seen at the channel ports
function automatic string page_history(int unsigned die, int unsigned block, int unsigned page);
  string text;
  longint unsigned last_reset;
  text = "";
  last_reset = reset_cycles.size() == 0 ? 0 : reset_cycles[reset_cycles.size()-1];
  foreach (chan_events[index]) begin
    if (chan_events[index].die != die || chan_events[index].cmd.block != block) begin
      continue;
    end
    if (chan_events[index].cmd.op == CH_ERASE) begin
      text = {text, $sformatf(", erased at cycle %0d", chan_events[index].issue_cycle)};
    end else if (chan_events[index].cmd.op == CH_PROGRAM && chan_events[index].cmd.page == page) begin
      text = {text, $sformatf(", %s programmed at cycle %0d%s", chan_events[index].kind.name(),
                              chan_events[index].issue_cycle,
                              chan_events[index].done ? "" :
                              chan_events[index].issue_cycle < last_reset ?
                              " and cut by the reset" : " and still running")};
    end
  end
  return text == "" ? ", never programmed" : text;
endfunction

function automatic int unsigned count_programs(mdn_tb_chan_event::kind_e kind, bit pending_only);
  int unsigned total;
  total = 0;
  foreach (chan_events[index]) begin
    if (chan_events[index].kind == kind && (!pending_only || !chan_events[index].done)) begin
      total++;
    end
  end
  return total;
endfunction

// Every LBA's L2P entry names a page that holds the model's data
function automatic void reload_check_l2p(int unsigned lba_count);
  for (int unsigned lba = 0; lba < lba_count; lba++) begin
    logic [31:0] entry;
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    entry = bench_check.l2p_entry(lba);
    if (!model.lbas.exists(lba) || model.lbas[lba].trimmed) begin
      if (entry != L2pUnmapped) begin
        report_error($sformatf("tb: L2P of lba %0d is %08h, expected unmapped", lba, entry));
      end
      continue;
    end
    where = l2p_entry_t'(entry);
    unit = entry == L2pUnmapped || entry == L2pLost ? null :
        bench_check.page_sector(where.die, where.block, where.page, where.sector);
    if (unit == null || !unit.is_seed(model.lbas[lba].seed)) begin
      report_error($sformatf("tb: L2P of lba %0d is %08h holding %s, expected %016h", lba, entry,
                             unit == null ? "nothing" : unit.describe(), model.lbas[lba].seed));
    end
  end
endfunction

// Host writes, trims and GC relocations in flight, then the map-cache clean,
// the table save and the reset in the order of the interface guide (Reset),
// then the table load. Every LBA must read its data from before the clean
// or that of a write or trim in flight.
task automatic test_reset_reload();
  longint unsigned clean_cycle;
  longint unsigned start;
  int unsigned delay;
  int unsigned choices;
  int unsigned erased_before;
  logic [31:0] loaded[ReloadLbas];
  new_world(ReloadLbas);
  cfg.gc_threshold = 2;
  cfg.gc_start = 3;
  cfg.gc_handle_count = 64;
  chan_knobs.latency(40, 200, 400, 3000);
  bring_up();
  u_host.quiet = 1'b1;

  // Fill every LBA
  write_range(0, ReloadLbas);
  drain();

  // Traffic until GC has relocated, then on for a random time
  reload_stop = 1'b0;
  fork
    reload_traffic(ReloadLbas);
  join_none
  start = mdn_tb_pkg::cycle;
  while (count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b0) == 0 &&
         mdn_tb_pkg::cycle - start < 600_000) begin
    repeat (64) step();
  end
  if (count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b0) == 0) begin
    pair_not_reached("no GC data page was programmed");
  end
  delay = $urandom_range(40_000);
  $display("tb: cycle %0d, first GC data page seen, reset sequence in %0d cycles",
           mdn_tb_pkg::cycle, delay);
  repeat (delay) step();

  // Clean and save while the traffic goes on, then reset
  clean_cycle = mdn_tb_pkg::cycle;
  u_fw.map_clean();
  u_fw.table_save();
  repeat ($urandom_range(300)) step();
  reload_stop = 1'b1;
  u_host.abort();
  $display("tb: cycle %0d, reset with %0d commands, %0d host and %0d GC data programs in flight (clean from cycle %0d)",
           mdn_tb_pkg::cycle, u_host.outstanding(),
           count_programs(mdn_tb_chan_event::KIND_DATA, 1'b1),
           count_programs(mdn_tb_chan_event::KIND_GC_DATA, 1'b1), clean_cycle);
  show_pending_programs();
  reset_dut(20);
  while (reload_running) begin
    step();
  end
  model.reset_without_quiesce(clean_cycle);
  u_host.resume();
  choices = model.reset_seeds.num();
  $display("tb: %0d LBAs may hold more than one value", choices);

  // Load the saved table and resume
  step();
  u_fw.configure();
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  erased_before = flash.erased_reads;

  // Every LBA against the values it may hold, from the map as loaded
  for (int unsigned lba = 0; lba < ReloadLbas; lba++) begin
    loaded[lba] = bench_check.l2p_entry(lba);
  end
  read_all(ReloadLbas);
  for (int unsigned lba = 0; lba < ReloadLbas; lba++) begin
    l2p_entry_t where;
    mdn_tb_unit_data unit;
    where = l2p_entry_t'(loaded[lba]);
    unit = loaded[lba] == L2pUnmapped ? null :
        bench_check.page_sector(where.die, where.block, where.page, where.sector);
    if (model.reset_seeds.exists(lba) || (loaded[lba] != L2pUnmapped &&
                                          (unit == null || !unit.is_pattern))) begin
      $display("tb: lba %0d, L2P %08h after the load (die %0d block %0d page %0d sector %0d)%s",
               lba, loaded[lba], where.die, where.block, where.page, where.sector,
               loaded[lba] == L2pUnmapped ? "" : page_history(where.die, where.block, where.page));
    end
  end

  // More traffic with GC, then every LBA and the map
  reload_stop = 1'b0;
  fork
    reload_traffic(ReloadLbas);
  join_none
  repeat (NumBlocks > 8 ? 400_000 : 60_000) step();
  reload_stop = 1'b1;
  while (reload_running) begin
    step();
  end
  drain(400_000);
  read_all(ReloadLbas);
  $display("tb: %0d NAND reads found an erased page after the reset",
           flash.erased_reads - erased_before);
  quiesce_and_save();
  reload_check_l2p(ReloadLbas);
endtask
