// Firmware register sequences

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package mdn_tb_fw_pkg;

  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_tb_regs_pkg::*;

  localparam int unsigned PollLimit = 2_000_000;

  // One APB transfer, carried out by the server process of the firmware model
  typedef struct {
    int unsigned id;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } request_t;

  request_t           requests      [$];
  int unsigned        request_serial;
  logic        [31:0] answer_rdata  [int unsigned];
  bit                 answer_slverr [int unsigned];
  event               request_posted;
  event               request_done;

  // The sequences are class methods because Verilator inlines every module
  // task into each caller, and every test calls these many times.
  class mdn_tb_fw_api;

    int unsigned errors;

    // Move to just after the next clock edge, as the module's step does
    task step();
      longint unsigned now;
      now = cycle;
      wait (cycle != now);
      #1;
    endtask

    task access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit slverr);
      int unsigned id;
      id = ++request_serial;
      requests.push_back('{id: id, write: write, addr: addr, wdata: wdata});
      ->request_posted;
      while (!answer_rdata.exists(id)) begin
        @(request_done);
      end
      rdata  = answer_rdata[id];
      slverr = answer_slverr[id];
      answer_rdata.delete(id);
      answer_slverr.delete(id);
    endtask

    task write_reg(input logic [11:0] addr, input logic [31:0] value);
      logic [31:0] unused;
      bit slverr;
      access(1'b1, addr, value, unused, slverr);
      if (slverr) begin
        errors++;
        report_error($sformatf("fw: write of %08h to %03h answered with pslverr", value, addr));
      end
    endtask

    task read_reg(input logic [11:0] addr, output logic [31:0] value);
      bit slverr;
      access(1'b0, addr, '0, value, slverr);
      if (slverr) begin
        errors++;
        report_error($sformatf("fw: read of %03h answered with pslverr", addr));
      end
      if ($isunknown(value)) begin
        errors++;
        report_error($sformatf("fw: read of %03h returned unknown bits %08h", addr, value));
      end
    endtask

    task write_base(input logic [11:0] addr_lo, input logic [39:0] base);
      write_reg(addr_lo, base[31:0]);
      write_reg(addr_lo + 12'h4, 32'(base[39:32]));
    endtask

    // Configuration registers from the shared configuration
    task configure();
      $display("fw: configuring capacity %0d, buffer base %010h", cfg.capacity, cfg.buffer_base);
      write_reg(RegCapacity, cfg.capacity);
      write_base(RegL2pBaseLo, cfg.l2p_base);
      write_base(RegRecordBaseLo, cfg.record_base);
      write_base(RegStagingBaseLo, cfg.staging_base);
      write_base(RegTableBaseLo, cfg.table_base);
      write_base(RegBufferBaseLo, cfg.buffer_base);
      write_reg(RegParityHandle, 32'(cfg.parity_handle_base));
      write_reg(RegPadHandle, 32'(cfg.pad_handle));
      write_reg(RegSummaryHandle, 32'(cfg.summary_handle_base));
      write_reg(RegGcHandle, 32'(cfg.gc_handle_base));
      write_reg(RegGcHandleCount, 32'(cfg.gc_handle_count));
      write_reg(RegReconHandle, 32'(cfg.recon_handle_base));
      write_reg(RegPadIdle, 32'(cfg.pad_idle));
      write_reg(RegReadBurst, 32'(cfg.read_burst));
      write_reg(RegFailThreshold, 32'(cfg.fail_threshold));
      write_reg(RegGcThreshold, 32'(cfg.gc_threshold));
      write_reg(RegWlThreshold, 32'(cfg.wl_threshold));
      write_reg(RegGcStart, 32'(cfg.gc_start));
      write_reg(RegWlRatio, 32'(cfg.wl_ratio));
    endtask

    task wait_status(input logic [31:0] mask, input logic [31:0] value, input string what,
                     output bit ok);
      logic [31:0] status;
      ok = 1'b0;
      for (int unsigned poll = 0; poll < PollLimit; poll++) begin
        read_reg(RegStatus, status);
        if ((status & mask) == value) begin
          ok = 1'b1;
          return;
        end
        repeat (8) step();
      end
      errors++;
      report_error($sformatf("fw: STATUS never reached %s (last %08h)", what, status));
    endtask

    task table_command(input logic [31:0] command, input string what);
      bit ok;
      $display("fw: %s", what);
      write_reg(RegCommand, command);
      step();
      wait_status(StatusTableBusy, '0, {what, " done"}, ok);
    endtask

    task table_init();
      bit ok;
      table_command(CommandTableInit, "table init");
      wait_status(StatusTableReady, StatusTableReady, "TABLE_READY", ok);
    endtask

    task table_load();
      bit ok;
      table_command(CommandTableLoad, "table load");
      wait_status(StatusTableReady, StatusTableReady, "TABLE_READY", ok);
    endtask

    task table_save();
      table_command(CommandTableSave, "table save");
    endtask

    task map_clean();
      bit ok;
      $display("fw: map clean");
      write_reg(RegCommand, CommandMapClean);
      step();
      wait_status(StatusCleanBusy, '0, "map clean done", ok);
    endtask

    task enable();
      bit ok;
      $display("fw: enable");
      write_reg(RegCtrl, CtrlEnable);
      wait_status(StatusPadReady | StatusEnabled, StatusPadReady | StatusEnabled, "PAD_READY", ok);
    endtask

    task quiesce();
      bit ok;
      $display("fw: quiesce");
      write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
      wait_status(StatusIdle, StatusIdle, "IDLE", ok);
    endtask

  endclass

  mdn_tb_fw_api fw_api = new();

endpackage
