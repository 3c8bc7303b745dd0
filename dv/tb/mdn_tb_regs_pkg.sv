// Register offsets and fields seen by the firmware model

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package mdn_tb_regs_pkg;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegGeometry = 12'h004;
  localparam logic [11:0] RegGeometry2 = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegCommand = 12'h018;
  localparam logic [11:0] RegCapacity = 12'h020;
  localparam logic [11:0] RegL2pBaseLo = 12'h028;
  localparam logic [11:0] RegL2pBaseHi = 12'h02C;
  localparam logic [11:0] RegRecordBaseLo = 12'h030;
  localparam logic [11:0] RegRecordBaseHi = 12'h034;
  localparam logic [11:0] RegStagingBaseLo = 12'h038;
  localparam logic [11:0] RegStagingBaseHi = 12'h03C;
  localparam logic [11:0] RegTableBaseLo = 12'h040;
  localparam logic [11:0] RegTableBaseHi = 12'h044;
  localparam logic [11:0] RegBufferBaseLo = 12'h048;
  localparam logic [11:0] RegBufferBaseHi = 12'h04C;
  localparam logic [11:0] RegParityHandle = 12'h050;
  localparam logic [11:0] RegPadHandle = 12'h054;
  localparam logic [11:0] RegSummaryHandle = 12'h058;
  localparam logic [11:0] RegGcHandle = 12'h05C;
  localparam logic [11:0] RegGcHandleCount = 12'h060;
  localparam logic [11:0] RegReconHandle = 12'h064;
  localparam logic [11:0] RegPadIdle = 12'h068;
  localparam logic [11:0] RegReadBurst = 12'h06C;
  localparam logic [11:0] RegFailThreshold = 12'h070;
  localparam logic [11:0] RegGcThreshold = 12'h074;
  localparam logic [11:0] RegWlThreshold = 12'h078;
  localparam logic [11:0] RegGcStart = 12'h07C;
  localparam logic [11:0] RegFreeCount = 12'h080;
  localparam logic [11:0] RegIntStatus = 12'h084;
  localparam logic [11:0] RegIntEnable = 12'h088;
  localparam logic [11:0] RegWlRatio = 12'h08C;
  localparam logic [11:0] RegErrLogHead = 12'h090;
  localparam logic [11:0] RegErrLogInfo = 12'h094;
  localparam logic [11:0] RegErrLogPop = 12'h098;
  localparam logic [11:0] RegErrLogCount = 12'h09C;
  localparam logic [11:0] RegDieSelect = 12'h0A0;
  localparam logic [11:0] RegDieStatus = 12'h0A4;
  localparam logic [11:0] RegDieCommand = 12'h0A8;
  localparam logic [11:0] RegRebuildStatus = 12'h0B0;
  localparam logic [11:0] RegRebuildCheckpoint = 12'h0B4;
  localparam logic [11:0] RegRebuildProgress = 12'h0B8;
  localparam logic [11:0] RegHostCommands = 12'h0C0;
  localparam logic [11:0] RegMapLookups = 12'h0C4;
  localparam logic [11:0] RegMapMisses = 12'h0C8;
  localparam logic [11:0] RegNandReads = 12'h0CC;
  localparam logic [11:0] RegNandPrograms = 12'h0D0;
  localparam logic [11:0] RegNandErases = 12'h0D4;
  localparam logic [11:0] RegStripesClosed = 12'h0D8;
  localparam logic [11:0] RegPadPages = 12'h0DC;

  localparam logic [31:0] IdValue = 32'h4D44_4E46;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlQuiesce = 32'h2;

  localparam logic [31:0] StatusEnabled = 32'h01;
  localparam logic [31:0] StatusTableReady = 32'h02;
  localparam logic [31:0] StatusTableBusy = 32'h04;
  localparam logic [31:0] StatusCleanBusy = 32'h08;
  localparam logic [31:0] StatusIdle = 32'h10;
  localparam logic [31:0] StatusPadReady = 32'h20;
  localparam logic [31:0] StatusCreditWait = 32'h40;
  localparam logic [31:0] StatusSbWait = 32'h80;
  localparam logic [31:0] StatusCreditHeld = 32'h100;
  localparam logic [31:0] StatusSbHeld = 32'h200;
  localparam logic [31:0] StatusGcNoSpace = 32'h400;

  localparam logic [31:0] CommandTableInit = 32'h1;
  localparam logic [31:0] CommandTableLoad = 32'h2;
  localparam logic [31:0] CommandTableSave = 32'h4;
  localparam logic [31:0] CommandMapClean = 32'h8;

  localparam logic [31:0] IntErrorLogged = 32'h01;
  localparam logic [31:0] IntDieFailed = 32'h02;
  localparam logic [31:0] IntTableDone = 32'h04;
  localparam logic [31:0] IntCleanDone = 32'h08;
  localparam logic [31:0] IntLogOverflow = 32'h10;
  localparam logic [31:0] IntRebuildDone = 32'h20;
  localparam logic [31:0] IntSecondFailure = 32'h40;
  localparam logic [31:0] IntGcNoSpace = 32'h80;

  localparam logic [31:0] ErrLogValid = 32'h8000_0000;

  localparam logic [31:0] DieStatusFailed = 32'h1;
  localparam logic [31:0] DieStatusExcluded = 32'h2;
  localparam logic [31:0] DieCommandDeclareFailed = 32'h1;
  localparam logic [31:0] DieCommandClearExclusion = 32'h2;

  // Reset values of the configuration registers
  localparam logic [31:0] PadIdleReset = 32'd1024;
  localparam logic [31:0] ReadBurstReset = 32'd8;
  localparam logic [31:0] FailThresholdReset = 32'd4;
  localparam logic [31:0] GcThresholdReset = 32'd4;
  localparam logic [31:0] WlThresholdReset = 32'd1000;
  localparam logic [31:0] GcStartReset = 32'd8;
  localparam logic [31:0] WlRatioReset = 32'd4;

  // One entry of the error log as firmware reads it
  typedef struct packed {
    logic [3:0]  src;
    logic [4:0]  code;
    logic [31:0] info;
  } log_entry_t;

endpackage
