// Firmware model over APB

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module mdn_tb_fw
  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_tb_regs_pkg::*;
  import mdn_tb_fw_pkg::*;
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

  int unsigned        accesses;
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

  // Serve the transfers that the firmware object posts: setup phase at once,
  // then access phases until ready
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

  // Register sequences of the shared firmware object
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr);
    fw_api.access(write, addr, wdata, rdata, slverr);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value);
    fw_api.write_reg(addr, value);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    fw_api.read_reg(addr, value);
  endtask

  task automatic configure();
    fw_api.configure();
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

  task automatic table_init();
    fw_api.table_init();
  endtask

  task automatic table_load();
    fw_api.table_load();
  endtask

  task automatic table_save();
    fw_api.table_save();
  endtask

  task automatic map_clean();
    fw_api.map_clean();
  endtask

  task automatic enable();
    fw_api.enable();
  endtask

  task automatic quiesce();
    fw_api.quiesce();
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
      log_entries.push_back('{src: head[11:8], code: head[4:0], info: info});
      $display("fw: error log source %0d code %0d info %08h", head[11:8], head[4:0], info);
      write_reg(RegErrLogPop, 32'h1);
    end
  endtask

  function automatic int unsigned count_log(logic [4:0] code);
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
