// Medan-FTL shared definitions

`include "mdn_cfg.svh"

package mdn_pkg;

  // ---------------------------------------------------------------------------
  // Build geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned NumChannels = `MDN_CHANNELS;
  localparam int unsigned WaysPerChannel = `MDN_WAYS;
  localparam int unsigned NumDies = NumChannels * WaysPerChannel;
  localparam int unsigned GroupWidth = `MDN_GROUP_WIDTH;
  localparam int unsigned NumBlocks = `MDN_BLOCKS;
  localparam int unsigned PagesPerBlock = `MDN_PAGES;
  localparam int unsigned CacheLines = `MDN_CACHE_LINES;
  localparam int unsigned NumGroups = (NumDies + GroupWidth - 1) / GroupWidth;
  localparam int unsigned SectorsPerPage = 4;
  localparam int unsigned NumTags = 256;

  // Parameter ranges of the specification
  localparam int unsigned MinChannels = 2;
  localparam int unsigned MaxChannels = 16;
  localparam int unsigned MinWays = 1;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned MinGroupWidth = 4;
  localparam int unsigned MaxGroupWidth = 32;
  localparam int unsigned MinBlocks = 8;
  localparam int unsigned MaxBlocks = 4096;
  localparam int unsigned ProofPages = 8;
  localparam int unsigned MinPages = 64;
  localparam int unsigned MaxPages = 1024;
  localparam int unsigned MinCacheLines = 64;
  localparam int unsigned MaxCacheLines = 512;
  localparam int unsigned MaxDies = MaxChannels * MaxWays;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------

  localparam int unsigned DieW = 8;
  localparam int unsigned BlockW = 12;
  localparam int unsigned PageW = 10;
  localparam int unsigned SectorW = 2;
  localparam int unsigned EntryW = 32;
  localparam int unsigned ChannelW = 4;
  localparam int unsigned WayW = 4;
  localparam int unsigned LbaW = 32;
  localparam int unsigned TagW = 8;
  localparam int unsigned CountW = 16;
  localparam int unsigned HandleW = 20;
  localparam int unsigned StampW = 16;
  localparam int unsigned GroupPosW = 5;
  localparam int unsigned DataIdxW = 8;
  localparam int unsigned PageSeqW = 20;
  localparam int unsigned ValidCountW = 20;
  localparam int unsigned EraseCountW = 14;

  // Build-dependent index widths
  localparam int unsigned ChanIdxW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned DieIdxW = (NumDies > 1) ? $clog2(NumDies) : 1;
  localparam int unsigned ChanSpan = 1 << ChanIdxW;
  localparam int unsigned DieSpan = 1 << DieIdxW;
  localparam int unsigned SbIdxW = $clog2(NumBlocks);
  localparam int unsigned RowIdxW = $clog2(PagesPerBlock);
  localparam int unsigned SetIdxW = $clog2(CacheLines / 4);

  // Front window, pools and slots
  localparam int unsigned WindowDepth = 32;
  localparam int unsigned WinIdxW = $clog2(WindowDepth);
  localparam int unsigned NumMshrs = 16;
  localparam int unsigned MshrIdxW = $clog2(NumMshrs);
  localparam int unsigned ReadPoolHostDepth = 256;
  localparam int unsigned ReadPoolAddrDepth = 32;
  localparam int unsigned ReadPoolDepth = ReadPoolHostDepth + ReadPoolAddrDepth;
  localparam int unsigned ReadPoolIdxW = $clog2(ReadPoolDepth);
  localparam int unsigned ReadPoolReconKeep = 2;
  localparam int unsigned ProgPoolDepth = 96;
  localparam int unsigned ProgPoolIdxW = $clog2(ProgPoolDepth);
  localparam int unsigned ProgPoolParityKeep = 5;
  localparam int unsigned ProgPoolEraseLimit = 16;
  localparam int unsigned RewriteDepth = 8;
  localparam int unsigned NumSlots = 5;
  localparam int unsigned SlotW = 3;
  localparam int unsigned QuarterW = 2;
  localparam int unsigned XorSeqW = 8;

  // GC handles, relocation and reconstruction
  localparam int unsigned GcHandleMax = 128;
  localparam int unsigned GcHandleIdxW = $clog2(GcHandleMax);
  localparam int unsigned GcUnitSeqW = 16;
  localparam int unsigned GcPagesInFlight = 16;
  localparam int unsigned ReconInFlight = 4;
  localparam int unsigned ReconHandlesPer = MaxGroupWidth;
  localparam int unsigned ReconHandles = ReconInFlight * ReconHandlesPer;

  // Context fields carried through the map cache and the read path
  localparam int unsigned MapCtxW = 24;
  localparam int unsigned RdCtxW = 24;

  // AXI masters
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiUidW = 4;
  localparam int unsigned AxiPortW = 2;
  localparam int unsigned AxiIdW = AxiUidW + AxiPortW;
  localparam int unsigned AxiLenW = 8;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // Byte sizes
  localparam int unsigned UnitBytes = 4096;
  localparam int unsigned UnitShift = 12;
  localparam int unsigned L2pLineBytes = 32;
  localparam int unsigned SbRecordBytes = 128;
  localparam int unsigned SbRecordShift = 7;
  localparam int unsigned P2lBeatBytes = 16;
  localparam int unsigned SummaryPagesMax = 256;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // ---------------------------------------------------------------------------
  // L2P entry and NAND addresses
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [DieW-1:0]    die;
    logic [BlockW-1:0]  block;
    logic [PageW-1:0]   page;
    logic [SectorW-1:0] sector;
  } l2p_entry_t;

  localparam logic [EntryW-1:0] L2pUnmapped = 32'hFFFF_FFFF;
  localparam logic [EntryW-1:0] L2pLost = 32'hFFFF_FFFE;

  typedef struct packed {
    logic [DieW-1:0]   die;
    logic [BlockW-1:0] block;
    logic [PageW-1:0]  page;
  } page_addr_t;

  // ---------------------------------------------------------------------------
  // Host command and completion ports
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    HOST_READ  = 3'd0,
    HOST_WRITE = 3'd1,
    HOST_TRIM  = 3'd2,
    HOST_FLUSH = 3'd3
  } host_op_e;

  typedef struct packed {
    host_op_e           op;
    logic [TagW-1:0]    tag;
    logic [LbaW-1:0]    lba;
    logic [CountW-1:0]  count;
    logic [HandleW-1:0] handle;
  } host_cmd_t;

  typedef enum logic [2:0] {
    HST_OK            = 3'd0,
    HST_UNCORRECTABLE = 3'd1,
    HST_RANGE         = 3'd2,
    HST_ZERO_COUNT    = 3'd3,
    HST_TAG_BUSY      = 3'd4,
    HST_BAD_OP        = 3'd5,
    HST_NO_SPACE      = 3'd6
  } host_status_e;

  typedef enum logic {
    CPL_UNIT = 1'b0,
    CPL_CMD  = 1'b1
  } host_cpl_kind_e;

  typedef enum logic [2:0] {
    LOC_OWN      = 3'd0,
    LOC_WRITE    = 3'd1,
    LOC_GC       = 3'd2,
    LOC_UNMAPPED = 3'd3,
    LOC_UNCORR   = 3'd4
  } unit_loc_e;

  typedef struct packed {
    host_cpl_kind_e     kind;
    logic [TagW-1:0]    tag;
    host_status_e       status;
    logic [CountW-1:0]  unit;
    unit_loc_e          loc;
    logic [HandleW-1:0] handle;
  } host_cpl_t;

  typedef struct packed {logic [HandleW-1:0] handle;} host_release_t;

  // ---------------------------------------------------------------------------
  // Channel ports
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CH_READ    = 2'd0,
    CH_PROGRAM = 2'd1,
    CH_ERASE   = 2'd2
  } chan_op_e;

  typedef struct packed {
    chan_op_e                               op;
    logic [WayW-1:0]                        way;
    logic [BlockW-1:0]                      block;
    logic [PageW-1:0]                       page;
    logic [SectorsPerPage-1:0]              sector_mask;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
  } chan_cmd_t;

  typedef enum logic [2:0] {
    CST_OK         = 3'd0,
    CST_CORR_HIGH  = 3'd1,
    CST_UNCORR     = 3'd2,
    CST_PROG_FAIL  = 3'd3,
    CST_ERASE_FAIL = 3'd4
  } chan_status_e;

  typedef struct packed {
    logic [WayW-1:0]           way;
    chan_status_e              status;
    logic [SectorsPerPage-1:0] uncorr_mask;
  } chan_cpl_t;

  // ---------------------------------------------------------------------------
  // AXI channels between units and the arbiters
  // ---------------------------------------------------------------------------

  // Bursts are INCR of 16-byte beats, so only id, address and length travel
  typedef struct packed {
    logic [AxiUidW-1:0]  id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } axi_req_t;

  typedef struct packed {
    logic [AxiUidW-1:0]  id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiUidW-1:0] id;
    logic [1:0]         resp;
  } axi_b_t;

  // DRAM master ports in arbitration order
  typedef enum logic [AxiPortW-1:0] {
    DRAM_PORT_MAPC  = 2'd0,
    DRAM_PORT_META  = 2'd1,
    DRAM_PORT_GC    = 2'd2,
    DRAM_PORT_RECON = 2'd3
  } dram_port_e;

  // Buffer master ports in arbitration order
  typedef enum logic [AxiPortW-1:0] {
    BUF_PORT_PARITY = 2'd0,
    BUF_PORT_META   = 2'd1,
    BUF_PORT_RECON  = 2'd2,
    BUF_PORT_GC     = 2'd3
  } buf_port_e;

  // ---------------------------------------------------------------------------
  // Map cache requests
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MAP_LOOKUP      = 2'd0,
    MAP_UPDATE      = 2'd1,
    MAP_COND_UPDATE = 2'd2
  } map_op_e;

  typedef enum logic [1:0] {
    MSRC_FRONT   = 2'd0,
    MSRC_ALLOC   = 2'd1,
    MSRC_GC      = 2'd2,
    MSRC_REBUILD = 2'd3
  } map_src_e;

  localparam int unsigned NumMapSrcs = 4;

  typedef struct packed {
    map_op_e            op;
    map_src_e           src;
    logic [MapCtxW-1:0] ctx;
    logic [LbaW-1:0]    lba;
    l2p_entry_t         new_entry;
    l2p_entry_t         expect_entry;
  } map_req_t;

  typedef struct packed {
    map_src_e           src;
    logic [MapCtxW-1:0] ctx;
    map_op_e            op;
    l2p_entry_t         old_entry;
    logic               applied;
    logic               error;
  } map_rsp_t;

  // Valid-count change of one applied update, reduced to the superblocks it leaves and enters
  typedef struct packed {
    logic              old_mapped;
    logic [BlockW-1:0] old_sb;
    logic              new_mapped;
    logic [BlockW-1:0] new_sb;
  } vc_change_t;

  // Reduce an update's old and new entries to its valid-count change
  function automatic vc_change_t vc_change_of(l2p_entry_t old_entry, l2p_entry_t new_entry);
    vc_change_t change;
    change.old_mapped = (old_entry != L2pUnmapped) && (old_entry != L2pLost);
    change.old_sb = old_entry.block;
    change.new_mapped = (new_entry != L2pUnmapped) && (new_entry != L2pLost);
    change.new_sb = new_entry.block;
    return change;
  endfunction

  // ---------------------------------------------------------------------------
  // Front to allocator
  // ---------------------------------------------------------------------------

  typedef enum logic {
    WU_DATA  = 1'b0,
    WU_FLUSH = 1'b1
  } wr_unit_kind_e;

  typedef struct packed {
    wr_unit_kind_e      kind;
    logic [LbaW-1:0]    lba;
    logic [HandleW-1:0] handle;
    logic [TagW-1:0]    tag;
    logic [WinIdxW-1:0] win;
  } wr_unit_t;

  typedef enum logic {
    WD_UNITS = 1'b0,
    WD_FLUSH = 1'b1
  } wr_done_kind_e;

  // Units of one page that are now on NAND, or a flush that has finished
  typedef struct packed {
    wr_done_kind_e                       kind;
    logic [SectorsPerPage-1:0]           mask;
    logic [SectorsPerPage-1:0][TagW-1:0] tag;
  } wr_done_t;

  // ---------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RSRC_HOST    = 2'd0,
    RSRC_GC      = 2'd1,
    RSRC_RECON   = 2'd2,
    RSRC_REBUILD = 2'd3
  } rd_src_e;

  typedef struct packed {
    rd_src_e                                src;
    logic [RdCtxW-1:0]                      ctx;
    page_addr_t                             addr;
    logic [SectorsPerPage-1:0]              sector_mask;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
  } rd_req_t;

  typedef enum logic [1:0] {
    RD_OK      = 2'd0,
    RD_FORWARD = 2'd1,
    RD_UNCORR  = 2'd2
  } rd_status_e;

  typedef struct packed {
    rd_src_e                   src;
    logic [RdCtxW-1:0]         ctx;
    rd_status_e                status;
    logic [SectorsPerPage-1:0] uncorr_mask;
    logic [HandleW-1:0]        fwd_handle;
    logic                      fwd_gc;
  } rd_cpl_t;

  typedef struct packed {
    rd_src_e            src;
    logic [RdCtxW-1:0]  ctx;
    l2p_entry_t         addr;
    logic [HandleW-1:0] handle;
    logic               die_failed;
  } recon_req_t;

  // ---------------------------------------------------------------------------
  // Programs and erases
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PK_DATA    = 2'd0,
    PK_PARITY  = 2'd1,
    PK_PAD     = 2'd2,
    PK_SUMMARY = 2'd3
  } prog_kind_e;

  typedef enum logic {
    STREAM_HOST = 1'b0,
    STREAM_GC   = 1'b1
  } stream_e;

  typedef struct packed {
    prog_kind_e                             kind;
    stream_e                                stream;
    page_addr_t                             addr;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
    logic [SectorsPerPage-1:0]              unit_mask;
    logic [SectorsPerPage-1:0][TagW-1:0]    tag;
    logic [SlotW-1:0]                       slot;
    logic [PageSeqW-1:0]                    page_seq;
    logic                                   rewrite;
    logic [ProgPoolIdxW-1:0]                pool_idx;
  } prog_desc_t;

  typedef enum logic [1:0] {
    PS_OK       = 2'd0,
    PS_FAIL     = 2'd1,
    PS_DIE_FAIL = 2'd2
  } prog_status_e;

  typedef struct packed {
    prog_desc_t   desc;
    prog_status_e status;
  } prog_cpl_t;

  typedef struct packed {
    logic [DieW-1:0]   die;
    logic [BlockW-1:0] block;
  } erase_req_t;

  typedef struct packed {
    logic [DieW-1:0]   die;
    logic [BlockW-1:0] block;
    logic              ok;
  } erase_cpl_t;

  // ---------------------------------------------------------------------------
  // Parity slots
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [HandleW-1:0] handle;
    logic [SlotW-1:0]   slot;
    logic [SectorW-1:0] sector;
    logic               first;
    logic               final_member;
    logic               pad;
    stream_e            stream;
    logic [XorSeqW-1:0] seq;
  } xor_req_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic             hold;
  } slot_free_t;

  typedef struct packed {
    logic [SlotW-1:0]    slot;
    logic [QuarterW-1:0] quarter;
  } quarter_t;

  // ---------------------------------------------------------------------------
  // Metadata
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SB_FREE       = 3'd0,
    SB_OPEN       = 3'd1,
    SB_CLOSED     = 3'd2,
    SB_RELOCATING = 3'd3,
    SB_ERASING    = 3'd4,
    SB_RETIRED    = 3'd5,
    SB_HELD       = 3'd6
  } sb_state_e;

  typedef struct packed {
    logic [ValidCountW-1:0] valid_count;
    logic [EraseCountW-1:0] erase_count;
    sb_state_e              state;
    logic                   refresh;
    logic                   fail_flag;
    logic                   unprotected;
    logic                   left_open;
  } sb_entry_t;

  localparam int unsigned SbEntryW = $bits(sb_entry_t);
  localparam int unsigned SbPerWord = 6;
  localparam int unsigned SbWordW = 256;
  localparam int unsigned SbWords = (NumBlocks + SbPerWord - 1) / SbPerWord;

  // Stripe of a superblock named in its record by row and group
  localparam int unsigned MaxGroups = MaxDies / MinGroupWidth;
  localparam int unsigned RecGroupW = $clog2(MaxGroups);

  typedef struct packed {
    logic [RecGroupW-1:0] group;
    logic [PageW-1:0]     row;
  } rec_stripe_t;

  // Stripes left without parity that a record lists. A count above the list size means that
  // more were lost than it holds.
  localparam int unsigned UnprotListMax = 23;
  localparam int unsigned UnprotCountW = 16;
  localparam int unsigned UnprotListW = UnprotListMax * $bits(rec_stripe_t);
  localparam int unsigned RecordSpareW = SbRecordBytes * 8 - 2 * MaxDies - GroupPosW - PageW -
                                         PageSeqW - 8 - UnprotListW - UnprotCountW;

  // Superblock record in DRAM, 128 bytes
  typedef struct packed {
    logic [MaxDies-1:0]              member;
    logic [MaxDies-1:0]              retired;
    logic [GroupPosW-1:0]            rotation;
    logic [PageW-1:0]                summary_row;
    logic [PageSeqW-1:0]             data_pages;
    logic [7:0]                      flags;
    logic [RecordSpareW-1:0]         spare;
    rec_stripe_t [UnprotListMax-1:0] unprot_list;
    logic [UnprotCountW-1:0]         unprot_count;
  } sb_record_t;

  // Bits of the superblock record's flags
  localparam int unsigned RecFlagUnprotected = 0;

  typedef struct packed {
    logic [BlockW-1:0] sb;
    sb_state_e         from_state;
    sb_state_e         to_state;
  } sb_claim_t;

  typedef struct packed {
    logic [BlockW-1:0] sb;
    logic              granted;
  } sb_claim_rsp_t;

  typedef enum logic [1:0] {
    SF_REFRESH     = 2'd0,
    SF_FAIL        = 2'd1,
    SF_UNPROTECTED = 2'd2
  } sb_flag_e;

  typedef struct packed {
    logic [BlockW-1:0] sb;
    sb_flag_e          flag;
  } sb_flag_t;

  typedef struct packed {
    stream_e                             stream;
    logic [BlockW-1:0]                   sb;
    logic [PageSeqW-1:0]                 page_seq;
    logic [SectorsPerPage-1:0][LbaW-1:0] lba;
  } p2l_beat_t;

  // Read back the staged P2L beat of one data page (rewrite after a failure)
  typedef struct packed {
    stream_e             stream;
    logic [PageSeqW-1:0] page_seq;
  } p2l_query_t;

  typedef struct packed {
    logic [SectorsPerPage-1:0][LbaW-1:0] lba;
    logic                                error;
  } p2l_answer_t;

  // Copy of one 16 KiB summary page from a stream's staging area at close
  typedef struct packed {
    stream_e             stream;
    logic [BlockW-1:0]   sb;
    logic [PageSeqW-1:0] data_pages;
    logic [PageW-1:0]    summary_page;
    logic [HandleW-1:0]  handle_base;
  } summary_req_t;

  typedef struct packed {
    logic [BlockW-1:0] sb;
    logic              write;
    sb_record_t        record;
  } sb_rec_req_t;

  typedef struct packed {
    logic [BlockW-1:0] sb;
    sb_record_t        record;
    logic              error;
  } sb_rec_rsp_t;

  typedef struct packed {
    logic [$clog2(SbWords)-1:0]         word;
    logic [SbPerWord-1:0][SbEntryW-1:0] entry;
  } sb_scan_beat_t;

  typedef enum logic [1:0] {
    TBL_INIT = 2'd0,
    TBL_LOAD = 2'd1,
    TBL_SAVE = 2'd2
  } table_cmd_e;

  // ---------------------------------------------------------------------------
  // Garbage collection, reconstruction and rebuild
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    JOB_VICTIM  = 2'd0,
    JOB_REBUILD = 2'd1,
    JOB_REPAIR  = 2'd2
  } reloc_kind_e;

  typedef struct packed {
    reloc_kind_e       kind;
    logic [BlockW-1:0] sb;
    logic [PageW-1:0]  row_first;
    logic [PageW-1:0]  row_last;
    logic              die_filter_en;
    logic [DieW-1:0]   die_filter;
  } reloc_job_t;

  // Stripe that owns a parity slot, from the slot's take until its release
  typedef struct packed {
    logic              valid;
    logic              held;
    logic              unprotected;
    stream_e           stream;
    logic [BlockW-1:0] sb;
    logic [PageW-1:0]  row;
    logic [DieW-1:0]   group_base;
  } slot_stripe_t;

  // End of a relocation job: every unit it handed over has committed
  typedef struct packed {
    reloc_kind_e       kind;
    logic [BlockW-1:0] sb;
    logic              lost;
  } reloc_done_t;

  // Rebuild queue, jobs in flight and status
  localparam int unsigned RebuildJobs = 2;
  localparam int unsigned RebuildQueueDepth = 4;
  localparam int unsigned RebuildQueueW = $clog2(RebuildQueueDepth + 1);

  typedef struct packed {
    logic                     busy;
    logic [DieW-1:0]          die;
    logic [RebuildQueueW-1:0] queued;
    logic [7:0]               done_count;
  } rebuild_status_t;

  // One relocated unit handed to the GC stream
  typedef struct packed {
    logic [LbaW-1:0]    lba;
    logic [HandleW-1:0] handle;
    l2p_entry_t         source;
    logic               lost;
  } gc_unit_t;

  // Handles of a GC data page that has programmed and whose XOR reads have retired
  typedef struct packed {
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
    logic [SectorsPerPage-1:0]              unit_mask;
  } gc_page_done_t;

  // XOR of one buffer handle into a lent quarter, for reconstruction
  typedef struct packed {
    quarter_t           qtr;
    logic [HandleW-1:0] handle;
    logic               first;
    logic               last;
    logic [HandleW-1:0] dest_handle;
  } recon_xor_t;

  // Quarter written out to its destination handle, or failed on the buffer
  typedef struct packed {
    quarter_t qtr;
    logic     error;
  } recon_xor_done_t;

  // ---------------------------------------------------------------------------
  // Registers, configuration and error log
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                   enable;
    logic                   quiesce;
    logic [LbaW-1:0]        capacity;
    logic [AxiAddrW-1:0]    l2p_base;
    logic [AxiAddrW-1:0]    record_base;
    logic [AxiAddrW-1:0]    staging_base;
    logic [AxiAddrW-1:0]    table_base;
    logic [AxiAddrW-1:0]    buffer_base;
    logic [HandleW-1:0]     parity_handle_base;
    logic [HandleW-1:0]     pad_handle;
    logic [HandleW-1:0]     summary_handle_base;
    logic [HandleW-1:0]     gc_handle_base;
    logic [HandleW-1:0]     gc_handle_count;
    logic [HandleW-1:0]     recon_handle_base;
    logic [15:0]            pad_idle;
    logic [7:0]             read_burst;
    logic [7:0]             fail_threshold;
    logic [BlockW:0]        gc_threshold;
    logic [EraseCountW-1:0] wl_threshold;
    logic [BlockW:0]        gc_start;
    logic [7:0]             wl_ratio;
  } cfg_t;

  typedef enum logic [3:0] {
    ERR_SRC_FRONT   = 4'd0,
    ERR_SRC_MAPC    = 4'd1,
    ERR_SRC_ALLOC   = 4'd2,
    ERR_SRC_PARITY  = 4'd3,
    ERR_SRC_SCHED   = 4'd4,
    ERR_SRC_META    = 4'd5,
    ERR_SRC_GC      = 4'd6,
    ERR_SRC_RECON   = 4'd7,
    ERR_SRC_REBUILD = 4'd8
  } err_src_e;

  typedef enum logic [4:0] {
    ERR_HOST_RANGE    = 5'd0,
    ERR_HOST_COUNT    = 5'd1,
    ERR_HOST_TAG      = 5'd2,
    ERR_HOST_OP       = 5'd3,
    ERR_AXI           = 5'd4,
    ERR_PROG_FAIL     = 5'd5,
    ERR_ERASE_FAIL    = 5'd6,
    ERR_UNCORR        = 5'd7,
    ERR_DIE_FAILED    = 5'd8,
    ERR_UNPROTECTED   = 5'd9,
    ERR_LOST          = 5'd10,
    ERR_PARITY_FAIL   = 5'd11,
    ERR_SPURIOUS_CPL  = 5'd12,
    ERR_REWRITE_FULL  = 5'd13,
    ERR_GC_PINNED     = 5'd14,
    ERR_NOT_EMPTY     = 5'd15,
    ERR_HOST_NO_SPACE = 5'd16
  } err_code_e;

  typedef struct packed {
    err_src_e    src;
    err_code_e   code;
    logic [31:0] info;
  } err_entry_t;

  localparam int unsigned NumErrSrcs = 9;

endpackage
