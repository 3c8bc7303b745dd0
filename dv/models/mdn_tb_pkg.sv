// Testbench models and shared state

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package mdn_tb_pkg;

  import mdn_pkg::*;

  int unsigned error_count;
  int unsigned expected_errors;

  // Count every mismatch, so that a test can tell its own verdict. A test of
  // the models that provokes a violation on purpose announces it first.
  function automatic void report_error(string text);
    if (expected_errors != 0) begin
      expected_errors--;
      $display("expected violation: %s", text);
      return;
    end
    error_count++;
    $error("%s", text);
  endfunction

  // GC handles named by loc 2 completions whose release the host has not
  // sent yet, with the count of such completions
  int unsigned held_handles[int unsigned];
  int unsigned held_handle_writes;

  // Report a block write into a GC handle that a host read still holds
  function automatic void check_not_held(int unsigned handle, string what);
    if (held_handles.exists(handle) && held_handles[handle] != 0) begin
      held_handle_writes++;
      report_error($sformatf(
                   "buffer: %s into GC handle %05h before the host released it", what, handle));
    end
  endfunction

  `include "mdn_tb_pattern.svh"
  `include "mdn_tb_unit_data.svh"
  `include "mdn_tb_mem.svh"
  `include "mdn_tb_buffer.svh"
  `include "mdn_tb_nand_page.svh"
  `include "mdn_tb_nand.svh"
  `include "mdn_tb_axi_knobs.svh"
  `include "mdn_tb_chan_knobs.svh"
  `include "mdn_tb_axi_burst.svh"
  `include "mdn_tb_chan_event.svh"

  // Outside world shared by the models
  mdn_tb_mem dram;
  mdn_tb_buffer buffer;
  mdn_tb_nand flash;
  mdn_tb_axi_knobs dram_knobs;
  mdn_tb_axi_knobs buf_knobs;
  mdn_tb_chan_knobs chan_knobs;

  // Configuration that firmware writes, which the models also use
  cfg_t cfg;

  // Channel commands in issue order
  mdn_tb_chan_event chan_events[$];
  longint unsigned chan_serial;

  longint unsigned cycle;
  longint unsigned reset_cycles[$];

  function automatic void create_world();
    dram = new("dram");
    buffer = new();
    flash = new();
    dram_knobs = new();
    buf_knobs = new();
    chan_knobs = new();
    chan_events.delete();
    chan_serial = 0;
    held_handles.delete();
    held_handle_writes = 0;
  endfunction

  function automatic bit in_range(logic [HandleW-1:0] handle, logic [HandleW-1:0] base,
                                  int unsigned count);
    return handle >= base && handle < base + count;
  endfunction

  // Kind of a program, told by its handles
  function automatic mdn_tb_chan_event::kind_e program_kind(chan_cmd_t cmd);
    bit all_pad;
    all_pad = 1'b1;
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (cmd.handle[sector] != cfg.pad_handle) begin
        all_pad = 1'b0;
      end
    end
    if (all_pad) begin
      return mdn_tb_chan_event::KIND_PAD;
    end
    if (in_range(cmd.handle[0], cfg.parity_handle_base, 20)) begin
      return mdn_tb_chan_event::KIND_PARITY;
    end
    if (in_range(cmd.handle[0], cfg.summary_handle_base, 16)) begin
      return mdn_tb_chan_event::KIND_SUMMARY;
    end
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      if (in_range(cmd.handle[sector], cfg.gc_handle_base, cfg.gc_handle_count)) begin
        return mdn_tb_chan_event::KIND_GC_DATA;
      end
    end
    return mdn_tb_chan_event::KIND_DATA;
  endfunction

endpackage
