// Parity unit definitions

package mdn_parity_pkg;

  import mdn_pkg::*;

  // Read ids keep the final-page bursts in order apart from the other members
  localparam logic [AxiUidW-1:0] MemberId = 4'd0;
  localparam logic [AxiUidW-1:0] FinalId = 4'd1;
  localparam logic [AxiUidW-1:0] WriteId = 4'd2;

  // Member chunks and the bursts in flight of each read class
  localparam int unsigned MemberBursts = 10;
  localparam int unsigned FinalBursts = 2;
  localparam int unsigned ChunkBeats = 16;
  localparam int unsigned ChunkW = 4;
  localparam logic [AxiLenW-1:0] ChunkLen = AxiLenW'(ChunkBeats - 1);
  localparam logic [AxiLenW-1:0] UnitLen = 8'd255;

  // Member reads are paced at one beat a cycle, with this much saved up
  localparam int unsigned CreditMax = 16;
  localparam int unsigned CreditW = $clog2(CreditMax + 1);

  // Units and slot macros
  localparam int unsigned QuartersPerSlot = 4;
  localparam int unsigned BeatW = 8;
  localparam int unsigned WordW = 7;
  localparam int unsigned RamWords = 256;
  localparam int unsigned RamWidth = 256;
  localparam int unsigned RamAddrW = 8;
  localparam int unsigned NumMacros = NumSlots * 2;

  // Queues
  localparam int unsigned StreamDepth = 8;
  localparam int unsigned JobDepth = 8;
  localparam int unsigned ResponseDepth = 8;
  localparam int unsigned WordDepth = 4;
  localparam int unsigned NumStreams = 2;

  // Reconstruction XORs are a third read source after the two streams
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceW = 2;
  localparam int unsigned ReconSource = 2;
  localparam int unsigned ReconDepth = 4;
  localparam int unsigned ReconJobDepth = 4;

  // Recon write-outs go in bursts of 16 beats, and keep at most this many responses waiting
  localparam int unsigned ReconResponses = 4;
  localparam logic [AxiLenW-1:0] ReconWriteLen = AxiLenW'(ChunkBeats - 1);

  // Units and retry passes of one quarter accepted and not yet through the slot
  localparam int unsigned PendingW = 5;
  localparam int unsigned BusyW = 4;

  // Buffer transfers that fail are sent again at most this many times
  localparam int unsigned MaxRetries = 3;
  localparam int unsigned TriesW = 2;
  localparam int unsigned RetryDepth = MemberBursts + FinalBursts;

  // Parts of a request still to read: its own pass and one for each failed burst
  localparam int unsigned PartsW = 5;

  // Retire ring of each stream
  localparam int unsigned RetireDepth = 64;
  localparam int unsigned RetireIdxW = 6;

  typedef enum logic [1:0] {
    SlotFree  = 2'd0,
    SlotTaken = 2'd1,
    SlotHeld  = 2'd2
  } slot_state_e;

  // One quarter write-through, the pad-handle fill or a reconstruction write-out
  typedef struct packed {
    logic [TriesW-1:0]   tries;
    logic                fill;
    logic                recon;
    logic                last;
    stream_e             stream;
    logic [SlotW-1:0]    slot;
    logic [QuarterW-1:0] quarter;
    logic [HandleW-1:0]  handle;
  } wr_job_t;

  // Read classes in rising priority
  typedef enum logic [1:0] {
    LevelNone   = 2'd0,
    LevelMember = 2'd1,
    LevelUrgent = 2'd2,
    LevelFinal  = 2'd3
  } level_e;

  // Where the beats of one read burst land, and the request it finishes
  typedef struct packed {
    logic [TriesW-1:0]   tries;
    logic                final_class;
    logic [HandleW-1:0]  handle;
    logic [SlotW-1:0]    slot;
    logic [QuarterW-1:0] quarter;
    logic [BeatW-1:0]    beat;
    logic                first;
    logic                recon;
    stream_e             stream;
    logic [XorSeqW-1:0]  seq;
    logic                unit_last;
  } burst_ctx_t;

  // One 32-byte word on its way through the read-modify-write
  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [QuarterW-1:0] quarter;
    logic [WordW-1:0]    word;
    logic [RamWidth-1:0] data;
    logic                first;
    logic                done;
  } word_op_t;

endpackage
