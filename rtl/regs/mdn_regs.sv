// APB registers

`include "mdn_assert.svh"

module mdn_regs
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // Configuration
    output cfg_t cfg_o,

    // Table and map-cache commands
    output logic       table_cmd_valid_o,
    output table_cmd_e table_cmd_o,
    input  logic       table_busy_i,
    input  logic       table_ready_i,
    input  logic       table_done_i,
    output logic       clean_o,
    input  logic       clean_busy_i,

    // Die control and status
    output logic               die_declare_valid_o,
    output logic [   DieW-1:0] die_declare_o,
    output logic               die_clear_valid_o,
    output logic [   DieW-1:0] die_clear_o,
    output logic [   DieW-1:0] die_sel_o,
    input  logic [NumDies-1:0] die_failed_mask_i,
    input  logic [NumDies-1:0] die_excl_mask_i,
    input  logic [        7:0] die_fail_count_i,
    input  logic               die_fail_evt_i,

    // Status
    input logic [BlockW:0] free_count_i,
    input logic            pad_ready_i,
    input logic            idle_i,
    input logic            credit_wait_i,
    input logic            sb_wait_i,
    input logic            gc_no_space_i,

    // Rebuild
    input  rebuild_status_t            rebuild_status_i,
    input  logic            [BlockW:0] rebuild_ckpt_i,
    input  logic            [BlockW:0] rebuild_progress_i,
    output logic                       rebuild_ckpt_wr_valid_o,
    output logic            [BlockW:0] rebuild_ckpt_wr_o,
    input  logic                       rebuild_done_evt_i,
    input  logic                       rebuild_second_evt_i,

    // Event counters
    input logic evt_host_cmd_i,
    input logic evt_map_lookup_i,
    input logic evt_map_miss_i,
    input logic evt_nand_read_i,
    input logic evt_nand_program_i,
    input logic evt_nand_erase_i,
    input logic evt_stripe_close_i,
    input logic evt_pad_page_i,

    // Error log sources, indexed by err_src_e
    input  logic       err_valid_i[NumErrSrcs],
    output logic       err_ready_o[NumErrSrcs],
    input  err_entry_t err_i      [NumErrSrcs],

    // Interrupt
    output logic irq_o
);

  // Register offsets
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrGeometry = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrGeometry2 = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrCommand = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrCapacity = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrL2pBaseLo = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrL2pBaseHi = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrRecordBaseLo = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrRecordBaseHi = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrStagingBaseLo = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrStagingBaseHi = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrTableBaseLo = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrTableBaseHi = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrBufferBaseLo = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrBufferBaseHi = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrParityHandle = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrPadHandle = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrSummaryHandle = 12'h058;
  localparam logic [ApbAddrW-1:0] AddrGcHandle = 12'h05C;
  localparam logic [ApbAddrW-1:0] AddrGcHandleCount = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrReconHandle = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrPadIdle = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrReadBurst = 12'h06C;
  localparam logic [ApbAddrW-1:0] AddrFailThreshold = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrGcThreshold = 12'h074;
  localparam logic [ApbAddrW-1:0] AddrWlThreshold = 12'h078;
  localparam logic [ApbAddrW-1:0] AddrGcStart = 12'h07C;
  localparam logic [ApbAddrW-1:0] AddrWlRatio = 12'h08C;
  localparam logic [ApbAddrW-1:0] AddrFreeCount = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrIntStatus = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrIntEnable = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrErrLogHead = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrErrLogInfo = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrErrLogPop = 12'h098;
  localparam logic [ApbAddrW-1:0] AddrErrLogCount = 12'h09C;
  localparam logic [ApbAddrW-1:0] AddrDieSelect = 12'h0A0;
  localparam logic [ApbAddrW-1:0] AddrDieStatus = 12'h0A4;
  localparam logic [ApbAddrW-1:0] AddrDieCommand = 12'h0A8;
  localparam logic [ApbAddrW-1:0] AddrRebuildStatus = 12'h0B0;
  localparam logic [ApbAddrW-1:0] AddrRebuildCheckpoint = 12'h0B4;
  localparam logic [ApbAddrW-1:0] AddrRebuildProgress = 12'h0B8;
  localparam logic [ApbAddrW-1:0] AddrCounterFirst = 12'h0C0;
  localparam logic [ApbAddrW-1:0] AddrCounterLast = 12'h0DC;

  // Constant and reset values
  localparam logic [ApbDataW-1:0] IdValue = 32'h4D44_4E46;
  localparam logic [15:0] PadIdleReset = 16'd1024;
  localparam logic [7:0] ReadBurstReset = 8'd8;
  localparam logic [7:0] FailThresholdReset = 8'd4;
  localparam logic [BlockW:0] GcThresholdReset = (BlockW + 1)'(4);
  localparam logic [EraseCountW-1:0] WlThresholdReset = EraseCountW'(1000);
  localparam logic [BlockW:0] GcStartReset = (BlockW + 1)'(8);
  localparam logic [7:0] WlRatioReset = 8'd4;

  // Interrupt bits
  localparam int unsigned IntErrorLogged = 0;
  localparam int unsigned IntDieFailed = 1;
  localparam int unsigned IntTableDone = 2;
  localparam int unsigned IntCleanDone = 3;
  localparam int unsigned IntLogOverflow = 4;
  localparam int unsigned IntRebuildDone = 5;
  localparam int unsigned IntSecondFailure = 6;
  localparam int unsigned IntGcNoSpace = 7;
  localparam int unsigned NumInts = 8;

  localparam int unsigned NumCounters = 8;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth + 1);
  localparam int unsigned OverflowW = 16;
  localparam int unsigned HiW = AxiAddrW - ApbDataW;

  // APB decode
  logic access;
  logic wr;
  logic [ApbAddrW-1:0] addr;
  logic mapped;
  logic cfg_reg;
  logic cfg_locked;
  logic table_refused;
  logic wr_ok;

  // Control and configuration
  logic ctrl_enable_q;
  logic ctrl_quiesce_q;
  logic [LbaW-1:0] capacity_q;
  logic [AxiAddrW-1:0] l2p_base_q;
  logic [AxiAddrW-1:0] record_base_q;
  logic [AxiAddrW-1:0] staging_base_q;
  logic [AxiAddrW-1:0] table_base_q;
  logic [AxiAddrW-1:0] buffer_base_q;
  logic [HandleW-1:0] parity_handle_q;
  logic [HandleW-1:0] pad_handle_q;
  logic [HandleW-1:0] summary_handle_q;
  logic [HandleW-1:0] gc_handle_q;
  logic [HandleW-1:0] gc_handle_count_q;
  logic [HandleW-1:0] recon_handle_q;
  logic [15:0] pad_idle_q;
  logic [7:0] read_burst_q;
  logic [7:0] fail_threshold_q;
  logic [BlockW:0] gc_threshold_q;
  logic [EraseCountW-1:0] wl_threshold_q;
  logic [BlockW:0] gc_start_q;
  logic [7:0] wl_ratio_q;

  // Commands
  logic table_cmd_valid_q;
  table_cmd_e table_cmd_q;
  logic clean_q;
  logic clean_busy_q;
  logic die_declare_valid_q;
  logic die_clear_valid_q;
  logic [DieW-1:0] die_select_q;
  logic ckpt_wr_valid_q;
  logic [BlockW:0] ckpt_wr_q;

  // Interrupts
  logic [NumInts-1:0] int_status_q;
  logic [NumInts-1:0] int_enable_q;
  logic [NumInts-1:0] int_set;

  // Error log
  logic [NumErrSrcs-1:0] err_req;
  logic [NumErrSrcs-1:0] err_gnt;
  logic err_take;
  err_entry_t err_pick;
  logic log_push_ready;
  logic log_valid;
  logic log_pop;
  err_entry_t log_head;
  logic [LogCountW-1:0] log_count;
  logic log_overflow;
  logic [OverflowW-1:0] overflow_count_q;

  // Counters
  logic [NumCounters-1:0] counter_evt;
  logic [ApbDataW-1:0] counter_q[NumCounters];

  // Die status
  logic die_in_range;
  logic [DieIdxW-1:0] die_index;
  logic [DieSpan-1:0] die_excl_span;
  logic [DieSpan-1:0] die_failed_span;

  logic [ApbDataW-1:0] rdata;

  // Host stream waits, now and in every cycle since STATUS was last read
  logic status_read;
  logic credit_wait_q;
  logic sb_wait_q;
  logic gc_no_space_q;
  logic credit_held_q;
  logic sb_held_q;

  // Decode the access phase
  assign access = psel_i && penable_i;
  assign wr = access && pwrite_i;
  assign addr = paddr_i;

  always_comb begin
    mapped  = 1'b1;
    cfg_reg = 1'b0;
    unique case (addr)
      AddrId, AddrGeometry, AddrGeometry2, AddrCtrl, AddrStatus, AddrCommand: ;
      AddrCapacity, AddrL2pBaseLo, AddrL2pBaseHi, AddrRecordBaseLo, AddrRecordBaseHi,
      AddrStagingBaseLo, AddrStagingBaseHi, AddrTableBaseLo, AddrTableBaseHi,
      AddrBufferBaseLo, AddrBufferBaseHi, AddrParityHandle, AddrPadHandle,
      AddrSummaryHandle, AddrGcHandle, AddrGcHandleCount, AddrReconHandle, AddrPadIdle,
      AddrReadBurst, AddrFailThreshold, AddrGcThreshold, AddrWlThreshold, AddrGcStart,
      AddrWlRatio:
      cfg_reg = 1'b1;
      AddrFreeCount, AddrIntStatus, AddrIntEnable, AddrErrLogHead, AddrErrLogInfo,
      AddrErrLogPop, AddrErrLogCount, AddrDieSelect, AddrDieStatus, AddrDieCommand,
      AddrRebuildStatus, AddrRebuildCheckpoint, AddrRebuildProgress:
      ;
      default: begin
        mapped = (addr >= AddrCounterFirst) && (addr <= AddrCounterLast) && (addr[1:0] == 2'b00);
      end
    endcase
  end

  // Track the host stream's waits. A read of STATUS returns the held bits with the current cycle
  // included and starts a new interval, so that a series of reads covers every cycle.
  assign status_read = access && !pwrite_i && (addr == AddrStatus);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_wait_q <= 1'b0;
      sb_wait_q <= 1'b0;
      gc_no_space_q <= 1'b0;
      credit_held_q <= 1'b0;
      sb_held_q <= 1'b0;
    end else begin
      credit_wait_q <= credit_wait_i;
      sb_wait_q <= sb_wait_i;
      gc_no_space_q <= gc_no_space_i;
      credit_held_q <= status_read || (credit_held_q && credit_wait_q);
      sb_held_q <= status_read || (sb_held_q && sb_wait_q);
    end
  end

  // Configuration is locked while the block is enabled
  assign cfg_locked = cfg_reg && ctrl_enable_q;
  assign wr_ok = wr && mapped && !(cfg_locked);

  // Refuse a table init or load while the block runs on its table, because it would free the
  // superblocks that the streams, GC and the map still use
  assign table_refused = wr && (addr == AddrCommand) && (pwdata_i[1:0] != '0) &&
                         table_ready_i && ctrl_enable_q;

  assign pready_o = rst_ni;
  assign pslverr_o = access && (!mapped || (pwrite_i && cfg_locked) || table_refused);

  // Write control and configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      ctrl_quiesce_q <= 1'b0;
      capacity_q <= '0;
      l2p_base_q <= '0;
      record_base_q <= '0;
      staging_base_q <= '0;
      table_base_q <= '0;
      buffer_base_q <= '0;
      parity_handle_q <= '0;
      pad_handle_q <= '0;
      summary_handle_q <= '0;
      gc_handle_q <= '0;
      gc_handle_count_q <= '0;
      recon_handle_q <= '0;
      pad_idle_q <= PadIdleReset;
      read_burst_q <= ReadBurstReset;
      fail_threshold_q <= FailThresholdReset;
      gc_threshold_q <= GcThresholdReset;
      wl_threshold_q <= WlThresholdReset;
      gc_start_q <= GcStartReset;
      wl_ratio_q <= WlRatioReset;
      int_enable_q <= '0;
      die_select_q <= '0;
    end else if (wr_ok) begin
      unique case (addr)
        AddrCtrl: begin
          ctrl_enable_q  <= pwdata_i[0];
          ctrl_quiesce_q <= pwdata_i[1];
        end
        AddrCapacity: capacity_q <= pwdata_i;
        AddrL2pBaseLo: l2p_base_q[ApbDataW-1:0] <= pwdata_i;
        AddrL2pBaseHi: l2p_base_q[AxiAddrW-1:ApbDataW] <= pwdata_i[HiW-1:0];
        AddrRecordBaseLo: record_base_q[ApbDataW-1:0] <= pwdata_i;
        AddrRecordBaseHi: record_base_q[AxiAddrW-1:ApbDataW] <= pwdata_i[HiW-1:0];
        AddrStagingBaseLo: staging_base_q[ApbDataW-1:0] <= pwdata_i;
        AddrStagingBaseHi: staging_base_q[AxiAddrW-1:ApbDataW] <= pwdata_i[HiW-1:0];
        AddrTableBaseLo: table_base_q[ApbDataW-1:0] <= pwdata_i;
        AddrTableBaseHi: table_base_q[AxiAddrW-1:ApbDataW] <= pwdata_i[HiW-1:0];
        AddrBufferBaseLo: buffer_base_q[ApbDataW-1:0] <= pwdata_i;
        AddrBufferBaseHi: buffer_base_q[AxiAddrW-1:ApbDataW] <= pwdata_i[HiW-1:0];
        AddrParityHandle: parity_handle_q <= pwdata_i[HandleW-1:0];
        AddrPadHandle: pad_handle_q <= pwdata_i[HandleW-1:0];
        AddrSummaryHandle: summary_handle_q <= pwdata_i[HandleW-1:0];
        AddrGcHandle: gc_handle_q <= pwdata_i[HandleW-1:0];
        AddrGcHandleCount: gc_handle_count_q <= pwdata_i[HandleW-1:0];
        AddrReconHandle: recon_handle_q <= pwdata_i[HandleW-1:0];
        AddrPadIdle: pad_idle_q <= pwdata_i[15:0];
        AddrReadBurst: read_burst_q <= pwdata_i[7:0];
        AddrFailThreshold: fail_threshold_q <= pwdata_i[7:0];
        AddrGcThreshold: gc_threshold_q <= pwdata_i[BlockW:0];
        AddrWlThreshold: wl_threshold_q <= pwdata_i[EraseCountW-1:0];
        AddrGcStart: gc_start_q <= pwdata_i[BlockW:0];
        AddrWlRatio: wl_ratio_q <= pwdata_i[7:0];
        AddrIntEnable: int_enable_q <= pwdata_i[NumInts-1:0];
        AddrDieSelect: die_select_q <= pwdata_i[DieW-1:0];
        default: ;
      endcase
    end
  end

  // Drive the configuration
  assign cfg_o = '{
          enable: ctrl_enable_q && table_ready_i,
          quiesce: ctrl_quiesce_q,
          capacity: capacity_q,
          l2p_base: l2p_base_q,
          record_base: record_base_q,
          staging_base: staging_base_q,
          table_base: table_base_q,
          buffer_base: buffer_base_q,
          parity_handle_base: parity_handle_q,
          pad_handle: pad_handle_q,
          summary_handle_base: summary_handle_q,
          gc_handle_base: gc_handle_q,
          gc_handle_count: gc_handle_count_q,
          recon_handle_base: recon_handle_q,
          pad_idle: pad_idle_q,
          read_burst: read_burst_q,
          fail_threshold: fail_threshold_q,
          gc_threshold: gc_threshold_q,
          wl_threshold: wl_threshold_q,
          gc_start: gc_start_q,
          wl_ratio: wl_ratio_q
      };

  // Start table and clean commands, ignoring them while one is running
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_cmd_valid_q <= 1'b0;
      table_cmd_q <= TBL_INIT;
      clean_q <= 1'b0;
      die_declare_valid_q <= 1'b0;
      die_clear_valid_q <= 1'b0;
      ckpt_wr_valid_q <= 1'b0;
      ckpt_wr_q <= '0;
    end else begin
      table_cmd_valid_q <= 1'b0;
      clean_q <= 1'b0;
      die_declare_valid_q <= 1'b0;
      die_clear_valid_q <= 1'b0;
      ckpt_wr_valid_q <= 1'b0;
      if (wr_ok && (addr == AddrCommand)) begin
        if ((pwdata_i[2:0] != '0) && !table_busy_i && !table_cmd_valid_q && !table_refused) begin
          table_cmd_valid_q <= 1'b1;
          table_cmd_q <= pwdata_i[0] ? TBL_INIT : (pwdata_i[1] ? TBL_LOAD : TBL_SAVE);
        end
        if (pwdata_i[3] && !clean_busy_i && !clean_q) begin
          clean_q <= 1'b1;
        end
      end
      if (wr_ok && (addr == AddrDieCommand)) begin
        die_declare_valid_q <= pwdata_i[0];
        die_clear_valid_q   <= pwdata_i[1];
      end
      if (wr_ok && (addr == AddrRebuildCheckpoint)) begin
        ckpt_wr_valid_q <= 1'b1;
        ckpt_wr_q <= pwdata_i[BlockW:0];
      end
    end
  end

  assign table_cmd_valid_o = table_cmd_valid_q;
  assign table_cmd_o = table_cmd_q;
  assign clean_o = clean_q;
  assign die_declare_valid_o = die_declare_valid_q;
  assign die_declare_o = die_select_q;
  assign die_clear_valid_o = die_clear_valid_q;
  assign die_clear_o = die_select_q;
  assign die_sel_o = die_select_q;
  assign rebuild_ckpt_wr_valid_o = ckpt_wr_valid_q;
  assign rebuild_ckpt_wr_o = ckpt_wr_q;

  // Pick one error source a cycle round-robin
  for (genvar src = 0; src < NumErrSrcs; src++) begin : gen_err_req
    assign err_req[src] = err_valid_i[src];
    assign err_ready_o[src] = rst_ni && err_gnt[src];
  end

  mdn_rr_arb #(
      .N(NumErrSrcs)
  ) u_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (err_req),
      .gnt_o    (err_gnt),
      .advance_i(err_take)
  );

  assign err_take = rst_ni && (err_gnt != '0);

  always_comb begin
    err_pick = '0;
    for (int unsigned src = 0; src < NumErrSrcs; src++) begin
      if (err_gnt[src]) begin
        err_pick = err_i[src];
      end
    end
  end

  // Keep the log, dropping and counting an entry that finds it full
  assign log_pop = wr_ok && (addr == AddrErrLogPop) && log_valid;
  assign log_overflow = err_take && !log_push_ready;

  mdn_fifo #(
      .Width($bits(err_entry_t)),
      .Depth(LogDepth)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(err_take && log_push_ready),
      .push_ready_o(log_push_ready),
      .push_data_i (err_pick),
      .pop_valid_o (log_valid),
      .pop_ready_i (log_pop),
      .pop_data_o  (log_head),
      .count_o     (log_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_count_q <= '0;
    end else if (log_overflow && (overflow_count_q != '1)) begin
      overflow_count_q <= overflow_count_q + 1'b1;
    end
  end

  // Collect interrupt causes, a new cause winning over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_busy_q <= 1'b0;
    end else begin
      clean_busy_q <= clean_busy_i;
    end
  end

  assign int_set[IntErrorLogged] = err_take && log_push_ready;
  assign int_set[IntDieFailed] = die_fail_evt_i;
  assign int_set[IntTableDone] = table_done_i;
  assign int_set[IntCleanDone] = clean_busy_q && !clean_busy_i;
  assign int_set[IntLogOverflow] = log_overflow;
  assign int_set[IntRebuildDone] = rebuild_done_evt_i;
  assign int_set[IntSecondFailure] = rebuild_second_evt_i;
  assign int_set[IntGcNoSpace] = gc_no_space_i && !gc_no_space_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
    end else begin
      if (wr_ok && (addr == AddrIntStatus)) begin
        int_status_q <= (int_status_q & ~pwdata_i[NumInts-1:0]) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Count events, wrapping at 32 bits
  assign counter_evt = {
    evt_pad_page_i,
    evt_stripe_close_i,
    evt_nand_erase_i,
    evt_nand_program_i,
    evt_nand_read_i,
    evt_map_miss_i,
    evt_map_lookup_i,
    evt_host_cmd_i
  };

  for (genvar index = 0; index < NumCounters; index++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[index] <= '0;
      end else if (counter_evt[index]) begin
        counter_q[index] <= counter_q[index] + 1'b1;
      end
    end
  end

  // Select the die for DIE_STATUS
  assign die_in_range = ({1'b0, die_select_q} < (DieW + 1)'(NumDies));
  assign die_index = DieIdxW'(die_select_q);

  // Pad the die masks to a power of two, so that no index passes their end
  assign die_excl_span = DieSpan'(die_excl_mask_i);
  assign die_failed_span = DieSpan'(die_failed_mask_i);

  // Read mux
  always_comb begin
    rdata = '0;
    unique case (addr)
      AddrId: rdata = IdValue;
      AddrGeometry: begin
        rdata = {8'($clog2(CacheLines)), 8'(GroupWidth), 8'(WaysPerChannel), 8'(NumChannels)};
      end
      AddrGeometry2: rdata = {16'(PagesPerBlock), 16'(NumBlocks)};
      AddrCtrl: rdata = {30'd0, ctrl_quiesce_q, ctrl_enable_q};
      AddrStatus: begin
        rdata = {
          21'd0,
          gc_no_space_q,
          sb_held_q && sb_wait_q,
          credit_held_q && credit_wait_q,
          sb_wait_q,
          credit_wait_q,
          pad_ready_i,
          idle_i,
          clean_busy_i,
          table_busy_i,
          table_ready_i,
          ctrl_enable_q && table_ready_i
        };
      end
      AddrCapacity: rdata = capacity_q;
      AddrL2pBaseLo: rdata = l2p_base_q[ApbDataW-1:0];
      AddrL2pBaseHi: rdata = ApbDataW'(l2p_base_q[AxiAddrW-1:ApbDataW]);
      AddrRecordBaseLo: rdata = record_base_q[ApbDataW-1:0];
      AddrRecordBaseHi: rdata = ApbDataW'(record_base_q[AxiAddrW-1:ApbDataW]);
      AddrStagingBaseLo: rdata = staging_base_q[ApbDataW-1:0];
      AddrStagingBaseHi: rdata = ApbDataW'(staging_base_q[AxiAddrW-1:ApbDataW]);
      AddrTableBaseLo: rdata = table_base_q[ApbDataW-1:0];
      AddrTableBaseHi: rdata = ApbDataW'(table_base_q[AxiAddrW-1:ApbDataW]);
      AddrBufferBaseLo: rdata = buffer_base_q[ApbDataW-1:0];
      AddrBufferBaseHi: rdata = ApbDataW'(buffer_base_q[AxiAddrW-1:ApbDataW]);
      AddrParityHandle: rdata = ApbDataW'(parity_handle_q);
      AddrPadHandle: rdata = ApbDataW'(pad_handle_q);
      AddrSummaryHandle: rdata = ApbDataW'(summary_handle_q);
      AddrGcHandle: rdata = ApbDataW'(gc_handle_q);
      AddrGcHandleCount: rdata = ApbDataW'(gc_handle_count_q);
      AddrReconHandle: rdata = ApbDataW'(recon_handle_q);
      AddrPadIdle: rdata = ApbDataW'(pad_idle_q);
      AddrReadBurst: rdata = ApbDataW'(read_burst_q);
      AddrFailThreshold: rdata = ApbDataW'(fail_threshold_q);
      AddrGcThreshold: rdata = ApbDataW'(gc_threshold_q);
      AddrWlThreshold: rdata = ApbDataW'(wl_threshold_q);
      AddrGcStart: rdata = ApbDataW'(gc_start_q);
      AddrWlRatio: rdata = ApbDataW'(wl_ratio_q);
      AddrFreeCount: rdata = ApbDataW'(free_count_i);
      AddrIntStatus: rdata = ApbDataW'(int_status_q);
      AddrIntEnable: rdata = ApbDataW'(int_enable_q);
      AddrErrLogHead: rdata = {log_valid, 19'd0, log_head.src, 3'd0, log_head.code};
      AddrErrLogInfo: rdata = log_head.info;
      AddrErrLogCount: rdata = {overflow_count_q, 8'd0, 8'(log_count)};
      AddrDieSelect: rdata = ApbDataW'(die_select_q);
      AddrDieStatus: begin
        if (die_in_range) begin
          rdata = {
            16'd0, die_fail_count_i, 6'd0, die_excl_span[die_index], die_failed_span[die_index]
          };
        end
      end
      AddrRebuildStatus: begin
        rdata = {
          rebuild_status_i.done_count,
          5'd0,
          rebuild_status_i.queued,
          rebuild_status_i.die,
          7'd0,
          rebuild_status_i.busy
        };
      end
      AddrRebuildCheckpoint: rdata = ApbDataW'(rebuild_ckpt_i);
      AddrRebuildProgress: rdata = ApbDataW'(rebuild_progress_i);
      AddrCommand, AddrErrLogPop, AddrDieCommand: rdata = '0;
      default: begin
        if (mapped) begin
          rdata = counter_q[addr[4:2]];
        end
      end
    endcase
  end

  // The empty log reads as zero
  assign prdata_o = (addr == AddrErrLogHead || addr == AddrErrLogInfo) && !log_valid ? '0 : rdata;

  `MDN_ASSERT_INIT(mdn_regs_counter_span,
                   (int'(AddrCounterLast) - int'(AddrCounterFirst)) / 4 + 1 == NumCounters)
  `MDN_ASSERT(mdn_regs_err_onehot, $onehot0(err_gnt))
  `MDN_ASSERT(mdn_regs_cmd_pulse, table_cmd_valid_o |=> !table_cmd_valid_o)
  `MDN_ASSERT(mdn_regs_cfg_stable, ctrl_enable_q && $past(ctrl_enable_q) |-> $stable
                                   ({cfg_o.capacity, cfg_o.l2p_base, cfg_o.record_base,
                                     cfg_o.staging_base, cfg_o.table_base, cfg_o.buffer_base,
                                     cfg_o.wl_threshold}))
  `MDN_ASSERT(mdn_regs_irq_level, irq_o == |(int_status_q & int_enable_q))
  `MDN_ASSERT_KNOWN(mdn_regs_apb_known, psel_i)
  `MDN_ASSERT_KNOWN(mdn_regs_out_known, {pready_o, irq_o, table_cmd_valid_o, clean_o})
  `MDN_ASSERT(mdn_regs_log_count_range, log_count <= LogCountW'(LogDepth))
  `MDN_COVER(mdn_regs_cover_overflow, log_overflow)

endmodule
