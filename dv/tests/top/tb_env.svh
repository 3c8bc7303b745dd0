// Bench set-up, reset and verdict, included in the bench module

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

string test_name;
mdn_ref_model model;
mdn_tb_checker bench_check;
longint unsigned max_cycles;
int unsigned host_handle_base;
int unsigned host_handle_count;
logic [MaxDies-1:0] retired[int unsigned];

// Move to just after the next clock edge, where every clocked update of
// that edge has landed in either simulator
task automatic step();
  @(posedge clk);
  #1;
endtask

// Stop a test that runs away
task automatic start_watchdog();
  if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
    max_cycles = 2_000_000;
  end
  fork
    begin
      while (mdn_tb_pkg::cycle < max_cycles) begin
        step();
      end
      report_error($sformatf(
                   "tb: watchdog, test %s still running after %0d cycles", test_name, max_cycles));
      finish_test();
    end
  join_none
endtask

// Configuration of a new drive, with the handles the block owns kept apart
// from the host's
function automatic void default_config(int unsigned capacity);
  cfg = '0;
  cfg.capacity = capacity;
  cfg.l2p_base = 40'h00_1000_0000;
  cfg.record_base = 40'h00_2000_0000;
  cfg.staging_base = 40'h00_3000_0000;
  cfg.table_base = 40'h00_4000_0000;
  cfg.buffer_base = 40'h80_0000_0000;
  cfg.parity_handle_base = 20'h00100;
  cfg.pad_handle = 20'h00140;
  cfg.summary_handle_base = 20'h00180;
  cfg.gc_handle_base = 20'h00200;
  cfg.gc_handle_count = 20'd32;
  cfg.recon_handle_base = 20'h00300;
  cfg.pad_idle = 16'd1024;
  cfg.read_burst = 8'd8;
  cfg.fail_threshold = 8'd4;
  cfg.gc_threshold = '0;
  cfg.wl_threshold = 14'd1000;

  // Keep GC to flagged superblocks unless a test asks for more, so that the
  // main-path checks see the placement they predict
  cfg.gc_start = '0;
  cfg.wl_ratio = 8'd4;
  host_handle_base = 'h1000;
  host_handle_count = 'h4000;
endfunction

// Fresh models, as for a new drive
function automatic void new_world(int unsigned capacity);
  create_world();
  default_config(capacity);
  buffer.base = cfg.buffer_base;
  model = new(capacity);
  bench_check = new(model);
  void'($value$plusargs("table_entry_bits=%d", bench_check.table_entry_bits));
  retired.delete();
  u_host.attach(model, host_handle_base, host_handle_count);
endfunction

// Assert reset for some cycles; reset starts high so that a random start
// state sees the falling edge
task automatic reset_dut(int unsigned cycles = 8);
  enable_allowed = 1'b0;
  quiesced = 1'b0;
  if ($time == 0) begin
    #1;
  end else begin
    @(negedge clk);
  end
  rst_n = 1'b0;
  reset_cycles.push_back(mdn_tb_pkg::cycle);
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
endtask

// LBA space of the directed tests, well inside what the proof build holds
function automatic int unsigned small_capacity();
  return NumBlocks > 8 ? 65536 : 256;
endfunction

// Configure, initialize the table and enable, straight after a reset
task automatic start_drive();
  step();
  u_fw.configure();
  u_fw.prepare_dram(retired);
  bench_check.retired = retired;
  u_fw.table_init();
  enable_allowed = 1'b1;
  u_fw.enable();
  check_pad_zeroed();
endtask

task automatic bring_up();
  reset_dut();
  start_drive();
endtask

function automatic void check_pad_zeroed();
  if (!buffer.holds_seed(cfg.pad_handle, mdn_tb_unit_data::ZeroSeed)) begin
    mdn_tb_unit_data unit;
    unit = buffer.get_unit(cfg.pad_handle);
    report_error($sformatf("tb: PAD_READY is set but the pad handle holds %s", unit.describe()));
  end
endfunction

// Stop intake, drain and leave the map and the table in DRAM
task automatic quiesce_and_save();
  u_fw.write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
  repeat (2) step();
  quiesced = 1'b1;
  u_fw.quiesce();
  u_fw.map_clean();
  u_fw.table_save();
endtask

task automatic drain(longint unsigned limit = 200_000);
  bit ok;
  u_host.drain(limit, ok);
  if (!ok) begin
    report_error($sformatf(
                 "tb: %0d commands still in flight after %0d cycles", u_host.outstanding(), limit));
  end
endtask

// Full checkpoint: quiesce, clean, save, then compare everything
task automatic checkpoint(int unsigned lba_count);
  drain();
  quiesce_and_save();
  bench_check.check_checkpoint(lba_count);
endtask

task automatic finish_test();
  int unsigned total;
  u_fw.read_log();
  total = error_count + u_checks.failures;
  $display("tb: %0d cycles, %0d commands sent, %0d completed, %0d unit completions",
           mdn_tb_pkg::cycle, u_host.sent, u_host.completed, u_host.unit_completions);
  $display(
      "tb: nand %0d programs (%0d failed), %0d reads, %0d erases; loc own %0d write %0d unmapped %0d uncorrectable %0d",
      flash.programs, flash.program_failures, flash.reads, flash.erases, u_host.loc_count[0],
      u_host.loc_count[1], u_host.loc_count[3], u_host.loc_count[4]);
  if (total == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("tb: %0d errors", total);
    $display("TEST FAILED");
  end
  $finish;
endtask
