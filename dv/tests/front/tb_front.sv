// Front end unit test


module tb;
  import mdn_pkg::*;

  localparam int Capacity = 96;
  localparam int LbaSpan = 96;
  localparam int PadIdle = 300;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned GcHandleBase = 32'h000F_0000;
  localparam real ReadRateTarget = 8.0;
  localparam int UnitCounters = 32;
  localparam int StampSpan = 1024;
  // Writes in the write queue, and single-unit writes taken while the allocator takes no
  // units: the writes of the write queue and four units between the queue and the allocator
  localparam int WrQueueCommands = 10;
  localparam int WrQueueRule = WrQueueCommands + 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;
  string test_name = "all";

  always #5 clk = !clk;

  // Percent knobs
  int cmd_gap_pct = 20;
  int cpl_ready_pct = 80;
  int map_ready_pct = 80;
  int wr_ready_pct = 80;
  int rd_ready_pct = 80;
  int wd_ready_unused = 0;
  int err_ready_pct = 100;
  int map_err_pct = 3;
  int map_lat_min = 2;
  int map_lat_max = 20;
  int rd_lat_min = 4;
  int rd_lat_max = 60;
  int retire_lat_max = 12;
  int done_lat_max = 60;
  bit map_block_trims = 1'b0;
  bit alloc_block = 1'b0;
  // Host writes wait for space, and writes and flushes taken now are rejected
  bit no_space = 1'b0;
  bit alloc_no_idle = 1'b0;
  bit alloc_no_retire = 1'b0;
  bit alloc_hold_done = 1'b0;
  bit random_cmds = 1'b0;
  int tag_pool = 64;
  int min_count = 1;
  int max_count = 12;
  int single_pct = 65;
  bit reads_only = 1'b0;
  int slow_read_pct = 0;
  int slow_read_lat = 3000;

  // Map cache model in which every lookup misses and holds one of a few miss entries.
  // The times are those of the map cache with a 120-cycle DRAM, 133 cycles from request to answer.
  int map_miss_entries = 0;
  int map_miss_before = 4;
  int map_miss_hold = 124;
  int map_miss_after = 5;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic host_cmd_valid;
  logic host_cmd_ready;
  host_cmd_t host_cmd;
  logic host_cpl_valid;
  logic host_cpl_ready;
  host_cpl_t host_cpl;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  logic map_rsp_ready;
  map_rsp_t map_rsp;
  logic wr_unit_valid;
  logic wr_unit_ready;
  wr_unit_t wr_unit;
  logic pad_req;
  logic win_retire_valid;
  logic [WinIdxW-1:0] win_retire_idx;
  logic wr_done_valid;
  logic wr_done_ready;
  wr_done_t wr_done;
  logic rd_req_valid;
  logic rd_req_ready;
  rd_req_t rd_req;
  logic rd_cpl_valid;
  logic rd_cpl_ready;
  rd_cpl_t rd_cpl;
  logic recon_cpl_valid;
  logic recon_cpl_ready;
  rd_cpl_t recon_cpl;
  logic [StampW-1:0] stamp_next;
  logic [StampW-1:0] stamp_oldest;
  logic idle;
  logic err_valid;
  logic err_ready;
  err_entry_t err;

  mdn_front dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .no_space_i        (no_space),
      .host_cmd_valid_i  (host_cmd_valid),
      .host_cmd_ready_o  (host_cmd_ready),
      .host_cmd_i        (host_cmd),
      .host_cpl_valid_o  (host_cpl_valid),
      .host_cpl_ready_i  (host_cpl_ready),
      .host_cpl_o        (host_cpl),
      .map_req_valid_o   (map_req_valid),
      .map_req_ready_i   (map_req_ready),
      .map_req_o         (map_req),
      .map_rsp_valid_i   (map_rsp_valid),
      .map_rsp_ready_o   (map_rsp_ready),
      .map_rsp_i         (map_rsp),
      .wr_unit_valid_o   (wr_unit_valid),
      .wr_unit_ready_i   (wr_unit_ready),
      .wr_unit_o         (wr_unit),
      .pad_req_o         (pad_req),
      .win_retire_valid_i(win_retire_valid),
      .win_retire_idx_i  (win_retire_idx),
      .wr_done_valid_i   (wr_done_valid),
      .wr_done_ready_o   (wr_done_ready),
      .wr_done_i         (wr_done),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_cpl_valid_i    (rd_cpl_valid),
      .rd_cpl_ready_o    (rd_cpl_ready),
      .rd_cpl_i          (rd_cpl),
      .recon_cpl_valid_i (recon_cpl_valid),
      .recon_cpl_ready_o (recon_cpl_ready),
      .recon_cpl_i       (recon_cpl),
      .stamp_next_o      (stamp_next),
      .stamp_oldest_o    (stamp_oldest),
      .idle_o            (idle),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int rnd(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic bit pct(int p);
    return int'($urandom_range(99, 0)) < p;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
    if (errors >= 200) begin
      $display("TEST FAILED (stopped after %0d errors)", errors);
      $finish;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model: LBA versions and the L2P table
  // ---------------------------------------------------------------------------

  typedef enum int {
    VK_UNMAPPED,
    VK_MAPPED,
    VK_LOST,
    VK_WRITE,
    VK_TRIM
  } vkind_e;

  typedef struct {
    vkind_e kind;
    int     handle;
  } ver_t;

  ver_t hist[int][$];
  int l2p_ver[int];
  int unsigned l2p_val[int];
  int addr_lba[int unsigned];
  int addr_ver[int unsigned];
  int unsigned next_addr = 32'h0100_0000;

  function automatic int unsigned new_addr(int lba, int ver);
    int unsigned a;
    // die, block, page and sector all vary; never all ones
    a = next_addr;
    next_addr = next_addr + 32'h0000_1235;
    addr_lba[a] = lba;
    addr_ver[a] = ver;
    return a;
  endfunction

  // Rebuild the history from what the map holds
  task automatic init_versions(bit fresh);
    for (int l = 0; l < LbaSpan; l++) begin
      ver_t v;
      int unsigned val;
      if (fresh) begin
        int r;
        r = rnd(0, 9);
        if (r < 5) val = L2pUnmapped;
        else if (r < 9) val = 32'h0;
        else val = L2pLost;
        l2p_val[l] = val;
      end
      val = l2p_val[l];
      hist[l].delete();
      if (val == L2pUnmapped) begin
        v.kind = VK_UNMAPPED;
      end else if (val == L2pLost) begin
        v.kind = VK_LOST;
      end else begin
        v.kind = VK_MAPPED;
        l2p_val[l] = new_addr(l, 0);
      end
      v.handle = 0;
      hist[l].push_back(v);
      l2p_ver[l] = 0;
    end
  endtask

  // Apply one update of an LBA; updates must arrive in version order
  task automatic apply_update(int lba, int ver, int unsigned val, string who);
    if (ver != l2p_ver[lba] + 1) begin
      fail($sformatf("%s of lba %0d applies version %0d after %0d", who, lba, ver, l2p_ver[lba]));
    end
    l2p_ver[lba] = ver;
    l2p_val[lba] = val;
  endtask

  // ---------------------------------------------------------------------------
  // Commands in flight
  // ---------------------------------------------------------------------------

  class cmd_c;
    host_op_e op;
    int tag;
    int lba;
    int count;
    int handle;
    longint accept_cycle;
    int snap[];
    int uver[];
    bit unit_done[];
    int units_done;
    bit uncorr;
    bit looked[];
    int unsigned lookup_entry[];
    int lookup_ver[];
    bit lookup_err[];
    bit req_seen[];
    bit answered[];
    unit_loc_e answer_loc[];
    int answer_handle[];
    int wd_units;
    longint last_wd_cycle;
    bit flush_done;
    int trims_accepted;
    int units_sent;
    function new(int n);
      snap = new[n];
      uver = new[n];
      unit_done = new[n];
      looked = new[n];
      lookup_entry = new[n];
      lookup_ver = new[n];
      lookup_err = new[n];
      req_seen = new[n];
      answered = new[n];
      answer_loc = new[n];
      answer_handle = new[n];
    endfunction
  endclass

  cmd_c inflight[int];
  wr_done_t wd_out;
  bit wd_out_valid = 1'b0;
  int err_expect[int];
  longint hold_until[int];
  int err_log_expect[$];
  longint taken_at[int];
  longint done_at[int];
  int next_handle = 32'h0000_0100;
  int cmds_done = 0;
  int units_done_total = 0;
  int pad_req_cycles = 0;
  int window_full_cycles = 0;
  int slots_full_cycles = 0;
  int span_full_cycles = 0;
  int cpl_stall_cycles = 0;
  int log_drops = 0;
  bit log_stalled = 1'b0;
  bit [2:0] pad_cause_hist = '0;
  int trims_waited = 0;
  longint last_accept_cycle = 0;
  longint first_accept_cycle = 0;
  int accepted_count = 0;
  int lookups_seen = 0;
  longint first_lookup_cycle = 0;
  longint last_lookup_cycle = 0;
  int wr_units_seen = 0;
  longint first_wr_unit_cycle = 0;
  longint last_wr_unit_cycle = 0;

  function automatic int log_key(int code, int tag, int unit);
    return (code << 24) | (tag << 16) | (unit & 32'hFFFF);
  endfunction

  // ---------------------------------------------------------------------------
  // Host command generation
  // ---------------------------------------------------------------------------

  host_cmd_t gen_q[$];
  bit cmd_presenting = 1'b0;

  function automatic bit tag_free(int t);
    return !inflight.exists(t) && !err_expect.exists(t) &&
        !(hold_until.exists(t) && hold_until[t] > cyc);
  endfunction

  function automatic bit gen_tag(output int t);
    for (int tries = 0; tries < 16; tries++) begin
      t = rnd(0, tag_pool - 1);
      if (tag_free(t)) return 1'b1;
    end
    for (int i = 0; i < tag_pool; i++) begin
      if (tag_free(i)) begin
        t = i;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic host_cmd_t make_cmd(host_op_e op, int tag, int lba, int count);
    host_cmd_t c;
    c = '0;
    c.op = op;
    c.tag = TagW'(tag);
    c.lba = LbaW'(lba);
    c.count = CountW'(count);
    c.handle = HandleW'(next_handle);
    next_handle = next_handle + count + 1;
    return c;
  endfunction

  // Pick a random command, some of them broken on purpose
  function automatic bit random_cmd(output host_cmd_t c);
    int t;
    int r;
    int count;
    int lba;
    host_op_e op;
    r = rnd(0, 99);
    if (r < 3) begin
      // Busy tag: reuse the tag of a write still waiting for its pages
      foreach (inflight[k]) begin
        if (inflight[k].op == HOST_WRITE && inflight[k].wd_units == 0 &&
            !(wd_out_valid && wd_out.kind == WD_UNITS && (int'(wd_out.tag[0]) == k ||
              int'(wd_out.tag[1]) == k || int'(wd_out.tag[2]) == k || int'(wd_out.tag[3]) == k)) &&
            !err_expect.exists(
                k
            )) begin
          c = make_cmd(HOST_READ, k, rnd(0, LbaSpan - 1), 1);
          hold_until[k] = cyc + 1000000;
          return 1'b1;
        end
      end
    end
    if (!gen_tag(t)) return 1'b0;
    count = pct(single_pct) ? min_count : rnd(min_count, max_count);
    lba   = rnd(0, LbaSpan - count);
    if (reads_only) r = 0;
    if (r < 45) op = HOST_READ;
    else if (r < 75) op = HOST_WRITE;
    else if (r < 87) op = HOST_TRIM;
    else if (r < 91) op = HOST_FLUSH;
    else if (r < 93) begin
      c = make_cmd(HOST_READ, t, lba, 1);
      c.op = host_op_e'(3'(rnd(4, 7)));
      return 1'b1;
    end else if (r < 95) begin
      c = make_cmd(host_op_e'(3'(rnd(0, 2))), t, lba, 0);
      return 1'b1;
    end else if (r < 97) begin
      c = make_cmd(host_op_e'(3'(rnd(0, 2))), t, Capacity - rnd(0, 3), rnd(4, 8));
      return 1'b1;
    end else begin
      op = HOST_READ;
    end
    c = make_cmd(op, t, lba, count);
    return 1'b1;
  endfunction

  // Reference verdict of a command at acceptance
  function automatic host_status_e verdict(host_cmd_t c);
    bit has_units;
    has_units = (c.op == HOST_READ) || (c.op == HOST_WRITE) || (c.op == HOST_TRIM);
    if (3'(c.op) > 3'd3) return HST_BAD_OP;
    if (inflight.exists(int'(c.tag))) return HST_TAG_BUSY;
    if (has_units && c.count == 0) return HST_ZERO_COUNT;
    if (has_units && (longint'(c.lba) + longint'(c.count) > longint'(Capacity))) return HST_RANGE;
    return HST_OK;
  endfunction

  // Expected order of units at the allocator
  typedef struct {
    bit flush;
    int lba;
    int handle;
    int tag;
  } wr_expect_t;
  wr_expect_t wr_expect[$];

  task automatic on_accept(host_cmd_t c);
    host_status_e st;
    int tag;
    cmd_c cmd;
    tag = int'(c.tag);
    st  = verdict(c);
    if (st == HST_OK && no_space && (c.op == HOST_WRITE || c.op == HOST_FLUSH)) begin
      st = HST_NO_SPACE;
    end
    accepted_count++;
    if (accepted_count == 1) first_accept_cycle = cyc;
    last_accept_cycle = cyc;
    if (hold_until.exists(tag)) hold_until[tag] = cyc + 8;
    if (st != HST_OK) begin
      err_code_e code;
      err_expect[tag] = int'(st);
      case (st)
        HST_RANGE: code = ERR_HOST_RANGE;
        HST_ZERO_COUNT: code = ERR_HOST_COUNT;
        HST_TAG_BUSY: code = ERR_HOST_TAG;
        HST_NO_SPACE: code = ERR_HOST_NO_SPACE;
        default: code = ERR_HOST_OP;
      endcase
      err_log_expect.push_back(log_key(int'(code), tag, 0));
      return;
    end
    cmd = new((c.op == HOST_FLUSH) ? 1 : int'(c.count));
    cmd.op = c.op;
    cmd.tag = tag;
    cmd.lba = int'(c.lba);
    cmd.count = (c.op == HOST_FLUSH) ? 0 : int'(c.count);
    cmd.handle = int'(c.handle);
    cmd.accept_cycle = cyc;
    taken_at[tag] = cyc;
    done_at.delete(tag);
    for (int u = 0; u < cmd.count; u++) begin
      int   l;
      ver_t v;
      l = cmd.lba + u;
      if (c.op == HOST_READ) begin
        cmd.snap[u] = hist[l].size() - 1;
      end else begin
        v.kind   = (c.op == HOST_WRITE) ? VK_WRITE : VK_TRIM;
        v.handle = cmd.handle + u;
        hist[l].push_back(v);
        cmd.uver[u] = hist[l].size() - 1;
      end
      if (c.op == HOST_WRITE) begin
        wr_expect.push_back('{flush: 1'b0, lba: l, handle: cmd.handle + u, tag: tag});
      end
    end
    if (c.op == HOST_FLUSH) begin
      wr_expect.push_back('{flush: 1'b1, lba: 0, handle: 0, tag: tag});
    end
    inflight[tag] = cmd;
  endtask

  // ---------------------------------------------------------------------------
  // Map cache model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint   due;
    map_rsp_t rsp;
  } map_wait_t;
  map_wait_t map_wait[$];
  longint miss_free_at[$];

  // Give a lookup the miss entry that frees first and answer after it
  function automatic longint miss_due();
    int pick;
    longint start;
    while (miss_free_at.size() < map_miss_entries) miss_free_at.push_back(0);
    pick = 0;
    for (int i = 1; i < map_miss_entries; i++) begin
      if (miss_free_at[i] < miss_free_at[pick]) pick = i;
    end
    start = cyc + longint'(map_miss_before);
    if (miss_free_at[pick] > start) start = miss_free_at[pick];
    miss_free_at[pick] = start + longint'(map_miss_hold);
    return start + longint'(map_miss_hold + map_miss_after);
  endfunction

  task automatic on_map_req(map_req_t r);
    int tag;
    int unit;
    cmd_c cmd;
    map_wait_t p;
    p.due = cyc + longint'(rnd(map_lat_min, map_lat_max));
    if (map_miss_entries != 0 && r.op == MAP_LOOKUP) p.due = miss_due();
    p.rsp = '0;
    p.rsp.src = MSRC_FRONT;
    p.rsp.ctx = r.ctx;
    p.rsp.op = r.op;
    tag = int'(r.ctx[23:16]);
    if (r.src != MSRC_FRONT) fail("map request source is not the front end");
    if (!inflight.exists(tag)) begin
      fail($sformatf("map request for tag %0d not in flight", tag));
      return;
    end
    cmd = inflight[tag];
    if (r.op == MAP_LOOKUP) begin
      unit = int'(r.ctx[15:0]);
      if (cmd.op != HOST_READ || unit >= cmd.count) begin
        fail($sformatf("lookup ctx %h does not name a read unit", r.ctx));
        return;
      end
      if (int'(r.lba) != cmd.lba + unit)
        fail($sformatf("lookup lba %0d, want %0d", r.lba, cmd.lba + unit));
      if (cmd.looked[unit]) fail($sformatf("second lookup of tag %0d unit %0d", tag, unit));
      cmd.looked[unit] = 1'b1;
      cmd.lookup_entry[unit] = l2p_val[int'(r.lba)];
      cmd.lookup_ver[unit] = l2p_ver[int'(r.lba)];
      cmd.lookup_err[unit] = pct(map_err_pct);
      p.rsp.old_entry = cmd.lookup_entry[unit];
      p.rsp.error = cmd.lookup_err[unit];
      if (cmd.lookup_err[unit]) begin
        p.rsp.old_entry = '0;
        err_log_expect.push_back(log_key(int'(ERR_AXI), tag, unit));
      end
    end else if (r.op == MAP_UPDATE) begin
      int l;
      if (cmd.op != HOST_TRIM) begin
        fail($sformatf("update for tag %0d which is not a trim", tag));
        return;
      end
      l = int'(r.lba);
      unit = l - cmd.lba;
      if (unit < 0 || unit >= cmd.count) begin
        fail($sformatf("trim update lba %0d outside its command", l));
        return;
      end
      if (r.new_entry != L2pUnmapped) fail("trim update does not write unmapped");
      p.rsp.old_entry = l2p_val[l];
      p.rsp.applied   = 1'b1;
      apply_update(l, cmd.uver[unit], L2pUnmapped, "trim");
      cmd.trims_accepted++;
    end else begin
      fail("front end sent a conditional update");
    end
    map_wait.push_back(p);
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler and reconstruction models
  // ---------------------------------------------------------------------------

  typedef struct {
    longint due;
    bit recon;
    rd_cpl_t cpl;
  } rd_wait_t;
  rd_wait_t rd_wait[$];
  rd_wait_t recon_wait[$];

  task automatic on_rd_req(rd_req_t r);
    int tag;
    int unit;
    cmd_c cmd;
    int unsigned entry;
    int sector;
    rd_wait_t p;
    int choice;
    tag  = int'(r.ctx[23:16]);
    unit = int'(r.ctx[15:0]);
    if (!inflight.exists(tag)) begin
      fail($sformatf("read request for tag %0d not in flight", tag));
      return;
    end
    cmd = inflight[tag];
    if (cmd.op != HOST_READ || unit >= cmd.count || !cmd.looked[unit]) begin
      fail($sformatf("read request ctx %h without a lookup", r.ctx));
      return;
    end
    if (cmd.req_seen[unit]) fail($sformatf("second read request for tag %0d unit %0d", tag, unit));
    cmd.req_seen[unit] = 1'b1;
    if (cmd.lookup_err[unit] || cmd.lookup_entry[unit] == L2pUnmapped || cmd.lookup_entry[unit] == L2pLost) begin
      fail($sformatf("read request for tag %0d unit %0d whose lookup found no page", tag, unit));
    end
    entry  = cmd.lookup_entry[unit];
    sector = entry & 3;
    if (r.src != RSRC_HOST) fail("read request source is not host");
    if ({r.addr.die, r.addr.block, r.addr.page} != entry[31:2]) begin
      fail($sformatf("read address %h for entry %h", r.addr, entry));
    end
    if (r.sector_mask != 4'(1 << sector))
      fail($sformatf("sector mask %b for sector %0d", r.sector_mask, sector));
    if (int'(r.handle[sector]) != ((cmd.handle + unit) & 32'hFFFFF)) begin
      fail($sformatf("read handle %h, want %h", r.handle[sector], cmd.handle + unit));
    end
    p.due = cyc +
        (pct(slow_read_pct) ? longint'(slow_read_lat) : longint'(rnd(rd_lat_min, rd_lat_max)));
    p.recon = 1'b0;
    p.cpl = '0;
    p.cpl.src = RSRC_HOST;
    p.cpl.ctx = r.ctx;
    choice = rnd(0, 99);
    if (choice < 55) begin
      p.cpl.status = RD_OK;
      cmd.answer_loc[unit] = LOC_OWN;
      cmd.answer_handle[unit] = (cmd.handle + unit) & 32'hFFFFF;
    end else if (choice < 75 && addr_lba.exists(entry) && addr_ver[entry] > 0) begin
      p.cpl.status = RD_FORWARD;
      p.cpl.fwd_handle = HandleW'(hist[addr_lba[entry]][addr_ver[entry]].handle);
      cmd.answer_loc[unit] = LOC_WRITE;
      cmd.answer_handle[unit] = int'(p.cpl.fwd_handle);
    end else if (choice < 85) begin
      p.cpl.status = RD_FORWARD;
      p.cpl.fwd_gc = 1'b1;
      p.cpl.fwd_handle = HandleW'(GcHandleBase + rnd(0, 4095));
      cmd.answer_loc[unit] = LOC_GC;
      cmd.answer_handle[unit] = int'(p.cpl.fwd_handle);
    end else begin
      // Goes to reconstruction, which answers on its own port
      p.recon = 1'b1;
      p.due   = p.due + longint'(rnd(5, 80));
      if (pct(50)) begin
        p.cpl.status = RD_OK;
        cmd.answer_loc[unit] = LOC_OWN;
        cmd.answer_handle[unit] = (cmd.handle + unit) & 32'hFFFFF;
      end else begin
        p.cpl.status = RD_UNCORR;
        p.cpl.uncorr_mask = 4'(1 << sector);
        cmd.answer_loc[unit] = LOC_UNCORR;
        cmd.answer_handle[unit] = 0;
      end
    end
    cmd.answered[unit] = 1'b1;
    if (p.recon) recon_wait.push_back(p);
    else rd_wait.push_back(p);
  endtask

  // ---------------------------------------------------------------------------
  // Allocator model
  // ---------------------------------------------------------------------------

  typedef struct {
    int lba;
    int handle;
    int tag;
    int win;
    int ver;
  } alloc_unit_t;

  typedef struct {
    alloc_unit_t members[$];
    longint done_due;
    int retired;
    bit flush;
    int flush_tag;
    int seq;
  } page_t;

  alloc_unit_t open_units[$];
  longint open_last = 0;
  page_t pages[$];
  alloc_unit_t retire_q[$];
  longint retire_due[$];
  int page_seq = 0;
  int wins_live[int];

  // Close the open units as pages of at most four
  task automatic close_page();
    longint due;
    due = cyc;
    while (open_units.size() != 0) begin
      page_t page;
      page.flush = 1'b0;
      page.retired = 0;
      page.seq = page_seq++;
      page.members.delete();
      while (open_units.size() != 0 && page.members.size() < SectorsPerPage) begin
        alloc_unit_t u;
        u   = open_units.pop_front();
        due = due + longint'(rnd(1, retire_lat_max));
        retire_q.push_back(u);
        retire_due.push_back(due);
        page.members.push_back(u);
      end
      page.done_due = due + longint'(rnd(2, done_lat_max));
      pages.push_back(page);
    end
  endtask

  task automatic on_wr_unit(wr_unit_t w);
    wr_expect_t e;
    if (wr_expect.size() == 0) begin
      fail("unexpected unit at the allocator");
      return;
    end
    e = wr_expect.pop_front();
    if (w.kind == WU_FLUSH) begin
      page_t page;
      if (!e.flush || int'(w.tag) != e.tag)
        fail($sformatf("flush marker tag %0d out of order", w.tag));
      close_page();
      page.flush = 1'b1;
      page.flush_tag = int'(w.tag);
      page.retired = 0;
      page.seq = page_seq++;
      page.done_due = cyc + longint'(rnd(5, done_lat_max));
      pages.push_back(page);
    end else begin
      alloc_unit_t u;
      cmd_c cmd;
      int t;
      if (e.flush || int'(w.lba) != e.lba || int'(w.handle) != e.handle || int'(w.tag) != e.tag)
      begin
        fail($sformatf(
             "write unit lba %0d handle %h tag %0d, want lba %0d handle %h tag %0d",
             w.lba,
             w.handle,
             w.tag,
             e.lba,
             e.handle,
             e.tag
             ));
        return;
      end
      if (!inflight.exists(e.tag)) begin
        fail($sformatf("write unit of tag %0d after its command completed", e.tag));
        return;
      end
      cmd = inflight[e.tag];
      u.lba = e.lba;
      u.handle = e.handle;
      u.tag = e.tag;
      u.win = int'(w.win);
      u.ver = cmd.uver[e.lba-cmd.lba];
      if (wins_live.exists(u.win)) fail($sformatf("window index %0d given twice", u.win));
      wins_live[u.win] = 1;
      // A write must not pass an older trim of its LBA
      t = -1;
      for (int v = u.ver - 1; v > 0; v--) begin
        if (hist[u.lba][v].kind == VK_TRIM) begin
          t = v;
          break;
        end
      end
      if (t > l2p_ver[u.lba]) fail($sformatf("write of lba %0d passed an older trim", u.lba));
      cmd.units_sent++;
      open_units.push_back(u);
      open_last = cyc;
      if (open_units.size() == 4 && !alloc_no_retire) close_page();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle driving and checking
  // ---------------------------------------------------------------------------

  map_wait_t map_out;
  bit map_out_valid = 1'b0;
  rd_wait_t rd_out;
  bit rd_out_valid = 1'b0;
  rd_wait_t recon_out;
  bit recon_out_valid = 1'b0;
  int wd_page_idx;
  page_t wd_page;
  bit busy_prev = 1'b0;
  logic [StampW-1:0] oldest_prev;
  bit in_reset = 1'b1;

  // A trim unit whose next older version of its LBA is a write still in the window
  function automatic bit pad_cause();
    foreach (inflight[k]) begin
      if (inflight[k].op == HOST_TRIM) begin
        for (int u = 0; u < inflight[k].count; u++) begin
          int l;
          int v;
          l = inflight[k].lba + u;
          v = inflight[k].uver[u];
          if (l2p_ver[l] < v - 1 && hist[l][v-1].kind == VK_WRITE) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Reads and trims of more than one unit whose units are not all done
  function automatic int counters_held();
    int n;
    n = 0;
    foreach (inflight[k]) begin
      cmd_c c;
      c = inflight[k];
      if (c.op == HOST_FLUSH || c.count < 2) continue;
      if (c.op == HOST_READ && c.units_done < c.count) n++;
      if (c.op == HOST_TRIM && c.trims_accepted < c.count) n++;
    end
    return n;
  endfunction

  function automatic bit model_busy();
    return inflight.size() != 0 || err_expect.size() != 0;
  endfunction

  // Drop everything in flight, as a reset does
  task automatic reset_models();
    inflight.delete();
    err_expect.delete();
    hold_until.delete();
    err_log_expect.delete();
    gen_q.delete();
    wr_expect.delete();
    map_wait.delete();
    rd_wait.delete();
    recon_wait.delete();
    miss_free_at.delete();
    open_units.delete();
    pages.delete();
    retire_q.delete();
    retire_due.delete();
    wins_live.delete();
    map_out_valid = 1'b0;
    rd_out_valid = 1'b0;
    recon_out_valid = 1'b0;
    wd_out_valid = 1'b0;
    cmd_presenting = 1'b0;
    busy_prev = 1'b0;
    oldest_prev = '0;
    log_stalled = 1'b0;
    init_versions(1'b0);
  endtask

  // Outputs of the models toward the DUT, set after the falling edge
  task automatic drive();
    // Host commands
    if (!cmd_presenting && gen_q.size() == 0 && random_cmds) begin
      host_cmd_t c;
      if (random_cmd(c)) gen_q.push_back(c);
    end
    if (!cmd_presenting && gen_q.size() != 0 && !pct(cmd_gap_pct)) begin
      cmd_presenting = 1'b1;
      host_cmd = gen_q[0];
      if (hold_until.exists(int'(host_cmd.tag)) && hold_until[int'(host_cmd.tag)] > cyc) begin
        hold_until[int'(host_cmd.tag)] = cyc + 1000000;
      end
    end
    host_cmd_valid = cmd_presenting;
    host_cpl_ready = pct(cpl_ready_pct);
    err_ready = pct(err_ready_pct);

    // Map cache
    map_req_ready = pct(map_ready_pct) && !(map_block_trims && map_req.op == MAP_UPDATE);
    map_rsp_valid = 1'b0;
    if (map_wait.size() != 0) begin
      int pick;
      pick = -1;
      foreach (map_wait[i]) begin
        if (map_wait[i].due <= cyc) begin
          pick = i;
          break;
        end
      end
      if (pick >= 0) begin
        map_rsp_valid = 1'b1;
        map_rsp = map_wait[pick].rsp;
        map_wait.delete(pick);
      end
    end

    // Scheduler and reconstruction answers, in any order
    if (!rd_out_valid) begin
      foreach (rd_wait[i]) begin
        if (rd_wait[i].due <= cyc && pct(50)) begin
          rd_out = rd_wait[i];
          rd_out_valid = 1'b1;
          rd_wait.delete(i);
          break;
        end
      end
    end
    rd_cpl_valid = rd_out_valid;
    rd_cpl = rd_out.cpl;
    if (!recon_out_valid) begin
      foreach (recon_wait[i]) begin
        if (recon_wait[i].due <= cyc && pct(50)) begin
          recon_out = recon_wait[i];
          recon_out_valid = 1'b1;
          recon_wait.delete(i);
          break;
        end
      end
    end
    recon_cpl_valid = recon_out_valid;
    recon_cpl = recon_out.cpl;
    rd_req_ready = pct(rd_ready_pct);

    // Allocator: accept, pad, retire, report
    wr_unit_ready = !alloc_block && pct(wr_ready_pct);
    if (open_units.size() != 0 && !alloc_block && !alloc_no_retire &&
        (pad_req || (!alloc_no_idle && cyc - open_last > longint'(PadIdle)))) begin
      close_page();
    end
    win_retire_valid = 1'b0;
    if (retire_q.size() != 0 && retire_due[0] <= cyc && !alloc_block && !alloc_no_retire) begin
      alloc_unit_t u;
      u = retire_q.pop_front();
      void'(retire_due.pop_front());
      win_retire_valid = 1'b1;
      win_retire_idx   = WinIdxW'(u.win);
      wins_live.delete(u.win);
      apply_update(u.lba, u.ver, new_addr(u.lba, u.ver), "write");
      foreach (pages[i]) begin
        foreach (pages[i].members[j]) begin
          if (pages[i].members[j].handle == u.handle && pages[i].members[j].tag == u.tag) begin
            pages[i].retired++;
          end
        end
      end
    end
    if (!wd_out_valid) begin
      foreach (pages[i]) begin
        bit ok;
        ok = pages[i].done_due <= cyc && pct(40) && !alloc_hold_done;
        if (pages[i].flush) begin
          // A flush reports after every earlier page
          for (int j = 0; j < i; j++) ok = 1'b0;
        end else begin
          if (pages[i].retired != pages[i].members.size()) ok = 1'b0;
          foreach (pages[i].members[j]) begin
            if (hold_until.exists(
                    pages[i].members[j].tag
                ) && hold_until[pages[i].members[j].tag] > cyc)
              ok = 1'b0;
          end
        end
        if (ok) begin
          wd_out = '0;
          if (pages[i].flush) begin
            wd_out.kind   = WD_FLUSH;
            wd_out.mask   = 4'b0001;
            wd_out.tag[0] = TagW'(pages[i].flush_tag);
          end else begin
            wd_out.kind = WD_UNITS;
            foreach (pages[i].members[j]) begin
              wd_out.mask[j] = 1'b1;
              wd_out.tag[j]  = TagW'(pages[i].members[j].tag);
            end
          end
          wd_page = pages[i];
          pages.delete(i);
          wd_out_valid = 1'b1;
          break;
        end
      end
    end
    wr_done_valid = wd_out_valid;
    wr_done = wd_out;
  endtask

  // Check one completion against the model
  task automatic on_cpl(host_cpl_t c);
    int   tag;
    cmd_c cmd;
    tag = int'(c.tag);
    if (c.kind == CPL_UNIT) begin
      int u;
      int l;
      unit_loc_e want_loc;
      bit want_known;
      int want_handle;
      if (!inflight.exists(tag) || inflight[tag].op != HOST_READ) begin
        fail($sformatf("unit completion for tag %0d with no read in flight", tag));
        return;
      end
      cmd = inflight[tag];
      u   = int'(c.unit);
      if (u >= cmd.count || cmd.unit_done[u]) begin
        fail($sformatf("unit completion tag %0d unit %0d repeated or out of range", tag, u));
        return;
      end
      l = cmd.lba + u;
      want_handle = 0;
      want_known = 1'b1;
      want_loc = LOC_UNCORR;
      if (!cmd.looked[u]) begin
        // Answered from the window: the newest version must be a write or trim
        ver_t v;
        v = hist[l][cmd.snap[u]];
        if (v.kind == VK_WRITE) begin
          want_loc = LOC_WRITE;
          want_handle = v.handle & 32'hFFFFF;
        end else if (v.kind == VK_TRIM) begin
          want_loc = LOC_UNMAPPED;
        end else begin
          fail($sformatf(
               "tag %0d unit %0d completed without a lookup, newest version %s",
               tag,
               u,
               v.kind.name()
               ));
          want_known = 1'b0;
        end
      end else begin
        if (cmd.lookup_ver[u] < cmd.snap[u]) begin
          fail($sformatf(
               "tag %0d unit %0d lookup saw version %0d older than %0d",
               tag,
               u,
               cmd.lookup_ver[u],
               cmd.snap[u]
               ));
        end
        // A trim accepted after the read must not reach the map cache before its lookup
        for (int v = cmd.snap[u] + 1; v <= cmd.lookup_ver[u]; v++) begin
          if (hist[l][v].kind == VK_TRIM) begin
            fail($sformatf(
                 "tag %0d unit %0d lookup saw trim version %0d accepted after it", tag, u, v));
          end
        end
        if (cmd.lookup_err[u] || cmd.lookup_entry[u] == L2pLost) begin
          want_loc = LOC_UNCORR;
        end else if (cmd.lookup_entry[u] == L2pUnmapped) begin
          want_loc = LOC_UNMAPPED;
        end else if (!cmd.answered[u]) begin
          fail($sformatf("tag %0d unit %0d completed before its read", tag, u));
          want_known = 1'b0;
        end else begin
          want_loc = cmd.answer_loc[u];
          want_handle = cmd.answer_handle[u];
        end
      end
      if (want_known && c.loc != want_loc) begin
        fail($sformatf("tag %0d unit %0d loc %0d, want %0d", tag, u, c.loc, want_loc));
      end else if ((want_loc == LOC_OWN || want_loc == LOC_WRITE || want_loc == LOC_GC) &&
                   int'(c.handle) != want_handle) begin
        fail($sformatf("tag %0d unit %0d handle %h, want %h", tag, u, c.handle, want_handle));
      end
      if (c.loc == LOC_UNCORR) cmd.uncorr = 1'b1;
      cmd.unit_done[u] = 1'b1;
      cmd.units_done++;
      units_done_total++;
      return;
    end

    // Command completions
    if (err_expect.exists(tag) && (!inflight.exists(tag) || c.status != HST_OK)) begin
      if (int'(c.status) != err_expect[tag]) begin
        fail($sformatf("tag %0d rejected with %0d, want %0d", tag, c.status, err_expect[tag]));
      end
      err_expect.delete(tag);
      cmds_done++;
      return;
    end
    if (!inflight.exists(tag)) begin
      fail($sformatf("command completion for tag %0d not in flight", tag));
      return;
    end
    cmd = inflight[tag];
    case (cmd.op)
      HOST_READ: begin
        if (cmd.units_done != cmd.count) begin
          fail($sformatf(
               "read tag %0d completed after %0d of %0d units", tag, cmd.units_done, cmd.count));
        end
        if (c.status != (cmd.uncorr ? HST_UNCORRECTABLE : HST_OK)) begin
          fail($sformatf("read tag %0d status %0d", tag, c.status));
        end
      end
      HOST_WRITE: begin
        if (cmd.wd_units != cmd.count) begin
          fail($sformatf(
               "write tag %0d completed with %0d of %0d units on NAND", tag, cmd.wd_units, cmd.count
               ));
        end
        // Fence: reads accepted before the last unit was reported are done
        foreach (inflight[k]) begin
          if (inflight[k].op == HOST_READ && inflight[k].accept_cycle < cmd.last_wd_cycle) begin
            fail($sformatf("write tag %0d completed before read tag %0d", tag, k));
          end
        end
        if (c.status != HST_OK) fail("write status not ok");
      end
      HOST_TRIM: begin
        if (cmd.trims_accepted != cmd.count) begin
          fail($sformatf(
               "trim tag %0d completed with %0d of %0d updates", tag, cmd.trims_accepted, cmd.count
               ));
        end
        if (c.status != HST_OK) fail("trim status not ok");
      end
      default: begin
        if (!cmd.flush_done) fail($sformatf("flush tag %0d completed early", tag));
        foreach (inflight[k]) begin
          if (inflight[k].op == HOST_WRITE && inflight[k].accept_cycle < cmd.accept_cycle) begin
            fail($sformatf("flush tag %0d completed before write tag %0d", tag, k));
          end
        end
        if (c.status != HST_OK) fail("flush status not ok");
      end
    endcase
    inflight.delete(tag);
    done_at[tag] = cyc;
    cmds_done++;
  endtask

  task automatic on_wr_done(wr_done_t w);
    if (w.kind == WD_FLUSH) begin
      int t;
      t = int'(w.tag[0]);
      if (!inflight.exists(t) || inflight[t].op != HOST_FLUSH) fail("flush done for no flush");
      else inflight[t].flush_done = 1'b1;
      return;
    end
    for (int s = 0; s < SectorsPerPage; s++) begin
      if (w.mask[s]) begin
        int t;
        t = int'(w.tag[s]);
        if (!inflight.exists(t) || inflight[t].op != HOST_WRITE) begin
          fail($sformatf("page done for tag %0d with no write", t));
        end else begin
          inflight[t].wd_units++;
          inflight[t].last_wd_cycle = cyc;
        end
      end
    end
  endtask

  // Sample the handshakes of the coming rising edge
  task automatic sample ();
    if (!rst_n) begin
      if (host_cmd_ready || map_rsp_ready || wr_done_ready || host_cpl_valid || map_req_valid ||
          wr_unit_valid || rd_req_valid || err_valid || rd_cpl_ready || recon_cpl_ready) begin
        fail("a port is active during reset");
      end
      return;
    end
    if (host_cmd_valid && host_cmd_ready) begin
      on_accept(host_cmd);
      void'(gen_q.pop_front());
      cmd_presenting = 1'b0;
    end
    if (host_cpl_valid && host_cpl_ready) on_cpl(host_cpl);
    if (map_req_valid && map_req_ready) begin
      on_map_req(map_req);
      if (map_req.op == MAP_LOOKUP) begin
        if (lookups_seen == 0) first_lookup_cycle = cyc;
        last_lookup_cycle = cyc;
        lookups_seen++;
      end
    end
    if (map_rsp_valid && !map_rsp_ready) fail("map answer refused");
    if (rd_req_valid && rd_req_ready) on_rd_req(rd_req);
    if (rd_cpl_valid && rd_cpl_ready) rd_out_valid = 1'b0;
    if (recon_cpl_valid && recon_cpl_ready) recon_out_valid = 1'b0;
    if (wr_unit_valid && wr_unit_ready) begin
      on_wr_unit(wr_unit);
      if (wr_units_seen == 0) first_wr_unit_cycle = cyc;
      last_wr_unit_cycle = cyc;
      wr_units_seen++;
    end
    if (wr_done_valid && wr_done_ready) begin
      on_wr_done(wr_done);
      wd_out_valid = 1'b0;
    end
    if (err_valid && err_ready) begin
      int key;
      int found;
      if (err.src != ERR_SRC_FRONT) fail("error log source is not the front end");
      if (err.code == ERR_AXI)
        key = log_key(int'(err.code), int'(err.info[30:23]), int'(err.info[15:0]));
      else key = log_key(int'(err.code), int'(err.info[23:16]), 0);
      found = -1;
      foreach (err_log_expect[i]) begin
        if (err_log_expect[i] == key) begin
          found = i;
          break;
        end
      end
      if (found < 0) fail($sformatf("unexpected log entry code %0d info %h", err.code, err.info));
      else err_log_expect.delete(found);
    end
    if (pad_req) pad_req_cycles++;
    // The model retires a write as it drives the pulse, and the request is registered,
    // so the cause may have ended up to three samples earlier
    pad_cause_hist = {pad_cause_hist[1:0], pad_cause()};
    if (pad_req && pad_cause_hist == 3'b000) fail("pad request with no trim waiting on a write");
    if (!dut.u_window.free_valid_o) window_full_cycles++;
    if (&dut.u_slots.valid_q) slots_full_cycles++;
    if (dut.u_intake.span_full) span_full_cycles++;
    if (host_cpl_valid && !host_cpl_ready) cpl_stall_cycles++;
    // An entry can only be dropped once the log port has stalled since reset
    if (err_valid && !err_ready) log_stalled = 1'b1;
    if (err_valid && err_ready && err.info[31]) begin
      log_drops++;
      if (!log_stalled) fail("a log entry was dropped with the log port always ready");
    end

    // Idle and stamps
    if (busy_prev && model_busy() && idle) fail("idle while commands are in flight");
    busy_prev = model_busy();
    if (StampW'(stamp_next - stamp_oldest) >= StampW'(StampSpan)) fail("stamp span too wide");
    if (StampW'(stamp_oldest - oldest_prev) >= StampW'(16'h8000)) fail("oldest stamp went back");
    oldest_prev = stamp_oldest;
  endtask

  always @(negedge clk) begin
    cyc++;
    drive();
    #1;
    sample ();
    if (cyc > WatchdogCycles) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until every command has completed and the block is idle
  task automatic drain(string what, int limit);
    int n;
    n = 0;
    while ((model_busy() || gen_q.size() != 0 || cmd_presenting) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf(
           "%s: %0d commands still in flight after %0d cycles",
           what,
           inflight.size() + err_expect.size(),
           limit
           ));
      foreach (inflight[k]) begin
        $display("  tag %0d op %0d count %0d units %0d wd %0d trims %0d", k, inflight[k].op,
                 inflight[k].count, inflight[k].units_done, inflight[k].wd_units,
                 inflight[k].trims_accepted);
      end
      return;
    end
    n = 0;
    // The oldest stamp steps one read per cycle after a slow read completes
    while (!idle && n < 300) begin
      @(negedge clk);
      n++;
    end
    if (!idle) fail($sformatf("%s: not idle after draining", what));
    if (stamp_oldest != stamp_next)
      fail($sformatf("%s: oldest stamp %0d, next %0d", what, stamp_oldest, stamp_next));
    if (err_ready_pct == 100 && err_log_expect.size() != 0) begin
      fail($sformatf("%s: %0d log entries missing", what, err_log_expect.size()));
    end
    err_log_expect.delete();
    $display("[%0d] %s: drained, %0d commands, %0d read units done", cyc, what, cmds_done,
             units_done_total);
  endtask

  task automatic do_reset(int n);
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_models();
    wait_cycles(n);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic set_quiet();
    cmd_gap_pct = 0;
    cpl_ready_pct = 100;
    map_ready_pct = 100;
    wr_ready_pct = 100;
    rd_ready_pct = 100;
    err_ready_pct = 100;
    map_err_pct = 0;
    map_lat_min = 2;
    map_lat_max = 6;
    rd_lat_min = 2;
    rd_lat_max = 8;
    retire_lat_max = 4;
    done_lat_max = 10;
    map_block_trims = 1'b0;
    alloc_block = 1'b0;
    alloc_no_idle = 1'b0;
    alloc_no_retire = 1'b0;
    alloc_hold_done = 1'b0;
    random_cmds = 1'b0;
  endtask

  task automatic send(host_op_e op, int tag, int lba, int count);
    done_at.delete(tag);
    gen_q.push_back(make_cmd(op, tag, lba, count));
  endtask

  task automatic send_and_wait(host_op_e op, int tag, int lba, int count);
    send(op, tag, lba, count);
    while (gen_q.size() != 0) @(negedge clk);
  endtask

  // Directed cases
  task automatic phase_directed();
    int seen;
    longint t_read;
    longint t_write;
    $display("[%0d] directed: basic read, write, trim, flush", cyc);
    set_quiet();
    // Establish known contents
    send(HOST_WRITE, 1, 10, 4);
    send(HOST_READ, 2, 10, 4);
    send(HOST_TRIM, 3, 12, 1);
    send(HOST_READ, 4, 10, 4);
    send(HOST_FLUSH, 5, 0, 0);
    send(HOST_READ, 6, 0, 16);
    drain("directed basic", 5000);

    $display("[%0d] directed: errors and tag reuse", cyc);
    send(host_op_e'(3'd5), 7, 0, 1);
    send(HOST_READ, 8, 0, 0);
    send(HOST_WRITE, 9, Capacity - 2, 3);
    send(HOST_FLUSH, 10, 32'hFFFF_FFF0, 0);
    drain("directed errors", 2000);
    send(HOST_READ, 7, 1, 1);
    send(HOST_READ, 2, 0, 1);
    drain("directed tag reuse", 2000);
    alloc_block = 1'b1;
    send_and_wait(HOST_WRITE, 11, 40, 2);
    wait_cycles(10);
    send(HOST_READ, 11, 5, 1);
    wait_cycles(30);
    alloc_block = 1'b0;
    drain("directed busy tag", 3000);

    $display("[%0d] directed: trim waits on a lone write and asks for a pad", cyc);
    alloc_no_idle = 1'b1;
    seen = pad_req_cycles;
    send(HOST_WRITE, 20, 50, 1);
    send(HOST_TRIM, 21, 50, 1);
    send(HOST_READ, 22, 50, 1);
    drain("directed trim wait", 3000);
    if (pad_req_cycles == seen) fail("no pad request while a trim waited on a write");
    alloc_no_idle = 1'b0;

    $display("[%0d] directed: write waits on an older trim", cyc);
    map_block_trims = 1'b1;
    send(HOST_TRIM, 23, 60, 2);
    send(HOST_WRITE, 24, 61, 1);
    send(HOST_READ, 25, 60, 2);
    wait_cycles(100);
    if (inflight.exists(24) && inflight[24].units_sent != 0) fail("write passed a blocked trim");
    map_block_trims = 1'b0;
    drain("directed write after trim", 3000);

    $display("[%0d] directed: write completion waits for an older read", cyc);
    rd_lat_min = 400;
    rd_lat_max = 400;
    send(HOST_WRITE, 30, 70, 1);
    drain("directed fence setup", 3000);
    send(HOST_READ, 31, 70, 1);
    wait_cycles(3);
    send(HOST_READ, 32, 5, 1);
    send(HOST_WRITE, 33, 80, 1);
    t_read  = 0;
    t_write = 0;
    while (inflight.exists(
        32
    ) || inflight.exists(
        33
    )) begin
      @(negedge clk);
      if (!inflight.exists(32) && t_read == 0) t_read = cyc;
      if (!inflight.exists(33) && t_write == 0) t_write = cyc;
      if (cyc > WatchdogCycles) break;
    end
    if (inflight.size() == 0 && t_write <= t_read) begin
      fail("write completed before an older slow read");
    end
    set_quiet();
    drain("directed fence", 3000);

    $display("[%0d] directed: full window stalls writes, reads already taken go on", cyc);
    rd_lat_min = 100;
    rd_lat_max = 150;
    send(HOST_READ, 40, 0, 8);
    wait_cycles(20);
    alloc_no_retire = 1'b1;
    for (int i = 0; i < 52; i++) send(HOST_WRITE, 41 + i, i, 1);
    wait_cycles(300);
    if (inflight.exists(40)) fail("read did not complete while the window was full");
    if (wins_live.size() != WindowDepth)
      fail($sformatf("%0d window entries at the allocator", wins_live.size()));
    // The window holds 32 units and the write queue more writes
    if (gen_q.size() != 52 - WindowDepth - WrQueueCommands)
      fail($sformatf("%0d of 52 writes still at the port with the window full", gen_q.size()));
    $display("[%0d] directed: %0d writes still at the port with the window full", cyc,
             gen_q.size());
    alloc_no_retire = 1'b0;
    drain("directed window full", 20000);
    set_quiet();
    phase_counters_full();
  endtask

  // Every unit counter held by a slow multi-unit read, while writes of any size
  // still pass with their pages unreported
  task automatic phase_counters_full();
    int n;
    $display("[%0d] directed: full unit counters hold multi-unit reads at the port", cyc);
    set_quiet();
    send(HOST_WRITE, 98, 0, 32);
    send(HOST_WRITE, 99, 32, 32);
    drain("directed counters setup", 20000);

    // Fill the counters with reads that the scheduler holds
    $display("[%0d] directed: %0d two-unit reads held by the scheduler", cyc, UnitCounters);
    rd_lat_min = 4000;
    rd_lat_max = 4000;
    for (int i = 0; i < UnitCounters; i++) send(HOST_READ, 100 + i, 2 * i, 2);
    n = 0;
    while (gen_q.size() != 0 && n < 2000) begin
      @(negedge clk);
      n++;
    end
    wait_cycles(100);
    rd_lat_min = 2;
    rd_lat_max = 8;
    if (counters_held() != UnitCounters) begin
      fail($sformatf("%0d of %0d counters held after the reads", counters_held(), UnitCounters));
    end

    // Check that writes of several units pass and stay open
    $display("[%0d] directed: multi-unit writes with every counter held", cyc);
    alloc_hold_done = 1'b1;
    for (int i = 0; i < 4; i++) send(HOST_WRITE, 150 + i, 64 + 4 * i, 4);
    n = 0;
    while (gen_q.size() != 0 && n < 200) begin
      @(negedge clk);
      n++;
    end
    if (gen_q.size() != 0) begin
      fail($sformatf("%0d multi-unit writes held with the counters full", gen_q.size()));
    end

    // Check that commands without a counter still pass
    send(HOST_READ, 140, 70, 1);
    send(HOST_WRITE, 141, 80, 1);
    send(HOST_TRIM, 142, 90, 1);
    send(HOST_FLUSH, 143, 0, 0);
    send(HOST_READ, 144, 75, 1);
    n = 0;
    while (gen_q.size() != 0 && n < 100) begin
      @(negedge clk);
      n++;
    end
    if (gen_q.size() != 0) begin
      fail($sformatf("%0d single-unit commands held with the counters full", gen_q.size()));
    end
    wait_cycles(200);
    if (inflight.exists(140) || inflight.exists(144) || inflight.exists(142)) begin
      fail("a single-unit read or trim did not complete with the counters full");
    end
    for (int i = 0; i < 4; i++) begin
      if (!inflight.exists(150 + i)) fail("a write completed before its pages were reported");
    end

    // Check that a multi-unit read waits at the port
    send(HOST_READ, 160, 84, 3);
    n = 0;
    while (n < 300) begin
      @(negedge clk);
      n++;
      if (gen_q.size() == 0) begin
        if (counters_held() > UnitCounters) begin
          fail("a multi-unit read was accepted with every counter held");
        end
        break;
      end
    end
    if (gen_q.size() != 0) begin
      $display("[%0d] directed: multi-unit read held at the port for %0d cycles", cyc, n);
    end else begin
      fail("the multi-unit read was not held at the port");
    end
    alloc_hold_done = 1'b0;
    n = 0;
    while (gen_q.size() != 0 && n < 6000) begin
      @(negedge clk);
      n++;
    end
    if (gen_q.size() != 0) fail("the multi-unit read was not taken after the counters freed");
    drain("directed counters full", 20000);
  endtask

  // Wait until a command has completed, or fail after a number of cycles
  task automatic expect_done(int tag, int limit, string what);
    int n;
    n = 0;
    while (!done_at.exists(
        tag
    ) && n < 2 * limit) begin
      @(negedge clk);
      n++;
    end
    if (!done_at.exists(tag)) begin
      fail($sformatf("%s: tag %0d not done after %0d cycles", what, tag, n));
    end else if (done_at[tag] - taken_at[tag] > longint'(limit)) begin
      fail($sformatf("%s: tag %0d took %0d cycles", what, tag, done_at[tag] - taken_at[tag]));
    end else begin
      $display("[%0d] queue: %s done %0d cycles after it was taken", cyc, what,
               done_at[tag] - taken_at[tag]);
    end
  endtask

  // Writes, trims and flushes that wait in the write queue while the allocator takes nothing
  task automatic phase_queue();
    int n;
    int taken;
    $display("[%0d] queue: a read inside a write that waits for the allocator", cyc);
    set_quiet();
    alloc_block = 1'b1;
    send(HOST_WRITE, 1, 20, 12);
    wait_cycles(30);
    send(HOST_READ, 2, 29, 2);
    send(HOST_READ, 3, 21, 1);
    expect_done(2, 60, "read of units 9 and 10 of the waiting write");
    expect_done(3, 60, "read of unit 1 of the waiting write");
    if (inflight[1].units_sent != 0) fail("the allocator took a unit while blocked");

    $display("[%0d] queue: the youngest older write or trim wins", cyc);
    send(HOST_WRITE, 4, 26, 4);
    send(HOST_TRIM, 5, 28, 1);
    send(HOST_READ, 6, 24, 6);
    send(HOST_WRITE, 7, 24, 1);
    expect_done(6, 80, "read of three overlapping commands");
    send(HOST_READ, 8, 24, 2);
    expect_done(8, 80, "read behind a second write of its LBA");

    $display("[%0d] queue: a write accepted after a read never answers it", cyc);
    map_ready_pct = 0;
    send(HOST_READ, 9, 60, 8);
    send(HOST_READ, 10, 40, 1);
    send(HOST_WRITE, 11, 40, 1);
    send(HOST_TRIM, 12, 41, 1);
    send(HOST_READ, 13, 40, 2);
    wait_cycles(60);
    map_ready_pct = 100;
    expect_done(10, 200, "read older than a queued write of its LBA");
    expect_done(13, 200, "read younger than a queued write and trim");
    alloc_block = 1'b0;
    drain("queue hits", 5000);

    $display("[%0d] queue: trims pass waiting writes of other LBAs", cyc);
    alloc_block = 1'b1;
    send(HOST_WRITE, 14, 50, 8);
    send(HOST_WRITE, 15, 58, 4);
    send(HOST_TRIM, 16, 70, 4);
    send(HOST_TRIM, 17, 59, 2);
    send(HOST_READ, 18, 58, 4);
    send(HOST_TRIM, 19, 80, 1);
    expect_done(16, 60, "trim of LBAs no waiting write covers");
    expect_done(19, 60, "single-unit trim behind a trim that waits");
    expect_done(18, 60, "read across a waiting write and a trim behind it");
    wait_cycles(100);
    if (!inflight.exists(17)) fail("a trim passed a waiting write of its LBAs");
    alloc_block = 1'b0;
    drain("queue trims", 5000);

    $display("[%0d] queue: a write queue full of writes holds writes at the port", cyc);
    alloc_block = 1'b1;
    for (int i = 0; i < 5; i++) send(HOST_WRITE, 20 + i, 64 + i, 1);
    send(HOST_READ, 60, 64, 2);
    for (int i = 5; i < 22; i++) send(HOST_WRITE, 20 + i, 64 + i, 1);
    send(HOST_READ, 61, 70, 1);
    wait_cycles(150);
    taken = 0;
    for (int i = 0; i < 22; i++) taken += inflight.exists(20 + i);
    if (taken != WrQueueRule) fail($sformatf("%0d writes taken with the allocator blocked", taken));
    if (inflight.exists(60)) fail("a read taken between waiting writes did not complete");
    if (inflight.exists(61)) fail("a read behind a held write was taken");
    n = 0;
    repeat (50) begin
      @(negedge clk);
      if (host_cmd_ready) n++;
    end
    if (n != 0) fail($sformatf("port ready for %0d cycles for a write with the queue full", n));
    $display("[%0d] queue: %0d writes taken, %0d commands at the port", cyc, taken, gen_q.size());

    // Writes that wait for space make the port take and reject the held writes
    $display("[%0d] queue: held writes rejected while writes wait for space", cyc);
    no_space = 1'b1;
    wait_cycles(200);
    n = 0;
    for (int i = 0; i < 22; i++) n += inflight.exists(20 + i);
    if (n != taken) fail($sformatf("%0d writes in flight after the rejects, %0d before", n, taken));
    if (gen_q.size() != 0) fail($sformatf("%0d commands still held at the port", gen_q.size()));
    if (inflight.exists(61) || err_expect.size() != 0) begin
      fail("the read behind the rejected writes or a rejected write did not complete");
    end

    // A flush finds the queue full once a trim of a queued LBA and a flush have joined it
    no_space = 1'b0;
    send(HOST_TRIM, 62, 70, 1);
    send(HOST_FLUSH, 63, 0, 0);
    send(HOST_FLUSH, 64, 0, 0);
    send(HOST_TRIM, 65, 90, 1);
    wait_cycles(60);
    if (!inflight.exists(62) || !inflight.exists(63)) fail("a trim or flush did not join the queue");
    if (gen_q.size() != 2) fail("a flush was taken into a full queue");
    no_space = 1'b1;
    wait_cycles(60);
    if (gen_q.size() != 2) fail("a flush was rejected before the want of space had held");
    wait_cycles(60);
    if (inflight.exists(64) || inflight.exists(65) || err_expect.size() != 0) begin
      fail("a flush at a full queue or the trim behind it did not complete");
    end
    no_space = 1'b0;
    alloc_block = 1'b0;
    drain("queue full", 5000);

    $display("[%0d] queue: reset with the write queue full", cyc);
    alloc_block = 1'b1;
    send(HOST_WRITE, 40, 10, 6);
    send(HOST_TRIM, 41, 12, 2);
    send(HOST_FLUSH, 42, 0, 0);
    for (int i = 0; i < 6; i++) send(HOST_WRITE, 43 + i, 80 + i, 1);
    send(HOST_READ, 50, 10, 4);
    wait_cycles(80);
    do_reset(3);
    set_quiet();
    send(HOST_READ, 40, 10, 6);
    send(HOST_READ, 41, 80, 6);
    send(HOST_WRITE, 42, 12, 1);
    send(HOST_READ, 43, 11, 3);
    drain("queue reset", 5000);

    $display("[%0d] queue: random traffic while the allocator stops and starts", cyc);
    random_cmds = 1'b1;
    cmd_gap_pct = 5;
    cpl_ready_pct = 85;
    map_ready_pct = 85;
    rd_ready_pct = 85;
    wr_ready_pct = 85;
    map_lat_max = 20;
    rd_lat_max = 60;
    for (int round = 0; round < 20; round++) begin
      alloc_block = pct(60);
      wait_cycles(rnd(100, 700));
    end
    alloc_block = 1'b0;
    random_cmds = 1'b0;
    cmd_gap_pct = 0;
    drain("queue random", 60000);
    set_quiet();
  endtask

  // Random traffic with backpressure everywhere
  task automatic phase_random(int cycles, bit heavy);
    $display("[%0d] random traffic for %0d cycles%s", cyc, cycles, heavy ? ", heavy stalls" : "");
    random_cmds = 1'b1;
    cmd_gap_pct = heavy ? 40 : 10;
    cpl_ready_pct = heavy ? 40 : 85;
    map_ready_pct = heavy ? 40 : 85;
    wr_ready_pct = heavy ? 40 : 85;
    rd_ready_pct = heavy ? 40 : 85;
    map_lat_min = 2;
    map_lat_max = heavy ? 60 : 20;
    rd_lat_min = 4;
    rd_lat_max = heavy ? 200 : 60;
    retire_lat_max = heavy ? 30 : 8;
    done_lat_max = heavy ? 200 : 50;
    wait_cycles(cycles);
    random_cmds = 1'b0;
    cmd_gap_pct = 0;
    drain("random", 60000);
  endtask

  // Long commands, full counters, full stamp range and a busy log port
  task automatic phase_stress();
    $display("[%0d] stress: commands longer than the window", cyc);
    max_count  = 48;
    single_pct = 20;
    phase_random(8000, 1'b1);

    $display("[%0d] stress: multi-unit commands fill the counters", cyc);
    tag_pool = 256;
    min_count = 2;
    max_count = 4;
    single_pct = 0;
    random_cmds = 1'b1;
    cmd_gap_pct = 0;
    cpl_ready_pct = 90;
    rd_lat_min = 300;
    rd_lat_max = 900;
    done_lat_max = 400;
    wait_cycles(4000);
    random_cmds = 1'b0;
    drain("counters", 60000);
    if (slots_full_cycles == 0) fail("the unit counters never filled");

    $display("[%0d] stress: slow reads hold the oldest stamp", cyc);
    min_count = 1;
    max_count = 2;
    single_pct = 90;
    reads_only = 1'b1;
    slow_read_pct = 3;
    slow_read_lat = 6000;
    rd_lat_min = 5;
    rd_lat_max = 40;
    random_cmds = 1'b1;
    cmd_gap_pct = 0;
    cpl_ready_pct = 100;
    wait_cycles(9000);
    random_cmds = 1'b0;
    drain("stamps", 60000);
    if (span_full_cycles == 0) fail("the stamp range never filled");
    reads_only = 1'b0;
    slow_read_pct = 0;

    $display("[%0d] stress: busy log port and many failed lookups", cyc);
    tag_pool = 64;
    max_count = 12;
    single_pct = 65;
    random_cmds = 1'b1;
    err_ready_pct = 20;
    map_err_pct = 25;
    cmd_gap_pct = 10;
    wait_cycles(4000);
    random_cmds = 1'b0;
    drain("log", 60000);
    err_ready_pct = 100;
    map_err_pct   = 3;
  endtask

  // Reset in the middle of traffic, then traffic again
  task automatic phase_reset();
    for (int r = 0; r < 3; r++) begin
      $display("[%0d] reset during traffic, round %0d", cyc, r);
      random_cmds   = 1'b1;
      cmd_gap_pct   = 10;
      cpl_ready_pct = 70;
      map_ready_pct = 70;
      wr_ready_pct  = 70;
      rd_ready_pct  = 70;
      map_err_pct   = 2;
      wait_cycles(rnd(300, 1500));
      random_cmds = 1'b0;
      do_reset(rnd(1, 5));
      // A command waits at the port in the first cycle after reset
      send(HOST_READ, 3, 3, 2);
      phase_random(1500, r == 1);
    end
  endtask

  // Intake rate of single-unit reads without backpressure
  task automatic phase_measure();
    int  n;
    int  first;
    real rate;
    $display("[%0d] measure intake of single-unit reads", cyc);
    set_quiet();
    n = 200;
    first = accepted_count;
    tag_pool = 256;
    for (int i = 0; i < n; i++) begin
      int t;
      t = (i + 100) % 256;
      send(HOST_READ, t, i % LbaSpan, 1);
    end
    accepted_count = 0;
    while (accepted_count < n && cyc < WatchdogCycles) @(negedge clk);
    rate = real'(last_accept_cycle - first_accept_cycle) / real'(n - 1);
    $display("MEASURE front_cycles_per_command=%0.2f", rate);
    if (rate > 2.0) fail($sformatf("intake took %0.2f cycles per command", rate));
    drain("measure", 20000);

    // Split rate of one long write and one long read
    $display("[%0d] measure split of 32-unit commands", cyc);
    wr_units_seen = 0;
    send(HOST_WRITE, 7, 0, 32);
    while (wr_units_seen < 32 && cyc < WatchdogCycles) @(negedge clk);
    rate = real'(last_wr_unit_cycle - first_wr_unit_cycle) / 31.0;
    $display("MEASURE front_cycles_per_write_unit=%0.2f", rate);
    if (rate > 1.0) fail($sformatf("write split took %0.2f cycles per unit", rate));
    drain("measure write split", 20000);
    lookups_seen = 0;
    send(HOST_READ, 8, 40, 32);
    while (lookups_seen < 32 && cyc < WatchdogCycles) @(negedge clk);
    rate = real'(last_lookup_cycle - first_lookup_cycle) / 31.0;
    $display("MEASURE front_cycles_per_read_unit=%0.2f", rate);
    if (rate > 1.0) fail($sformatf("read split took %0.2f cycles per unit", rate));
    drain("measure read split", 20000);
    tag_pool = 64;
    accepted_count = accepted_count + first;
  endtask

  // Random single-unit reads against a map cache that misses on every lookup
  task automatic phase_lookup_rate();
    int  n;
    int  warm;
    int  first;
    real rate;
    real bound;
    $display("[%0d] measure reads whose lookups all miss the map cache", cyc);
    set_quiet();
    map_miss_entries = 16;
    n = 2000;
    warm = 400;
    first = accepted_count;
    for (int i = 0; i < n; i++) begin
      send(HOST_READ, (i + 40) % 256, rnd(0, LbaSpan - 1), 1);
    end
    accepted_count = 0;
    while (accepted_count < warm && cyc < WatchdogCycles) @(negedge clk);
    accepted_count = 0;
    while (accepted_count < n - warm && cyc < WatchdogCycles) @(negedge clk);
    rate  = real'(last_accept_cycle - first_accept_cycle) / real'(n - warm - 1);
    bound = real'(map_miss_hold) / real'(map_miss_entries);
    $display("MEASURE front_cycles_per_missing_read=%0.2f", rate);
    $display("[%0d] the map cache model alone allows %0.2f cycles per lookup", cyc, bound);
    if (rate > ReadRateTarget) begin
      fail($sformatf("%0.2f cycles per read, target %0.1f", rate, ReadRateTarget));
    end
    if (rate > bound * 1.03) begin
      fail($sformatf(
           "the front end holds lookups to %0.2f cycles, the map cache allows %0.2f", rate, bound));
    end
    drain("measure missing reads", 20000);
    map_miss_entries = 0;
    accepted_count   = accepted_count + first;
  endtask

  initial begin
    int unsigned dummy;
    if ($value$plusargs("test=%s", test_name)) begin
    end
    dummy = $urandom;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.capacity = Capacity;
    host_cmd_valid = 1'b0;
    host_cmd = '0;
    host_cpl_ready = 1'b0;
    map_req_ready = 1'b0;
    map_rsp_valid = 1'b0;
    map_rsp = '0;
    wr_unit_ready = 1'b0;
    win_retire_valid = 1'b0;
    win_retire_idx = '0;
    wr_done_valid = 1'b0;
    wr_done = '0;
    rd_req_ready = 1'b0;
    rd_cpl_valid = 1'b0;
    rd_cpl = '0;
    recon_cpl_valid = 1'b0;
    recon_cpl = '0;
    err_ready = 1'b0;
    oldest_prev = '0;
    init_versions(1'b1);
    $display("front unit test: %s", test_name);
    do_reset(4);
    wait_cycles(2);
    if (test_name == "directed" || test_name == "all") phase_directed();
    if (test_name == "random" || test_name == "all") begin
      phase_random(30000, 1'b0);
      phase_random(30000, 1'b1);
    end
    if (test_name == "queue" || test_name == "all") phase_queue();
    if (test_name == "stress" || test_name == "all") phase_stress();
    if (test_name == "reset" || test_name == "all") phase_reset();
    if (test_name == "measure" || test_name == "all") begin
      phase_measure();
      phase_lookup_rate();
    end
    $display("[%0d] done: %0d commands, %0d read units", cyc, cmds_done, units_done_total);
    $display("cycles with pad request %0d, window full %0d, counters full %0d, stamps full %0d",
             pad_req_cycles, window_full_cycles, slots_full_cycles, span_full_cycles);
    $display("cycles with the completion port stalled %0d, log entries after a drop %0d",
             cpl_stall_cycles, log_drops);
    finish_test();
  end

endmodule
