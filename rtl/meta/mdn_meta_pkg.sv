// Metadata unit definitions

package mdn_meta_pkg;

  import mdn_pkg::*;

  // Signed valid-count delta, one bit wider than the count
  localparam int unsigned DeltaW = ValidCountW + 1;

  // Superblock table geometry
  localparam int unsigned WordIdxW = $clog2(SbWords);
  localparam int unsigned SlotIdxW = 3;
  localparam int unsigned LastWordSlots = NumBlocks - (SbWords - 1) * SbPerWord;

  // Word index by multiplying with 2731 / 2^14, exact for every index below 4096
  localparam int unsigned LocateMul = 2731;
  localparam int unsigned LocateShift = 14;
  localparam int unsigned LocateProdW = BlockW + LocateShift;

  // Staging addresses: 2^18 beats of 16 bytes for each stream
  localparam int unsigned StagingSeqW = 18;

  // Read attempts of a P2L query before it answers with an error
  localparam int unsigned QueryTries = 4;
  localparam int unsigned QueryTryW = $clog2(QueryTries);

  // Attempts of a record mark's read, and of its write, before the load fails
  localparam int unsigned MarkTries = 4;
  localparam int unsigned MarkTryW = $clog2(MarkTries);

  // Table image in DRAM: two beats a word, bursts of eight beats
  localparam int unsigned ImageBeats = SbWords * 2;
  localparam int unsigned ImageBurstBeats = 8;
  localparam int unsigned ImageBursts = (ImageBeats + ImageBurstBeats - 1) / ImageBurstBeats;
  localparam int unsigned ImageBeatW = $clog2(ImageBeats + 1);
  localparam int unsigned ImageBurstW = $clog2(ImageBursts + 1);

  // Record beats and the retired mask inside the record
  localparam int unsigned RecordBeats = SbRecordBytes / P2lBeatBytes;
  localparam int unsigned RecordBeatW = $clog2(RecordBeats);
  localparam int unsigned RetiredLsb = SbRecordBytes * 8 - 2 * MaxDies;
  localparam int unsigned BeatBitW = $clog2(AxiDataW);

  // Summary copy: 1024 beats a page in chunks of eight
  localparam int unsigned SummaryBeats = 1024;
  localparam int unsigned SummaryBeatW = $clog2(SummaryBeats + 1);
  localparam int unsigned ChunkBeats = 8;
  localparam int unsigned ChunkBeatW = $clog2(ChunkBeats + 1);
  localparam int unsigned Chunks = SummaryBeats / ChunkBeats;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned ChunksPerHandle = UnitBytes / (ChunkBeats * P2lBeatBytes);

  // Read ids on the DRAM port
  localparam logic [AxiUidW-1:0] RidP2l = 4'd0;
  localparam logic [AxiUidW-1:0] RidRecord = 4'd1;
  localparam logic [AxiUidW-1:0] RidSummary = 4'd2;
  localparam logic [AxiUidW-1:0] RidImage = 4'd3;

  // Write ids on the DRAM port, one per staging stream
  localparam logic [AxiUidW-1:0] WidP2lHost = 4'd0;
  localparam logic [AxiUidW-1:0] WidP2lGc = 4'd1;
  localparam logic [AxiUidW-1:0] WidRecord = 4'd2;
  localparam logic [AxiUidW-1:0] WidImage = 4'd3;
  localparam logic [AxiUidW-1:0] WidSync = 4'd4;

  // Write id on the buffer port
  localparam logic [AxiUidW-1:0] WidSummary = 4'd0;

  // Read-modify-write operations on one table entry
  typedef enum logic [2:0] {
    OP_VC         = 3'd0,
    OP_CLAIM      = 3'd1,
    OP_FLAG       = 3'd2,
    OP_ERASE_OK   = 3'd3,
    OP_ERASE_FAIL = 3'd4
  } meta_op_e;

  typedef struct packed {
    meta_op_e                 kind;
    logic                     port;
    logic [BlockW-1:0]        sb;
    sb_state_e                from_state;
    sb_state_e                to_state;
    sb_flag_e                 flag;
    logic signed [DeltaW-1:0] delta;
  } meta_op_t;

  // Record count that marks every stripe unprotected, one above the list size
  localparam logic [UnprotCountW-1:0] UnprotCountAll = UnprotCountW'(UnprotListMax + 1);

  // Record update: the retired bit of an erase failure, or the count of a superblock left open
  typedef struct packed {
    logic [BlockW-1:0] sb;
    logic [DieW-1:0]   die;
    logic              left_open;
  } meta_retire_t;

  // Table word written through to the image, and the claim port whose response waits for it
  typedef struct packed {
    logic [WordIdxW-1:0] word_idx;
    logic [SbWordW-1:0]  word;
    logic                hold;
    logic                port;
  } meta_sync_t;

  // Free candidate while it moves through the minimum tree
  typedef struct packed {
    logic                   found;
    logic [EraseCountW-1:0] erase_count;
    logic [BlockW-1:0]      sb;
  } meta_cand_t;

  // Table command sequence
  typedef enum logic [2:0] {
    T_IDLE  = 3'd0,
    T_DRAIN = 3'd1,
    T_INIT  = 3'd2,
    T_LOAD  = 3'd3,
    T_SAVE  = 3'd4,
    T_MARK  = 3'd5,
    T_COUNT = 3'd6
  } table_state_e;

  // P2L query sequence
  typedef enum logic [1:0] {
    Q_IDLE   = 2'd0,
    Q_WAIT   = 2'd1,
    Q_DATA   = 2'd2,
    Q_ANSWER = 2'd3
  } query_state_e;

  // Record sequence
  typedef enum logic [3:0] {
    R_IDLE     = 4'd0,
    R_RD_WAIT  = 4'd1,
    R_RD_DATA  = 4'd2,
    R_RSP      = 4'd3,
    R_WR       = 4'd4,
    R_RET_WAIT = 4'd5,
    R_RET_DATA = 4'd6,
    R_RET_WR   = 4'd7,
    R_RET_RESP = 4'd8
  } rec_state_e;

  // Source of the current DRAM write
  typedef enum logic [2:0] {
    W_NONE = 3'd0,
    W_P2L  = 3'd1,
    W_REC  = 3'd2,
    W_RET  = 3'd3,
    W_IMG  = 3'd4,
    W_SYNC = 3'd5
  } wr_src_e;

  // Table image transfer
  typedef enum logic [1:0] {
    I_IDLE = 2'd0,
    I_LOAD = 2'd1,
    I_SAVE = 2'd2
  } img_mode_e;

  // Summary copy sequence
  typedef enum logic [2:0] {
    C_IDLE  = 3'd0,
    C_SIZE  = 3'd1,
    C_WAIT  = 3'd2,
    C_RUN   = 3'd3,
    C_DRAIN = 3'd4,
    C_DONE  = 3'd5
  } copy_state_e;

  // Error info fields of AXI errors
  function automatic logic [31:0] axi_err_info(logic write, logic [AxiUidW-1:0] id,
                                               logic [1:0] resp);
    return {24'd0, id, 1'b0, write, resp};
  endfunction

endpackage
