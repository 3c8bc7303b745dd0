// Reconstruction types and sizes

package mdn_recon_pkg;

  import mdn_pkg::*;

  // Contexts, positions and counts
  localparam int unsigned CtxIdxW = $clog2(ReconInFlight);
  localparam int unsigned PosW = GroupPosW;
  localparam int unsigned PosCountW = PosW + 1;
  localparam int unsigned SegW = 8;
  localparam int unsigned NumSegs = MaxGroupWidth / SegW;
  localparam int unsigned SegIdxW = $clog2(SegW);

  // Groups of the build
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned GroupSlots = 1 << GroupIdxW;
  localparam int unsigned LastGroupSize = NumDies - (NumGroups - 1) * GroupWidth;

  // Superblock record beats and field positions
  localparam int unsigned RecordBeats = SbRecordBytes * 8 / AxiDataW;
  localparam int unsigned RecordBeatW = $clog2(RecordBeats);
  localparam int unsigned RecordW = $bits(sb_record_t);
  localparam int unsigned MemberLsb = RecordW - MaxDies;
  localparam int unsigned RotationLsb = RecordW - 2 * MaxDies - GroupPosW;
  localparam int unsigned RotationBeat = RotationLsb / AxiDataW;
  localparam int unsigned RotationOff = RotationLsb % AxiDataW;
  localparam int unsigned RecStripeW = $bits(rec_stripe_t);
  localparam int unsigned UnprotListLsb = UnprotCountW;
  localparam int unsigned UnprotCountBeat = 0;

  typedef enum logic [2:0] {
    CtxFree    = 3'd0,
    CtxRecAddr = 3'd1,
    CtxRecData = 3'd2,
    CtxCheck   = 3'd3,
    CtxSlot    = 3'd4,
    CtxRun     = 3'd5,
    CtxDone    = 3'd6,
    CtxStart   = 3'd7
  } ctx_state_e;

  // One XOR a context offers to the rx port
  typedef struct packed {
    logic            first;
    logic            last;
    logic            slot_source;
    logic            scratch;
    logic [PosW-1:0] pos;
  } ctx_xor_t;

endpackage
