// Front end internal types

package mdn_front_pkg;

  import mdn_pkg::*;

  // Queue depths and limits
  localparam int unsigned CmdQueueDepth = 2;
  localparam int unsigned MapQueueDepth = 4;
  // An entry is held for the whole loop through the map cache, longer than a miss holds
  // an MSHR there, so the front end keeps more lookups in flight than the map cache has MSHRs
  localparam int unsigned LookupSlots = 20;
  localparam int unsigned LookupIdxW = $clog2(LookupSlots);
  localparam int unsigned WrQueueDepth = 4;
  localparam int unsigned HitQueueDepth = 4;
  localparam int unsigned RdCplQueueDepth = 4;
  localparam int unsigned RdReqQueueDepth = 2;
  localparam int unsigned LookupCplDepth = 4;
  // Generations of the write fence, each a flag per tag and the newest stamp of its members
  localparam int unsigned FenceGens = 2;
  localparam int unsigned TrimCplDepth = 4;
  localparam int unsigned ErrCplDepth = 2;

  // Write queue of accepted writes, flushes and trims behind them, not yet wholly in the window.
  // Writes take at most WrCmdWrites entries, so that a flush or a trim that must follow a
  // queued write still finds one while the writes wait for credits or a superblock.
  localparam int unsigned WrCmdDepth = 12;
  localparam int unsigned WrCmdWrites = 10;
  localparam int unsigned WrCmdIdxW = $clog2(WrCmdDepth);
  localparam int unsigned WrCmdCountW = $clog2(WrCmdDepth + 1);
  // Reads and trims accepted but not yet wholly split: the command queue and the read splitter
  localparam int unsigned ReadsAheadW = $clog2(CmdQueueDepth + 2);

  // Counters of multi-unit reads and trims. Writes count in the tag table.
  localparam int unsigned CmdSlots = 32;
  localparam int unsigned SlotIdxW = $clog2(CmdSlots);
  localparam int unsigned SlotCountW = $clog2(CmdSlots + 1);
  localparam int unsigned NumSlotPorts = 2;
  localparam int unsigned SlotPortRead = 0;
  localparam int unsigned SlotPortTrim = 1;

  // Tell whether a command takes a unit counter
  function automatic logic needs_counter(host_op_e op, logic [CountW-1:0] count);
    logic has_units;
    has_units = (op == HOST_READ) || (op == HOST_TRIM);
    return has_units && (count > CountW'(1));
  endfunction

  // Read stamps in flight are kept within one bitmap of 1,024. A slow read holds the
  // oldest stamp while the reads of every other die go on, so the span is set well
  // above the 256 tags.
  localparam int unsigned StampIdxW = 10;
  localparam int unsigned StampSlots = 1 << StampIdxW;
  localparam int unsigned StampSpanLimit = StampSlots - 6;

  // Tag table word
  localparam int unsigned TagWordW = 32;
  localparam int unsigned TagWordSpareW = TagWordW - StampIdxW - HandleW;

  typedef struct packed {
    logic [TagWordSpareW-1:0] spare;
    logic [StampIdxW-1:0]     stamp;
    logic [HandleW-1:0]       handle;
  } tag_word_t;

  // Tag table word of a write: units not yet reported by wr_done
  localparam int unsigned TagLeftSpareW = TagWordW - CountW;

  typedef struct packed {
    logic [TagLeftSpareW-1:0] spare;
    logic [CountW-1:0]        left;
  } tag_left_t;

  // Sectors of one page that share a write tag, or a flush marker
  localparam int unsigned PageUnitsW = $clog2(SectorsPerPage + 1);

  typedef struct packed {
    logic                  flush;
    logic [TagW-1:0]       tag;
    logic [PageUnitsW-1:0] unit_count;
  } wr_event_t;

  // Unit kinds leaving the splitter
  typedef enum logic [1:0] {
    UK_READ  = 2'd0,
    UK_WRITE = 2'd1,
    UK_TRIM  = 2'd2,
    UK_FLUSH = 2'd3
  } unit_kind_e;

  typedef struct packed {
    unit_kind_e         kind;
    logic [TagW-1:0]    tag;
    logic [CountW-1:0]  unit;
    logic [LbaW-1:0]    lba;
    logic [HandleW-1:0] handle;
    logic [WinIdxW-1:0] win;
  } split_unit_t;

  // Read unit answer entering the tag pipeline
  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic [CountW-1:0]  unit;
    unit_loc_e          loc;
    logic [HandleW-1:0] handle;
  } rd_event_t;

  // Read unit completion waiting for the port
  typedef struct packed {
    logic [TagW-1:0]      tag;
    logic [CountW-1:0]    unit;
    unit_loc_e            loc;
    logic [HandleW-1:0]   handle;
    logic                 last;
    logic                 uncorr;
    logic [StampIdxW-1:0] stamp;
  } rd_cpl_entry_t;

  // Unit of a lookup entry, matched against the answer context
  typedef struct packed {
    logic [TagW-1:0]   tag;
    logic [CountW-1:0] unit;
  } lookup_key_t;

  // Lookup answer kept in its entry until the head takes it
  typedef struct packed {
    logic       error;
    l2p_entry_t entry;
  } lookup_answer_t;

  // Host read waiting for the scheduler, in the fields that a one-sector read uses
  typedef struct packed {
    lookup_key_t        key;
    l2p_entry_t         entry;
    logic [HandleW-1:0] handle;
  } host_read_t;


  // Map request as queued
  typedef struct packed {
    logic               trim;
    logic [LbaW-1:0]    lba;
    logic [MapCtxW-1:0] ctx;
  } map_entry_t;

  typedef struct packed {
    logic [TagW-1:0]      tag;
    host_status_e         status;
    logic                 read;
    logic [StampIdxW-1:0] stamp;
  } err_cpl_t;

  // Map request context of a trim update
  localparam int unsigned TrimCtxPadW = MapCtxW - TagW - WinIdxW;

endpackage
