// GC monitors, table images and helpers, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

mdn_ref_gc gc_model;
mdn_tb_stripe_check stripes;

// A write waiting this long at the command port with the free count at the
// GC threshold is taken as waiting for credits, unless the test polls STATUS
localparam int unsigned CreditWaitCycles = 10000;

// Reads of STATUS while a test polls it, which tell the GC model when host
// writes wait for credits and when the host stream waits for a superblock
bit status_polling;
longint unsigned sb_wait_cycles;

longint unsigned write_wait_cycles;
int lowest_free;
int free_now;
longint unsigned longest_write_wait;
longint unsigned credit_wait_cycles;
bit gc_recon_present;
bit gc_trace = $test$plusargs("gc_trace");

// Record reads on the GC DRAM port mark each victim; every channel command
// goes to the GC model and the stripe check
always @(posedge clk) begin
  if (rst_n && gc_model != null) begin
    if (dram_arvalid && dram_arready && dram_arid[AxiIdW-1-:AxiPortW] == DRAM_PORT_GC &&
        dram_araddr >= cfg.record_base &&
        dram_araddr < cfg.record_base + 40'(NumBlocks * SbRecordBytes) &&
        ((dram_araddr - cfg.record_base) & 40'(SbRecordBytes - 1)) == 0) begin
      gc_model.note_pick(int'((dram_araddr - cfg.record_base) >> SbRecordShift),
                         mdn_tb_pkg::cycle);
    end
    gc_model.observe(mdn_tb_pkg::cycle);
    stripes.observe();

    // Writes held at the port
    if (host_cmd_valid && !host_cmd_ready && host_cmd.op == HOST_WRITE) begin
      write_wait_cycles++;
    end else begin
      write_wait_cycles = 0;
    end
    if (write_wait_cycles > longest_write_wait) begin
      longest_write_wait = write_wait_cycles;
    end
    if (mdn_tb_pkg::cycle % 64 == 0) begin
      free_now = gc_model.free_low(mdn_tb_pkg::cycle) + 2;
      if (free_now < lowest_free) begin
        lowest_free = free_now;
      end
    end
    if (!status_polling) begin
      gc_model.credit_wait = write_wait_cycles > CreditWaitCycles &&
          free_now <= int'(cfg.gc_threshold);
      if (gc_model.credit_wait) begin
        credit_wait_cycles++;
      end
    end
  end
end

// Read STATUS back to back until the test stops the polling. The held bits
// of each read cover the cycles since the read before, which ended no later
// than that read returned.
task automatic poll_status_start();
  status_polling = 1'b1;
  gc_model.credit_wait = 1'b0;
  fork
    begin
      logic [31:0] value;
      longint unsigned since;
      u_fw.read_reg(RegStatus, value);
      since = mdn_tb_pkg::cycle;
      while (status_polling) begin
        u_fw.read_reg(RegStatus, value);
        gc_model.note_status(since, (value & StatusCreditHeld) != 0);
        if ((value & StatusCreditHeld) != 0) begin
          credit_wait_cycles += mdn_tb_pkg::cycle - since;
        end
        if ((value & StatusSbHeld) != 0) begin
          sb_wait_cycles += mdn_tb_pkg::cycle - since;
        end
        since = mdn_tb_pkg::cycle;
      end
    end
  join_none
endtask

task automatic poll_status_stop();
  status_polling = 1'b0;
  repeat (8) step();
endtask

// Reads the scheduler holds for reconstruction, read from inside it for the
// report only
int unsigned max_held_reads;
`ifndef MDN_GATES
always @(posedge clk) begin
  if (int'(u_dut.u_sched.u_core.u_pools.hold_count_q) > max_held_reads) begin
    max_held_reads = int'(u_dut.u_sched.u_core.u_pools.hold_count_q);
  end
end

// With +gc_trace, print every victim pick of the GC unit with the pass
// result and free count it was made on, read from inside the unit
always @(posedge clk) begin
  if (rst_n && gc_trace && u_dut.u_gc.claim_valid_q == 1'b0 && u_dut.u_gc.can_pick &&
      !u_dut.u_gc.return_load && !u_dut.u_gc.take_load &&
      (u_dut.u_gc.pick_wl || u_dut.u_gc.pick_normal)) begin
    $display(
        "gc trace: cycle %0d pick %s sb %0d, normal sb %0d valid %0d%s, wear sb %0d valid %0d, free %0d, GC_START %0d, spread over %0d, ratio met %0d, credit wait %0d",
        mdn_tb_pkg::cycle, u_dut.u_gc.pick_wl ? "wear" : "normal",
        u_dut.u_gc.pick_wl ? u_dut.u_gc.p2_pass_q.wl_sb : u_dut.u_gc.p2_pass_q.normal_sb,
        u_dut.u_gc.p2_pass_q.normal_sb, u_dut.u_gc.p2_pass_q.normal_count,
        u_dut.u_gc.p2_pass_q.normal_flagged ? " flagged" : "", u_dut.u_gc.p2_pass_q.wl_sb,
        u_dut.u_gc.p2_pass_q.wl_count, u_dut.u_gc.free_count_i, cfg.gc_start,
        u_dut.u_gc.p2_spread_over_q, u_dut.u_gc.p2_ratio_met_q, u_dut.u_gc.credit_wait_i);
  end
end
`endif

// Fresh models with GC settings; thresholds count free superblocks
function automatic void gc_world(int unsigned capacity, int unsigned threshold, int unsigned start);
  new_world(capacity);
  cfg.gc_threshold = threshold;
  cfg.gc_start = start;
  cfg.wl_threshold = 14'd1000;
  cfg.wl_ratio = 8'd4;
  cfg.gc_handle_count = 20'd64;
  gc_model = new(model);
  stripes = new();
  write_wait_cycles = 0;
  longest_write_wait = 0;
  credit_wait_cycles = 0;
  sb_wait_cycles = 0;
  status_polling = 1'b0;
  lowest_free = NumBlocks;
  free_now = NumBlocks;
  gc_recon_present = $test$plusargs("recon");
endfunction

// Table image of a new drive: free entries with the given erase counts, and
// retired entries that keep the superblock out of use
function automatic void write_table_image(int unsigned erase_counts[int unsigned],
                                          bit retired_sbs[int unsigned]);
  for (int unsigned word = 0; word < SbWords; word++) begin
    logic [255:0] bits;
    bits = '0;
    for (int unsigned slot = 0; slot < SbPerWord; slot++) begin
      sb_entry_t entry;
      int unsigned sb;
      sb = word * SbPerWord + slot;
      entry = '0;
      entry.state = SB_FREE;
      if (sb >= NumBlocks || retired_sbs.exists(sb)) begin
        entry.state = SB_RETIRED;
      end
      if (erase_counts.exists(sb)) begin
        entry.erase_count = EraseCountW'(erase_counts[sb]);
      end
      bits[slot*bench_check.table_entry_bits+:SbEntryW] = entry;
    end
    dram.write_beat(cfg.table_base + 40'(word * 32), bits[127:0], '1);
    dram.write_beat(cfg.table_base + 40'(word * 32 + 16), bits[255:128], '1);
  end
  foreach (erase_counts[sb]) begin
    gc_model.set_erase_count(sb, erase_counts[sb]);
  end
  foreach (retired_sbs[sb]) begin
    gc_model.set_retired(sb);
    bench_check.image_retired[sb] = 1'b1;
  end
endfunction

// Start a new drive from a table image instead of an initialization
task automatic bring_up_loaded(int unsigned erase_counts[int unsigned],
                               bit retired_sbs[int unsigned]);
  reset_dut();
  step();
  u_fw.configure();
  u_fw.prepare_dram(retired);
  bench_check.retired = retired;
  write_table_image(erase_counts, retired_sbs);
  u_fw.table_load();
  enable_allowed = 1'b1;
  u_fw.enable();
  check_pad_zeroed();
endtask

// The default build scaled down: superblocks of two dies (one data page a
// row) and only a few of them in use
task automatic bring_up_scaled(int unsigned usable, int unsigned erase_counts[int unsigned]);
  bit retired_sbs[int unsigned];
  for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
    if (sb >= usable) begin
      retired_sbs[sb] = 1'b1;
    end else begin
      retired[sb] = ~MaxDies'(3);
    end
  end
  bring_up_loaded(erase_counts, retired_sbs);
endtask

// Data units one superblock holds with every die of the build
function automatic int unsigned units_per_superblock();
  mdn_ref_layout layout;
  layout = new();
  layout.build({MaxDies{1'b1}} >> (MaxDies - NumDies), 0);
  return layout.data_per_row * (PagesPerBlock - 1) * SectorsPerPage;
endfunction

// Where the data of an LBA is now
function automatic bit lba_where(int unsigned lba, output mdn_tb_nand::location_t where);
  logic [63:0] seed;
  where = '{default: 0};
  if (model.expect_lba(lba, seed) != 1) begin
    return 1'b0;
  end
  return flash.find_seed(seed, where) != 0;
endfunction

function automatic int unsigned block_of(int unsigned lba);
  mdn_tb_nand::location_t where;
  if (!lba_where(lba, where)) begin
    report_error($sformatf("tb: lba %0d is on no programmed page", lba));
  end
  return where.block;
endfunction

// Index of the newest pick of a superblock, or -1
function automatic int pick_of(int unsigned sb, longint unsigned after = 0);
  for (int index = gc_model.picks.size() - 1; index >= 0; index--) begin
    if (gc_model.picks[index].sb == sb && gc_model.picks[index].cycle >= after) begin
      return index;
    end
  end
  return -1;
endfunction

task automatic wait_pick(int unsigned sb, longint unsigned after, longint unsigned limit,
                         output bit ok);
  longint unsigned start;
  start = mdn_tb_pkg::cycle;
  while (pick_of(sb, after) < 0 && mdn_tb_pkg::cycle - start < limit) begin
    step();
  end
  ok = pick_of(sb, after) >= 0;
  if (!ok) begin
    report_error($sformatf("tb: superblock %0d was not picked within %0d cycles", sb, limit));
  end
endtask

task automatic wait_erased(int unsigned sb, longint unsigned after, longint unsigned limit,
                           output bit ok);
  longint unsigned start;
  int pick;
  start = mdn_tb_pkg::cycle;
  ok = 1'b0;
  while (mdn_tb_pkg::cycle - start < limit) begin
    pick = pick_of(sb, after);
    if (pick >= 0 && gc_model.picks[pick].erase_done_cycle != 0) begin
      ok = 1'b1;
      return;
    end
    step();
  end
  report_error($sformatf("tb: victim %0d was not erased within %0d cycles", sb, limit));
endtask

// Wait until every picked victim has been erased and no new one comes
task automatic wait_gc_settled(longint unsigned limit);
  longint unsigned start;
  longint unsigned quiet_since;
  int unsigned picks_seen;
  start = mdn_tb_pkg::cycle;
  quiet_since = mdn_tb_pkg::cycle;
  picks_seen = gc_model.picks.size();
  while (mdn_tb_pkg::cycle - start < limit) begin
    if (gc_model.picks.size() != picks_seen) begin
      picks_seen  = gc_model.picks.size();
      quiet_since = mdn_tb_pkg::cycle;
    end
    if (gc_model.victims_erased() == gc_model.picks.size() &&
        mdn_tb_pkg::cycle - quiet_since > 4 * gc_model.window + 2000) begin
      return;
    end
    step();
  end
  report_error($sformatf(
               "tb: GC still busy after %0d cycles, %0d of %0d victims erased",
               limit,
               gc_model.victims_erased(),
               gc_model.picks.size()
               ));
endtask

// Flag the superblock of an LBA for refresh with a corrected read, which
// makes it the next victim whatever the free count
task automatic flag_by_read(int unsigned lba);
  mdn_tb_nand::location_t where;
  if (!lba_where(lba, where)) begin
    report_error($sformatf("tb: lba %0d is on no programmed page", lba));
    return;
  end
  flash.read_corr_high_at[mdn_tb_nand::key(where.die, where.block, where.page)] = 1'b1;
  u_host.read(lba, 1);
endtask

// Relocation checks of a GC run: relocated units against the model, the
// stripes of the GC stream and the final state of every victim. Write
// amplification counts host and relocated units programmed, pad units left
// out, per host unit written.
task automatic gc_report(string label, longint unsigned phase_cycles, longint unsigned phase_units,
                         longint unsigned phase_programmed, longint unsigned phase_relocated);
  mdn_ref_gc::bounds_t expected;
  longint unsigned gc_pages;
  longint unsigned least;
  longint unsigned most;
  real amplification;
  stripes.settle_all();
  expected = gc_model.expected_relocations();
  gc_pages = gc_model.gc_data_programs;
  least = (expected.lo + SectorsPerPage - 1) / SectorsPerPage;
  most = (expected.hi + SectorsPerPage - 1) / SectorsPerPage + gc_model.picks.size() + 1;
  $display(
      "tb: %0d victims (%0d erased), %0d units relocated, model expects %0d to %0d; %0d GC data pages, expected %0d to %0d",
      gc_model.picks.size(), gc_model.victims_erased(), gc_model.relocated_units, expected.lo,
      expected.hi, gc_pages, least, most);
  $display("tb: credits granted %0d to %0d, %0d GC stripes and %0d in all checked against parity",
           gc_model.credits_granted.lo, gc_model.credits_granted.hi, stripes.gc_checked,
           stripes.checked);
  if (gc_model.relocated_units < expected.lo || gc_model.relocated_units > expected.hi) begin
    report_error($sformatf("tb: %0d units relocated, the model expects %0d to %0d",
                           gc_model.relocated_units, expected.lo, expected.hi));
  end
  if (gc_pages < least || gc_pages > most) begin
    report_error($sformatf("tb: %0d GC data pages, the model expects %0d to %0d", gc_pages, least,
                           most));
  end
  if (phase_units != 0 && phase_cycles != 0) begin
    amplification = real'(phase_programmed) / real'(phase_units);
    $display("MEASURE %s_write_amplification=%0.3f", label, amplification);
    $display("MEASURE %s_relocations_per_kcycle=%0.3f", label,
             1000.0 * real'(phase_relocated) / real'(phase_cycles));
  end
endtask

// The drive must have reached its GC threshold for a test to mean anything
function automatic void expect_threshold_reached();
  $display("tb: lowest free count %0d, GC_THRESHOLD %0d, GC_START %0d", lowest_free,
           cfg.gc_threshold, cfg.gc_start);
  if (lowest_free > int'(cfg.gc_threshold)) begin
    report_error($sformatf("tb: the free count never fell below %0d, GC_THRESHOLD is %0d",
                           lowest_free, cfg.gc_threshold));
  end
  if (gc_model.picks.size() == 0) begin
    report_error("tb: no victim was picked");
  end
endfunction

// Every victim erased, every stripe checked, and the drive's map and table
// against the model
task automatic gc_checkpoint(int unsigned lba_count);
  drain();
  wait_gc_settled(NumBlocks > 8 ? 2_000_000 : 400_000);
  checkpoint(lba_count);
  stripes.settle_all();
  if (flash.erased_reads != 0) begin
    report_error($sformatf("tb: %0d NAND reads found an erased page", flash.erased_reads));
  end
  if (held_handle_writes != 0) begin
    report_error($sformatf("tb: %0d writes into held GC handles", held_handle_writes));
  end
endtask
