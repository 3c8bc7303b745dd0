// Firmware model over APB

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module mdn_tb_fw
  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_tb_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  localparam int unsigned PollLimit = 2_000_000;

  int unsigned        accesses;
  int unsigned        errors;
  log_entry_t         log_entries[$];


  // Completed accesses, sampled at the edge
  bit                 done_q;
  logic        [31:0] rdata_q;
  bit                 slverr_q;

  always @(posedge clk_i) begin
    done_q   <= psel_o && penable_o && pready_i === 1'b1;
    rdata_q  <= prdata_i;
    slverr_q <= pslverr_i;
  end

  // Move to just after the next clock edge, where every clocked update of
  // that edge has landed in either simulator
  task automatic step();
    @(posedge clk_i);
    #1;
  endtask

  // One APB transfer, run by the server below. Every caller shares the one
  // server process, so that the transfer is written out once.
  typedef struct {
    int unsigned id;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } request_t;

  request_t           requests       [$];
  int unsigned        request_serial;
  logic        [31:0] answer_rdata   [int unsigned];
  bit                 answer_slverr  [int unsigned];
  event               request_posted;
  event               request_done;

  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit slverr);
    int unsigned id;
    id = ++request_serial;
    requests.push_back('{id: id, write: write, addr: addr, wdata: wdata});
    ->request_posted;
    while (!answer_rdata.exists(
        id
    )) begin
      @(request_done);
    end
    rdata  = answer_rdata[id];
    slverr = answer_slverr[id];
    answer_rdata.delete(id);
    answer_slverr.delete(id);
  endtask

  // Setup phase at once, then access phases until ready
  initial begin : server
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    forever begin
      request_t request;
      int unsigned waits;
      while (requests.size() == 0) begin
        @(request_posted);
      end
      request = requests.pop_front();
      psel_o = 1'b1;
      penable_o = 1'b0;
      pwrite_o = request.write;
      paddr_o = request.addr;
      pwdata_o = request.wdata;
      step();
      penable_o = 1'b1;
      waits = 0;
      do begin
        step();
        waits++;
        if (waits > 64) begin
          report_error($sformatf("fw: APB access at %03h never completed", request.addr));
          break;
        end
      end while (!done_q);
      if (waits > 1) begin
        $display("fw: cycle %0d APB access at %03h waited %0d cycles for pready", cycle,
                 request.addr, waits - 1);
      end
      answer_rdata[request.id] = rdata_q;
      answer_slverr[request.id] = slverr_q;
      psel_o = 1'b0;
      penable_o = 1'b0;
      accesses++;
      ->request_done;
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    bit slverr;
    access (1'b1, addr, value, unused, slverr);
    if (slverr) begin
      errors++;
      report_error($sformatf("fw: write of %08h to %03h answered with pslverr", value, addr));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    bit slverr;
    access (1'b0, addr, '0, value, slverr);
    if (slverr) begin
      errors++;
      report_error($sformatf("fw: read of %03h answered with pslverr", addr));
    end
    if ($isunknown(value)) begin
      errors++;
      report_error($sformatf("fw: read of %03h returned unknown bits %08h", addr, value));
    end
  endtask

  task automatic write_base(input logic [11:0] addr_lo, input logic [39:0] base);
    write_reg(addr_lo, base[31:0]);
    write_reg(addr_lo + 12'h4, 32'(base[39:32]));
  endtask

  // Configuration registers from the shared configuration
  task automatic configure();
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

  // L2P table of a new drive and cleared superblock records
  function automatic void prepare_dram(logic [MaxDies-1:0] retired[int unsigned]);
    dram.fill(cfg.l2p_base, longint'(cfg.capacity) * 4, '1);
    for (int unsigned sb = 0; sb < NumBlocks; sb++) begin
      sb_record_t record;
      record = '0;
      if (retired.exists(sb)) begin
        record.retired = retired[sb];
      end
      dram.write_bits(cfg.record_base + 40'(sb * SbRecordBytes), SbRecordBytes / 16, 1024'(record));
    end
  endfunction

  task automatic wait_status(input logic [31:0] mask, input logic [31:0] value, input string what,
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

  task automatic table_command(input logic [31:0] command, input string what);
    bit ok;
    $display("fw: %s", what);
    write_reg(RegCommand, command);
    step();
    wait_status(StatusTableBusy, '0, {what, " done"}, ok);
  endtask

  task automatic table_init();
    bit ok;
    table_command(CommandTableInit, "table init");
    wait_status(StatusTableReady, StatusTableReady, "TABLE_READY", ok);
  endtask

  task automatic table_load();
    bit ok;
    table_command(CommandTableLoad, "table load");
    wait_status(StatusTableReady, StatusTableReady, "TABLE_READY", ok);
  endtask

  task automatic table_save();
    table_command(CommandTableSave, "table save");
  endtask

  task automatic map_clean();
    bit ok;
    $display("fw: map clean");
    write_reg(RegCommand, CommandMapClean);
    step();
    wait_status(StatusCleanBusy, '0, "map clean done", ok);
  endtask

  task automatic enable();
    bit ok;
    $display("fw: enable");
    write_reg(RegCtrl, CtrlEnable);
    wait_status(StatusPadReady | StatusEnabled, StatusPadReady | StatusEnabled, "PAD_READY", ok);
  endtask

  task automatic quiesce();
    bit ok;
    $display("fw: quiesce");
    write_reg(RegCtrl, CtrlEnable | CtrlQuiesce);
    wait_status(StatusIdle, StatusIdle, "IDLE", ok);
  endtask

  // Whole start-up sequence of a new drive
  task automatic start(logic [MaxDies-1:0] retired[int unsigned]);
    configure();
    prepare_dram(retired);
    table_init();
    enable();
  endtask

  // Stop cleanly and leave the map and the table in DRAM
  task automatic checkpoint();
    quiesce();
    map_clean();
    table_save();
  endtask

  // Drain the error log into log_entries
  task automatic read_log();
    logic [31:0] head;
    logic [31:0] info;
    for (int unsigned entry = 0; entry < 64; entry++) begin
      read_reg(RegErrLogHead, head);
      if ((head & ErrLogValid) == 0) begin
        return;
      end
      read_reg(RegErrLogInfo, info);
      log_entries.push_back('{src: head[7:4], code: head[3:0], info: info});
      $display("fw: error log source %0d code %0d info %08h", head[7:4], head[3:0], info);
      write_reg(RegErrLogPop, 32'h1);
    end
  endtask

  function automatic int unsigned count_log(logic [3:0] code);
    int unsigned found;
    found = 0;
    foreach (log_entries[index]) begin
      if (log_entries[index].code == code) begin
        found++;
      end
    end
    return found;
  endfunction

endmodule
