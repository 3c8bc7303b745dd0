// GC unit types

package mdn_gc_pkg;

  import mdn_pkg::*;

  // Page contexts, jobs, victims and summary slots
  localparam int unsigned CtxIdxW = $clog2(GcPagesInFlight);
  localparam int unsigned NumJobs = 4;
  localparam int unsigned JobIdxW = $clog2(NumJobs);
  localparam int unsigned NumEraseSlots = 4;
  localparam int unsigned EraseIdxW = $clog2(NumEraseSlots);
  localparam int unsigned NumSumSlots = 2;
  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned MemberCountW = $clog2(MaxGroupWidth + 1);
  localparam int unsigned HandleIdxW = GcHandleIdxW;
  localparam int unsigned WordIdxW = $clog2(SbWords);
  localparam int unsigned JobPagesW = CtxIdxW + 1;

  // Summary and buffer streaming
  localparam int unsigned BurstBeats = 4;
  localparam int unsigned BurstSlots = 2;
  localparam int unsigned BeatsPerHandle = 256;
  localparam int unsigned BeatsPerSummary = SectorsPerPage * BeatsPerHandle;
  localparam int unsigned SumPageW = 8;
  localparam int unsigned BeatIdxW = 10;
  localparam int unsigned RecordBeats = SbRecordBytes / (AxiDataW / 8);

  // Read contexts: the top bit marks a summary page read
  localparam int unsigned RdCtxSummaryBit = RdCtxW - 1;

  // AXI ids of the unit
  localparam logic [AxiUidW-1:0] RecordId = 4'd0;
  localparam logic [AxiUidW-1:0] L2pWalkId = 4'd1;

  typedef logic [SectorsPerPage-1:0][LbaW-1:0] lba_quad_t;

  // Pass result of the scan
  typedef struct packed {
    logic                   normal_valid;
    logic [BlockW-1:0]      normal_sb;
    logic                   normal_flagged;
    logic                   normal_left_open;
    logic [ValidCountW-1:0] normal_count;
    logic                   wl_valid;
    logic [BlockW-1:0]      wl_sb;
    logic                   wl_left_open;
    logic [ValidCountW-1:0] wl_count;
    logic                   wear_valid;
    logic [EraseCountW-1:0] wear_max;
    logic [EraseCountW-1:0] wear_min;
  } gc_pass_t;

  // Candidate in a minimum tree
  typedef struct packed {
    logic                   valid;
    logic                   plain;
    logic                   left_open;
    logic [ValidCountW-1:0] count;
    logic [EraseCountW-1:0] erase;
    logic [2:0]             slot;
  } gc_cand_t;

  // Job inside the unit. A superblock left open by a reset has no summary row, so its job finds
  // the LBAs in the L2P table.
  typedef struct packed {
    reloc_job_t             job;
    logic [ValidCountW-1:0] valid_count;
    logic                   refused;
    logic                   left_open;
  } gc_job_t;

  // Owner of the claim port
  typedef enum logic [1:0] {
    CLAIM_VICTIM,
    CLAIM_TAKE,
    CLAIM_RETURN
  } gc_claim_kind_e;

  // Job opened by the fetch stage
  typedef struct packed {
    reloc_kind_e        kind;
    logic [BlockW-1:0]  sb;
    logic [NumDies-1:0] erase_mask;
  } gc_job_open_t;

  // Victim ready for the erase fence
  typedef struct packed {
    logic [BlockW-1:0]  sb;
    logic [NumDies-1:0] erase_mask;
  } gc_victim_t;

  // Data position of the walk
  typedef struct packed {
    logic [DieIdxW-1:0] die;
    logic [PageW-1:0]   row;
    logic               last;
  } gc_pos_t;

  // Data page on its way to the lookups
  typedef struct packed {
    logic               marker;
    logic [JobIdxW-1:0] job;
    logic [DieIdxW-1:0] die;
    logic [PageW-1:0]   row;
    lba_quad_t          lba;
  } gc_page_t;

  // Error events
  typedef struct packed {
    err_code_e   code;
    logic [31:0] info;
  } gc_err_t;

  function automatic logic [31:0] gc_axi_info(input logic buf_port, input logic [AxiUidW-1:0] id,
                                              input logic [1:0] resp);
    gc_axi_info = {23'd0, buf_port, id, 2'd0, resp};
  endfunction

endpackage
