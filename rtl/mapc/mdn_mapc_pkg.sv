// Map cache internal definitions

package mdn_mapc_pkg;

  import mdn_pkg::*;

  // Cache geometry
  localparam int unsigned NumWays = 4;
  localparam int unsigned WayIdxW = 2;
  localparam int unsigned NumSets = CacheLines / NumWays;
  localparam int unsigned LineEntries = 8;
  localparam int unsigned EntryIdxW = 3;
  localparam int unsigned LineAddrW = LbaW - EntryIdxW;
  localparam int unsigned CacheTagW = LineAddrW - SetIdxW;
  localparam int unsigned LineW = LineEntries * EntryW;
  localparam int unsigned DataAddrW = SetIdxW + WayIdxW;
  localparam int unsigned L2pLineShift = 5;

  // Replay queue
  localparam int unsigned ReplayDepth = 32;
  localparam int unsigned ReplayIdxW = 5;
  localparam int unsigned ReplayCountW = 6;

  // Write-back buffer
  localparam int unsigned NumWb = 2;
  localparam int unsigned WbIdxW = 1;
  localparam int unsigned WbCountW = 2;
  localparam logic [AxiUidW-1:0] WriteId = '0;

  // Modifying requests between their grant and the tag stage: two in the arbiter's queue, two
  // in S1 and S2 and one for each slot of the replay queue
  localparam int unsigned GenCountW = 6;

  // Output queues
  localparam int unsigned RspDepth = 8;
  localparam int unsigned VcDepth = 8;
  localparam int unsigned ArDepth = 4;
  localparam int unsigned FillDepth = 2;

  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic [CacheTagW-1:0] tag;
  } tag_way_t;

  typedef tag_way_t [NumWays-1:0] tag_word_t;

  // Replay record in the register file, with op and entry index kept in flops
  typedef struct packed {
    map_src_e           src;
    logic [MapCtxW-1:0] ctx;
    l2p_entry_t         new_entry;
    l2p_entry_t         expect_entry;
  } replay_rec_t;

  // The generation is the one of the pass asks that was current when the request was granted
  typedef struct packed {
    map_op_e              op;
    logic [EntryIdxW-1:0] entry_idx;
    logic                 gen;
  } replay_key_t;

  typedef enum logic [1:0] {
    OPK_REQ    = 2'd0,
    OPK_REPLAY = 2'd1,
    OPK_FILL   = 2'd2,
    OPK_CLEAN  = 2'd3
  } op_kind_e;

  typedef enum logic [2:0] {
    MSHR_FREE    = 3'd0,
    MSHR_READ    = 3'd1,
    MSHR_WB_DATA = 3'd2,
    MSHR_FILLING = 3'd3,
    MSHR_REPLAY  = 3'd4
  } mshr_state_e;

  typedef enum logic [2:0] {
    WB_FREE    = 3'd0,
    WB_SEND    = 3'd1,
    WB_WRITING = 3'd2,
    WB_WAIT_B  = 3'd3,
    WB_DONE    = 3'd4
  } wb_state_e;

  // Line returned by DRAM, with the MSHR's set and the key of its first request
  typedef struct packed {
    logic [MshrIdxW-1:0] mshr;
    logic [SetIdxW-1:0]  set;
    replay_key_t         key;
    logic [LineW-1:0]    data;
    logic                error;
  } fill_t;

  // Pipeline token
  typedef struct packed {
    op_kind_e             kind;
    map_op_e              op;
    logic [LineAddrW-1:0] line;
    logic [EntryIdxW-1:0] entry_idx;
    logic [MshrIdxW-1:0]  mshr;
    logic                 last;
    logic                 error;
    logic                 fill_wb;
    logic [WbIdxW-1:0]    wb_idx;
    logic                 wb_reuse;
    logic                 wb_resv;
    logic                 keep_dirty;
    logic                 bounce;
    logic                 peek;
    logic                 in_pass;
    logic                 gen;
    logic                 late;
    logic [NumWays-1:0]   allowed;
    logic                 rsp;
    logic                 vc;
  } op_t;

  // What the tag stage decided
  typedef enum logic [2:0] {
    ACT_NONE    = 3'd0,
    ACT_HIT     = 3'd1,
    ACT_INSTALL = 3'd2,
    ACT_CLEAN   = 3'd3,
    ACT_RETRY   = 3'd4,
    ACT_PEEK    = 3'd5
  } act_e;

  // Copy offer of the map cache to the arbiter: the pass walks, the generation of pass asks
  // that a request granted now belongs to, a modifying request may be granted one write-back
  // entry, and the sets where a modifying request may need a copy
  typedef struct packed {
    logic               walking;
    logic               gen;
    logic               offer;
    logic [NumSets-1:0] sets;
  } map_copy_t;

  // Arbiter side: a modifying request was granted, the offer was taken, a request waits for
  // one, and the flags of the request at the head of the arbiter's queue: it holds an entry,
  // it was granted while the walk was on, and its generation
  typedef struct packed {
    logic grant;
    logic take;
    logic waiting;
    logic resv;
    logic in_pass;
    logic gen;
  } map_ask_t;

  // Parked miss waiting for a free MSHR
  typedef struct packed {
    logic [LineAddrW-1:0]  line;
    logic [ReplayIdxW-1:0] slot;
    logic [AxiAddrW-1:0]   addr;
  } park_t;

  // Each helper reads one field of a line address
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetIdxW-1:0] set_of(logic [LineAddrW-1:0] line);
    return line[SetIdxW-1:0];
  endfunction

  function automatic logic [CacheTagW-1:0] tag_of(logic [LineAddrW-1:0] line);
    return line[LineAddrW-1:SetIdxW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Ways held by lines that still replay
  function automatic logic [NumWays-1:0] locked_ways(
      logic [SetIdxW-1:0] set, mshr_state_e state[NumMshrs], logic [LineAddrW-1:0] line[NumMshrs],
      logic [WayIdxW-1:0] way[NumMshrs]);
    logic [NumWays-1:0] mask;
    mask = '0;
    for (int mshr = 0; mshr < NumMshrs; mshr++) begin
      if (state[mshr] == MSHR_REPLAY && line[mshr][SetIdxW-1:0] == set) begin
        mask[way[mshr]] = 1'b1;
      end
    end
    return mask;
  endfunction

endpackage
