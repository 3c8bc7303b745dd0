// Allocator internal types

package mdn_alloc_pkg;

  import mdn_pkg::*;

  localparam int unsigned LastRow = PagesPerBlock - 1;
  localparam int unsigned RowCountW = RowIdxW + 1;
  localparam int unsigned OutCountW = 8;
  localparam int unsigned RewriteQueueDepth = 4;
  localparam int unsigned ClosingSlots = 2;

  // Lowest page_seq values whose outstanding data pages each stream tracks one by one, so a new
  // superblock can fill them while the older one still programs its last rows
  localparam int unsigned StagingGuardSeqs = 32;
  localparam int unsigned StagingGuardW = $clog2(StagingGuardSeqs);
  localparam int unsigned OldLowW = $clog2(ClosingSlots + 1);
  localparam int unsigned SummaryShift = 10;
  localparam int unsigned SummarySetHandles = 8;
  localparam int unsigned CreditW = 24;
  localparam int unsigned MapQueueDepth = 8;
  localparam int unsigned MapPendW = $clog2(MapQueueDepth * SectorsPerPage + 1);
  localparam int unsigned DoneQueueDepth = 4;
  localparam int unsigned DoneCountW = $clog2(DoneQueueDepth + 1);
  localparam int unsigned GcDoneDepth = 4;
  localparam int unsigned GcDoneCountW = $clog2(GcDoneDepth + 1);
  localparam int unsigned GcPagesOutW = ProgPoolIdxW + 1;

  // Map updates of the GC stream carry a marker bit and the tag of their stripe's commit entry
  // in ctx, so the commit tracker counts their responses per stripe
  localparam int unsigned CommitTagW = $clog2(NumSlots);
  localparam int unsigned MapCtxGcBit = MapCtxW - 1;
  localparam int unsigned MapOwedW = $clog2((GroupWidth - 1) * SectorsPerPage + 1);

  // XOR requests of one stream that the parity unit may hold unretired
  localparam int unsigned XorOutstandingMax = 64;

  // One unit waiting in a stream's open page
  typedef struct packed {
    logic [LbaW-1:0]    lba;
    logic [HandleW-1:0] handle;
    logic [TagW-1:0]    tag;
    logic [EntryW-1:0]  aux;
    logic               lost;
  } alloc_unit_t;

  // Placed page handed from a stream to the issue stage
  typedef struct packed {
    prog_kind_e                             kind;
    stream_e                                stream;
    logic                                   rewrite;
    logic                                   unmapped;
    logic [ProgPoolIdxW-1:0]                pool_idx;
    page_addr_t                             addr;
    page_addr_t                             fail_addr;
    logic [SlotW-1:0]                       slot;
    logic [PageSeqW-1:0]                    page_seq;
    logic                                   first;
    logic                                   final_page;
    logic                                   xor_en;
    logic                                   xor_final;
    logic [DieW-1:0]                        parity_die;
    logic                                   p2l_en;
    logic [SectorsPerPage-1:0]              unit_mask;
    logic [SectorsPerPage-1:0]              lost;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
    logic [SectorsPerPage-1:0][TagW-1:0]    tag;
    logic [SectorsPerPage-1:0][LbaW-1:0]    lba;
    logic [SectorsPerPage-1:0][EntryW-1:0]  aux;
  } alloc_page_t;

  // XOR requests and parity descriptor of one page, kept per stream in the issue stage
  typedef struct packed {
    page_addr_t                             addr;
    logic [SlotW-1:0]                       slot;
    logic                                   first;
    logic                                   final_page;
    logic                                   xor_final;
    logic [DieW-1:0]                        parity_die;
    logic [SectorsPerPage-1:0]              pad;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
  } alloc_xor_page_t;

  // Failed data page waiting to be placed again
  typedef struct packed {
    logic [ProgPoolIdxW-1:0]                pool_idx;
    page_addr_t                             addr;
    logic [PageSeqW-1:0]                    page_seq;
    logic [SectorsPerPage-1:0]              unit_mask;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
    logic [SectorsPerPage-1:0][TagW-1:0]    tag;
  } alloc_rewrite_t;

  // Map update queued behind an accepted descriptor
  typedef struct packed {
    map_req_t req;
    stream_e  stream;
    logic     retire;
    logic     clear;
    logic     skip;
  } alloc_map_entry_t;

  // Record and claim operations
  typedef enum logic [1:0] {
    ROP_OPEN   = 2'd0,
    ROP_RETIRE = 2'd1,
    ROP_CLOSE  = 2'd2
  } alloc_rec_op_e;

  // Record update: retire a block, list a stripe as unprotected, or both. The stripe is the row
  // and the group of stripe_die. A held stripe is listed for the time after a reset, and no slot
  // waits for its record.
  typedef struct packed {
    logic [BlockW-1:0] sb;
    logic [DieW-1:0]   die;
    logic              block_fail;
    logic              unprotect;
    logic              held;
    logic [PageW-1:0]  row;
    logic [DieW-1:0]   stripe_die;
  } alloc_retire_t;

  typedef struct packed {
    logic [BlockW-1:0]   sb;
    logic [PageW-1:0]    summary_row;
    logic [PageSeqW-1:0] data_pages;
    logic                held;
  } alloc_close_t;

endpackage
