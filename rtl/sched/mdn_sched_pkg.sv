// Scheduler internal types

package mdn_sched_pkg;

  import mdn_pkg::*;

  // Die state word, one per die in the two-port register file. The read-burst
  // counters sit in flops beside it, because the word has no room for them.
  localparam int unsigned DieStateW = 64;
  localparam int unsigned RecordsPerDie = 2;
  localparam int unsigned RecAddrW = BlockW + PageW;
  localparam int unsigned BurstW = 8;
  localparam int unsigned FailCountW = 8;
  localparam int unsigned DieWords = (NumDies > 1) ? (1 << DieIdxW) : 2;

  // Parked address reads and output queue depths
  localparam int unsigned ParkDepth = 4;
  localparam int unsigned ParkIdxW = $clog2(ParkDepth);

  // Programs taken from the streams that wait for a record of their die
  localparam int unsigned ProgIntakeDepth = 4;
  // Parity programs, one for each parity slot
  localparam int unsigned ParIntakeDepth = NumSlots;

  // Program pool entries that the program intake and the erases may commit. An intake program
  // holds its entry from its push, so that it never waits for a report to be taken. The
  // margins cover the cycle of the registered checks and the page that the allocator loads
  // while prog_room_o still shows room.
  localparam int unsigned PoolPushMargin = 3;
  localparam int unsigned PoolEraseMargin = 4;
  localparam int unsigned PoolRoomMargin = 4;
  localparam int unsigned PoolEraseWaitMargin = 2;

  // Address entries that GC and rebuild reads may hold, the rest kept for reconstruction reads
  localparam int unsigned ReadAddrOtherMax = ReadPoolAddrDepth - ReadPoolReconKeep;
  localparam int unsigned HostIdxW = $clog2(ReadPoolHostDepth);
  localparam int unsigned AddrIdxW = $clog2(ReadPoolAddrDepth);
  localparam int unsigned AddrCountW = AddrIdxW + 1;

  // Held host reads taken in a row before a held GC or rebuild read gets its turn
  localparam int unsigned HeldHostRun = 16;
  localparam int unsigned HeldRunW = $clog2(HeldHostRun + 1);

  // Queue links, five to a register file word. Entry i sits in word i mod 64, lane i div 64.
  localparam int unsigned LinkLanes = 5;
  localparam int unsigned LinkWords = 64;
  localparam int unsigned LinkWordIdxW = $clog2(LinkWords);
  localparam int unsigned LinkLaneW = $clog2(LinkLanes);
  localparam int unsigned LinkWordW = LinkLanes * ReadPoolIdxW;
  localparam int unsigned RewriteIdxW = $clog2(RewriteDepth);
  localparam int unsigned ProgNonParityMax = ProgPoolDepth - ProgPoolParityKeep;
  // Program pool flags padded to a power of two, so that no index passes their end
  localparam int unsigned ProgPoolSpan = 1 << ProgPoolIdxW;
  localparam int unsigned WayIdxW = (WaysPerChannel > 1) ? $clog2(WaysPerChannel) : 1;
  localparam int unsigned WaySpan = 1 << WayIdxW;

  // Error code for a completion with no command outstanding on its way
  localparam err_code_e ErrSpuriousCpl = ERR_SPURIOUS_CPL;
  // Error code for a failed data page that found the rewrite queue full
  localparam err_code_e ErrRewriteFull = ERR_REWRITE_FULL;

  typedef struct packed {
    logic [ReadPoolIdxW-1:0] rd_head;
    logic [ReadPoolIdxW-1:0] rd_tail;
    logic [ProgPoolIdxW-1:0] pg_head;
    logic [ProgPoolIdxW-1:0] pg_tail;
    logic [FailCountW-1:0] fail_count;
    logic [RecordsPerDie-1:0][ProgPoolIdxW-1:0] rec_idx;
    logic out_prog;
    logic [ReadPoolIdxW-1:0] out_idx;
  } die_state_t;

  // Record addresses of one die, block and page of each record slot
  typedef logic [RecordsPerDie-1:0][RecAddrW-1:0] rec_addr_t;

  // Host read entry: one sector of the die the entry is queued on, read into one handle
  typedef struct packed {
    logic [RdCtxW-1:0]  ctx;
    logic [HandleW-1:0] handle;
    logic [BlockW-1:0]  block;
    logic [PageW-1:0]   page;
    logic [SectorW-1:0] sector;
  } host_entry_t;

  // Address read entry of GC, rebuild and reconstruction reads
  typedef struct packed {
    rd_src_e                                src;
    logic [RdCtxW-1:0]                      ctx;
    logic [BlockW-1:0]                      block;
    logic [PageW-1:0]                       page;
    logic [SectorsPerPage-1:0]              sector_mask;
    logic [SectorsPerPage-1:0][HandleW-1:0] handle;
  } addr_entry_t;

  // Read descriptor as the output stage sees it, handles beside it
  typedef struct packed {
    rd_src_e                                                 src;
    logic [RdCtxW-1:0]                                       ctx;
    logic [DieW-1:0]                                         die;
    logic [BlockW-1:0]                                       block;
    logic [PageW-1:0]                                        page;
    logic [SectorsPerPage-1:0]                               sector_mask;
    logic [64-2-RdCtxW-DieW-BlockW-PageW-SectorsPerPage-1:0] spare;
  } rd_desc_t;

  typedef logic [SectorsPerPage-1:0][HandleW-1:0] handles_t;

  // Lowest sector of a mask
  function automatic logic [SectorW-1:0] first_sector(logic [SectorsPerPage-1:0] mask);
    logic [SectorW-1:0] sector;
    sector = '0;
    for (int sec = SectorsPerPage - 1; sec >= 0; sec--) begin
      if (mask[sec]) begin
        sector = SectorW'(sec);
      end
    end
    return sector;
  endfunction

  // Lowest set bit of a read pool or program pool vector, with a found flag above the index.
  // The search runs per group of SearchGroupW entries and then over the groups, because one
  // chain over the read pool is too deep for the clock.
  localparam int unsigned SearchGroupW = 16;
  localparam int unsigned SearchGroupIdxW = $clog2(SearchGroupW);
  localparam int unsigned RdSearchGroups = (ReadPoolDepth + SearchGroupW - 1) / SearchGroupW;
  localparam int unsigned PgSearchGroups = (ProgPoolDepth + SearchGroupW - 1) / SearchGroupW;

  function automatic logic [ReadPoolIdxW:0] first_set_rd(logic [ReadPoolDepth-1:0] vec);
    logic [RdSearchGroups-1:0] group_any;
    logic [SearchGroupIdxW-1:0] group_idx[RdSearchGroups];
    logic [ReadPoolIdxW:0] result;
    group_any = '0;
    for (int group = 0; group < RdSearchGroups; group++) begin
      group_idx[group] = '0;
      for (int idx = SearchGroupW - 1; idx >= 0; idx--) begin
        if (group * SearchGroupW + idx < ReadPoolDepth && vec[group*SearchGroupW+idx]) begin
          group_any[group] = 1'b1;
          group_idx[group] = SearchGroupIdxW'(idx);
        end
      end
    end
    result = '0;
    for (int group = RdSearchGroups - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        result = {1'b1, ReadPoolIdxW'(group * SearchGroupW + int'(group_idx[group]))};
      end
    end
    return result;
  endfunction

  function automatic logic [ProgPoolIdxW:0] first_set_pg(logic [ProgPoolDepth-1:0] vec);
    logic [PgSearchGroups-1:0] group_any;
    logic [SearchGroupIdxW-1:0] group_idx[PgSearchGroups];
    logic [ProgPoolIdxW:0] result;
    group_any = '0;
    for (int group = 0; group < PgSearchGroups; group++) begin
      group_idx[group] = '0;
      for (int idx = SearchGroupW - 1; idx >= 0; idx--) begin
        if (group * SearchGroupW + idx < ProgPoolDepth && vec[group*SearchGroupW+idx]) begin
          group_any[group] = 1'b1;
          group_idx[group] = SearchGroupIdxW'(idx);
        end
      end
    end
    result = '0;
    for (int group = PgSearchGroups - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        result = {1'b1, ProgPoolIdxW'(group * SearchGroupW + int'(group_idx[group]))};
      end
    end
    return result;
  endfunction

  // Program pool word
  localparam int unsigned PgWordW = $bits(prog_desc_t);

  typedef enum logic [3:0] {
    OP_NONE       = 4'd0,
    OP_COMPLETE   = 4'd1,
    OP_SPURIOUS   = 4'd2,
    OP_DISPATCH   = 4'd3,
    OP_FAIL_CLEAR = 4'd4,
    OP_REQUEUE    = 4'd5,
    OP_PARITY     = 4'd6,
    OP_HOST_RD    = 4'd7,
    OP_ADDR_RD    = 4'd8,
    OP_PROGRAM    = 4'd9,
    OP_REWRITE    = 4'd10,
    OP_ERASE      = 4'd11,
    OP_SAMPLE     = 4'd12,
    OP_RECON      = 4'd13,
    OP_REPORT     = 4'd14,
    OP_HELD_CPL   = 4'd15
  } sched_op_e;

  // What the output stage does with the descriptor it reads
  typedef enum logic [3:0] {
    OUT_NONE     = 4'd0,
    OUT_CHAN_RD  = 4'd1,
    OUT_CHAN_PG  = 4'd2,
    OUT_FORWARD  = 4'd3,
    OUT_RD_DONE  = 4'd4,
    OUT_PG_DONE  = 4'd5,
    OUT_ER_DONE  = 4'd6,
    OUT_RD_DRAIN = 4'd7,
    OUT_PG_DRAIN = 4'd8,
    OUT_REWRITE  = 4'd9,
    OUT_SPURIOUS = 4'd10,
    OUT_CHAN_ER  = 4'd11,
    OUT_ER_DRAIN = 4'd12,
    OUT_RECON    = 4'd13,
    OUT_HELD_CPL = 4'd14
  } out_kind_e;

  // Operation leaving the state stage for the output stage
  typedef struct packed {
    out_kind_e                 kind;
    logic [DieW-1:0]           die;
    logic [ChanIdxW-1:0]       chan;
    logic [WayW-1:0]           way;
    chan_status_e              status;
    logic [SectorsPerPage-1:0] uncorr_mask;
    logic [SectorW-1:0]        fwd_sector;
    logic [RdCtxW-1:0]         fwd_ctx;
    logic                      die_fail_evt;
    logic                      rewrite_full;
    logic [ReadPoolIdxW-1:0]   rd_idx;
    logic                      rd_late_free;
    logic                      recon_failed;
    logic                      report_owed;
    logic                      report_late;
  } out_info_t;

  // Output queues an operation may push
  typedef struct packed {
    logic host;
    logic addr;
    logic recon;
    logic prog;
    logic erase;
    logic refresh;
    logic chan;
  } out_use_t;

  // Operation passed from the issue stage to the state stage
  typedef struct packed {
    sched_op_e                 op;
    logic [DieIdxW-1:0]        die;
    logic [ChanIdxW-1:0]       chan;
    logic [WayW-1:0]           way;
    logic                      drain;
    logic [ReadPoolIdxW-1:0]   rd_idx;
    logic [ProgPoolIdxW-1:0]   pg_idx;
    chan_status_e              status;
    logic [SectorsPerPage-1:0] uncorr_mask;
    rd_req_t                   rd;
    prog_desc_t                prog;
    out_use_t                  use_out;
  } op_t;

  // Read that failed or could not be read, expanded per sector for reconstruction
  typedef struct packed {
    rd_src_e                   src;
    logic [RdCtxW-1:0]         ctx;
    logic [DieW-1:0]           die;
    logic [BlockW-1:0]         block;
    logic [PageW-1:0]          page;
    logic [SectorsPerPage-1:0] mask;
    handles_t                  handle;
    logic                      die_failed;
  } recon_rec_t;

  // Parity programs of a die wait outside its program queue, one in each record that holds
  // one, so that a program that is due can pass them
  localparam int unsigned RecordIdxW = (RecordsPerDie > 1) ? $clog2(RecordsPerDie) : 1;

  typedef struct packed {
    logic [RecordsPerDie-1:0] waiting;
    logic [RecordIdxW-1:0]    oldest;
    logic                     read_passed;
  } par_wait_t;

endpackage
