-- L2P ordering message model

-- Geometry: one set of two ways, three lines of two entries
const
  NUM_WAYS: 2;
  NUM_LINES: 3;
  LINE_ENTRIES: 2;
  NUM_LBAS: 6;
  NUM_MSHRS: 2;
  NUM_WB: 2;
  REPLAY_DEPTH: 3;
  WINDOW_DEPTH: 2;
  FRONT_QUEUE_DEPTH: 2;

  -- Stimulus: LBAs the host may use (bit per LBA) and budgets
  HOST_LBA_MASK: 63;
  WRITE_BUDGET: 2;
  TRIM_BUDGET: 1;
  READ_BUDGET: 2;
  GC_BUDGET: 1;
  CLEAN_BUDGET: 1;
  READ_ERROR_BUDGET: 1;
  WRITE_ERROR_BUDGET: 1;

  -- Address 1 is mapped at start, the rest are handed out once each
  NUM_ADDRS: 1 + WRITE_BUDGET + GC_BUDGET;
  NUM_SEQS: WRITE_BUDGET + TRIM_BUDGET;

  -- Design rules added after counterexamples (run.sh clears each in turn)
  RULE_RETIRE_IN_ORDER: true;
  RULE_WRITE_WAITS_TRIM: true;
  RULE_MSHR_BEFORE_HIT: true;
  RULE_REPLAY_WAY_LOCK: true;
  RULE_WB_MERGE: true;
  RULE_READ_ERROR_RETRY: true;
  RULE_WRITE_ERROR_RETRY: true;

type
  lba_t: 0..NUM_LBAS-1;
  line_t: 0..NUM_LINES-1;
  entry_t: 0..LINE_ENTRIES-1;
  way_t: 0..NUM_WAYS-1;
  mshr_t: 0..NUM_MSHRS-1;
  wb_t: 0..NUM_WB-1;
  addr_t: 0..NUM_ADDRS;
  seq_t: 0..NUM_SEQS;
  window_idx_t: 0..WINDOW_DEPTH-1;
  window_cnt_t: 0..WINDOW_DEPTH;
  front_cnt_t: 0..FRONT_QUEUE_DEPTH;
  replay_idx_t: 0..REPLAY_DEPTH-1;
  replay_cnt_t: 0..REPLAY_DEPTH;
  lba_cnt_t: 0..NUM_LBAS;

  line_data_t: array [entry_t] of addr_t;

  src_t: enum { SRC_FRONT, SRC_ALLOC, SRC_GC };
  op_t: enum { OP_LOOKUP, OP_UPDATE, OP_COND };

  map_req_t: record
    op: op_t;
    src: src_t;
    lba: lba_t;
    new_value: addr_t;
    expect_value: addr_t;
    seq: seq_t;
    -- reference answer taken at acceptance
    ref_old: addr_t;
    ref_applied: boolean;
  end;

  window_kind_t: enum { WIN_WRITE, WIN_TRIM };
  window_state_t: enum { WIN_HELD, WIN_SENT };

  window_entry_t: record
    kind: window_kind_t;
    state: window_state_t;
    lba: lba_t;
    value: addr_t;
    seq: seq_t;
  end;

  way_entry_t: record
    valid: boolean;
    dirty: boolean;
    line: line_t;
    data: line_data_t;
  end;

  mshr_state_t: enum { MSHR_FREE, MSHR_READ, MSHR_DATA, MSHR_REPLAY };

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    data: line_data_t;
    failed: boolean;
    count: replay_cnt_t;
    list: array [replay_idx_t] of map_req_t;
  end;

  wb_state_t: enum { WB_FREE, WB_WRITE, WB_RESP };

  wb_entry_t: record
    state: wb_state_t;
    line: line_t;
    data: line_data_t;
    -- data sent on the write channel
    sent: line_data_t;
    again: boolean;
    failed: boolean;
  end;

  gc_state_t: enum { GC_IDLE, GC_LOOKUP, GC_WAIT_LOOKUP, GC_COND, GC_WAIT_COND };

var
  -- host view
  host_map: array [lba_t] of addr_t;
  origin: array [addr_t] of addr_t;
  p2l: array [addr_t] of lba_t;
  next_addr: 0..NUM_ADDRS+1;
  next_seq: 1..NUM_SEQS+1;
  writes_left: 0..WRITE_BUDGET;
  trims_left: 0..TRIM_BUDGET;
  reads_left: 0..READ_BUDGET;
  gc_left: 0..GC_BUDGET;
  cleans_left: 0..CLEAN_BUDGET;
  read_errors_left: 0..READ_ERROR_BUDGET;
  write_errors_left: 0..WRITE_ERROR_BUDGET;

  -- mdn_front window, oldest first
  window: array [window_idx_t] of window_entry_t;
  window_count: window_cnt_t;
  retire_queue: array [0..NUM_SEQS-1] of seq_t;
  retire_count: 0..NUM_SEQS;

  -- requester queues into the arbiter
  front_queue: array [0..FRONT_QUEUE_DEPTH-1] of map_req_t;
  front_count: front_cnt_t;
  alloc_queue: array [window_idx_t] of map_req_t;
  alloc_count: window_cnt_t;
  gc_state: gc_state_t;
  gc_req: map_req_t;
  gc_source: addr_t;

  -- mdn_mapc
  accepted_map: array [lba_t] of addr_t;
  applied_map: array [lba_t] of addr_t;
  ways: array [way_t] of way_entry_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  replay_used: replay_cnt_t;
  wb: array [wb_t] of wb_entry_t;
  clean_active: boolean;
  valid_count: array [addr_t] of lba_cnt_t;

  -- DRAM
  dram: array [line_t] of line_data_t;

-- Helpers

function host_lba(l: lba_t): boolean;
begin
  return ((HOST_LBA_MASK >> l) & 1) = 1;
end;

function line_of(lba: lba_t): line_t;
begin
  return lba / LINE_ENTRIES;
end;

function entry_of(lba: lba_t): entry_t;
begin
  return lba % LINE_ENTRIES;
end;

function hit_way(line: line_t): 0..NUM_WAYS;
begin
  for w: way_t do
    if ways[w].valid & ways[w].line = line then
      return w;
    end;
  end;
  return NUM_WAYS;
end;

function mshr_of(line: line_t): 0..NUM_MSHRS;
begin
  for m: mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = line then
      return m;
    end;
  end;
  return NUM_MSHRS;
end;

function free_mshr(): 0..NUM_MSHRS;
begin
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then
      return m;
    end;
  end;
  return NUM_MSHRS;
end;

function wb_of(line: line_t): 0..NUM_WB;
begin
  for b: wb_t do
    if wb[b].state != WB_FREE & wb[b].line = line then
      return b;
    end;
  end;
  return NUM_WB;
end;

function free_wb(): 0..NUM_WB;
begin
  for b: wb_t do
    if wb[b].state = WB_FREE then
      return b;
    end;
  end;
  return NUM_WB;
end;

-- Owner copy of an LBA: cache, else write-back buffer, else DRAM
function owner_value(lba: lba_t): addr_t;
var w: 0..NUM_WAYS; b: 0..NUM_WB;
begin
  w := hit_way(line_of(lba));
  if w != NUM_WAYS then
    return ways[w].data[entry_of(lba)];
  end;
  b := wb_of(line_of(lba));
  if b != NUM_WB then
    return wb[b].data[entry_of(lba)];
  end;
  return dram[line_of(lba)][entry_of(lba)];
end;

function origin_of(value: addr_t): addr_t;
begin
  if value = 0 then
    return 0;
  end;
  return origin[value];
end;

-- A way may take a fill unless it holds a line whose replay list is still running
function way_locked(w: way_t): boolean;
begin
  if !RULE_REPLAY_WAY_LOCK | !ways[w].valid then
    return false;
  end;
  return mshr_of(ways[w].line) != NUM_MSHRS;
end;

-- A victim can leave if it is clean or the write-back buffer has room for it
function victim_ok(w: way_t): boolean;
begin
  if way_locked(w) then
    return false;
  end;
  if !ways[w].valid | !ways[w].dirty then
    return true;
  end;
  if RULE_WB_MERGE & wb_of(ways[w].line) != NUM_WB then
    return true;
  end;
  return free_wb() != NUM_WB;
end;

procedure clear_req(var r: map_req_t);
begin
  undefine r;
end;

-- Move a dirty line into the write-back buffer and issue its write
procedure push_writeback(line: line_t; data: line_data_t);
var b: 0..NUM_WB;
begin
  b := NUM_WB;
  if RULE_WB_MERGE then
    b := wb_of(line);
  end;
  if b != NUM_WB then
    -- merge newer data, write again after the write in flight answers
    wb[b].data := data;
    if wb[b].state = WB_RESP | wb[b].state = WB_WRITE then
      wb[b].again := true;
    end;
  else
    b := free_wb();
    assert b != NUM_WB "write-back buffer overflow";
    wb[b].state := WB_WRITE;
    wb[b].line := line;
    wb[b].data := data;
    wb[b].sent := data;
    wb[b].again := false;
    wb[b].failed := false;
  end;
end;

procedure evict(w: way_t);
begin
  if ways[w].valid & ways[w].dirty then
    push_writeback(ways[w].line, ways[w].data);
  end;
  undefine ways[w];
  ways[w].valid := false;
  ways[w].dirty := false;
end;

procedure install(w: way_t; line: line_t; data: line_data_t);
begin
  ways[w].valid := true;
  ways[w].dirty := false;
  ways[w].line := line;
  ways[w].data := data;
end;

procedure respond(r: map_req_t; old: addr_t; applied: boolean);
var g: addr_t;
begin
  assert old = r.ref_old "response old entry differs from the acceptance-order reference";
  assert applied = r.ref_applied "response applied flag differs from the acceptance-order reference";

  if r.src = SRC_GC then
    if r.op = OP_LOOKUP then
      if old = gc_source & old != 0 then
        -- copy the page and ask for the conditional update
        g := next_addr;
        next_addr := next_addr + 1;
        origin[g] := origin[gc_source];
        p2l[g] := r.lba;
        gc_req.op := OP_COND;
        gc_req.src := SRC_GC;
        gc_req.lba := r.lba;
        gc_req.new_value := g;
        gc_req.expect_value := gc_source;
        gc_req.seq := 0;
        undefine gc_req.ref_old;
        undefine gc_req.ref_applied;
        gc_state := GC_COND;
      else
        undefine gc_req;
        undefine gc_source;
        gc_state := GC_IDLE;
      end;
    else
      undefine gc_req;
      undefine gc_source;
      gc_state := GC_IDLE;
    end;
  end;
end;

-- Error answer: lookups and updates alike are told the line could not be read
procedure respond_error(r: map_req_t);
begin
  if r.src = SRC_GC then
    undefine gc_req;
    undefine gc_source;
    gc_state := GC_IDLE;
  end;
end;

procedure apply_req(w: way_t; r: map_req_t);
var e: entry_t; old: addr_t; applied: boolean;
begin
  assert ways[w].valid & ways[w].line = line_of(r.lba) "request applied to a way that does not hold its line";
  e := entry_of(r.lba);
  old := ways[w].data[e];
  applied := false;
  if r.op = OP_UPDATE | (r.op = OP_COND & old = r.expect_value) then
    applied := true;
    ways[w].data[e] := r.new_value;
    ways[w].dirty := true;
    applied_map[r.lba] := r.new_value;
    if old != 0 then
      valid_count[old] := valid_count[old] - 1;
    end;
    if r.new_value != 0 then
      valid_count[r.new_value] := valid_count[r.new_value] + 1;
    end;
  end;
  if r.op = OP_LOOKUP then
    applied := false;
  end;
  respond(r, old, applied);
end;

procedure apply_in_wb(b: wb_t; r: map_req_t);
var e: entry_t; old: addr_t; applied: boolean;
begin
  e := entry_of(r.lba);
  old := wb[b].data[e];
  applied := false;
  if r.op = OP_UPDATE | (r.op = OP_COND & old = r.expect_value) then
    applied := true;
    wb[b].data[e] := r.new_value;
    wb[b].again := true;
    applied_map[r.lba] := r.new_value;
    if old != 0 then
      valid_count[old] := valid_count[old] - 1;
    end;
    if r.new_value != 0 then
      valid_count[r.new_value] := valid_count[r.new_value] + 1;
    end;
  end;
  if r.op = OP_LOOKUP then
    applied := false;
  end;
  respond(r, old, applied);
end;

procedure append_replay(m: mshr_t; r: map_req_t);
begin
  assert mshrs[m].count < REPLAY_DEPTH & replay_used < REPLAY_DEPTH "replay queue overflow";
  mshrs[m].list[mshrs[m].count] := r;
  mshrs[m].count := mshrs[m].count + 1;
  replay_used := replay_used + 1;
end;

procedure free_mshr_entry(m: mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
  mshrs[m].count := 0;
end;

-- Accept one request from the arbiter and run it through the tag stage
procedure accept(var r: map_req_t);
var w: 0..NUM_WAYS; m: 0..NUM_MSHRS; b: 0..NUM_WB; v: way_t; old: addr_t;
begin
  old := accepted_map[r.lba];
  r.ref_old := old;
  r.ref_applied := false;
  if r.op = OP_UPDATE | (r.op = OP_COND & old = r.expect_value) then
    r.ref_applied := true;
    accepted_map[r.lba] := r.new_value;
  end;

  -- map update accepted: retire notice to the front, delivered later
  if r.op = OP_UPDATE & r.seq != 0 then
    retire_queue[retire_count] := r.seq;
    retire_count := retire_count + 1;
  end;

  w := hit_way(line_of(r.lba));
  m := mshr_of(line_of(r.lba));
  b := wb_of(line_of(r.lba));

  if RULE_MSHR_BEFORE_HIT & m != NUM_MSHRS then
    append_replay(m, r);
  elsif w != NUM_WAYS then
    apply_req(w, r);
  elsif m != NUM_MSHRS then
    append_replay(m, r);
  elsif b != NUM_WB & (exists u: way_t do victim_ok(u) end) then
    -- serve from the write-back buffer by reinstalling the line
    v := 0;
    while v < NUM_WAYS - 1 & !victim_ok(v) do
      v := v + 1;
    end;
    evict(v);
    install(v, line_of(r.lba), wb[b].data);
    apply_req(v, r);
  elsif b != NUM_WB then
    -- no way can take the line, so serve inside the entry and write it again
    apply_in_wb(b, r);
  else
    m := free_mshr();
    assert m != NUM_MSHRS "MSHR overflow";
    mshrs[m].state := MSHR_READ;
    mshrs[m].line := line_of(r.lba);
    mshrs[m].count := 0;
    mshrs[m].failed := false;
    append_replay(m, r);
  end;
end;

-- The input stalls when it could not finish the tag stage
function can_accept(lba: lba_t): boolean;
begin
  if replay_used = REPLAY_DEPTH | free_mshr() = NUM_MSHRS then
    return false;
  end;
  return true;
end;

function window_blocked(i: window_idx_t): boolean;
begin
  for j: window_idx_t do
    if j < i & window[j].lba = window[i].lba then
      if window[i].kind = WIN_TRIM then
        return true;
      end;
      if RULE_WRITE_WAITS_TRIM & window[j].kind = WIN_TRIM then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure window_remove(i: window_idx_t);
begin
  for j: window_idx_t do
    if j >= i & j < WINDOW_DEPTH - 1 then
      window[j] := window[j + 1];
    end;
  end;
  undefine window[WINDOW_DEPTH - 1];
  window_count := window_count - 1;
end;

function quiescent(): boolean;
begin
  return window_count = 0 & front_count = 0 & alloc_count = 0 & gc_state = GC_IDLE
    & (forall m: mshr_t do mshrs[m].state = MSHR_FREE end)
    & (forall b: wb_t do wb[b].state = WB_FREE end)
    & retire_count = 0
    & !clean_active;
end;

-- Start: line 0 entry 0 maps to address 1, everything else unmapped

startstate "empty cache"
begin
  for l: lba_t do
    host_map[l] := 0;
    accepted_map[l] := 0;
    applied_map[l] := 0;
  end;
  host_map[0] := 1;
  accepted_map[0] := 1;
  applied_map[0] := 1;
  for a: addr_t do
    origin[a] := 0;
    valid_count[a] := 0;
    undefine p2l[a];
  end;
  origin[1] := 1;
  p2l[1] := 0;
  valid_count[1] := 1;
  next_addr := 2;
  next_seq := 1;
  writes_left := WRITE_BUDGET;
  trims_left := TRIM_BUDGET;
  reads_left := READ_BUDGET;
  gc_left := GC_BUDGET;
  cleans_left := CLEAN_BUDGET;
  read_errors_left := READ_ERROR_BUDGET;
  write_errors_left := WRITE_ERROR_BUDGET;

  undefine window;
  window_count := 0;
  undefine retire_queue;
  retire_count := 0;
  undefine front_queue;
  front_count := 0;
  undefine alloc_queue;
  alloc_count := 0;
  gc_state := GC_IDLE;
  undefine gc_req;
  undefine gc_source;

  for w: way_t do
    undefine ways[w];
    ways[w].valid := false;
    ways[w].dirty := false;
  end;
  for m: mshr_t do
    free_mshr_entry(m);
  end;
  replay_used := 0;
  for b: wb_t do
    undefine wb[b];
    wb[b].state := WB_FREE;
  end;
  clean_active := false;

  for l: line_t do
    for e: entry_t do
      dram[l][e] := 0;
    end;
  end;
  dram[0][0] := 1;
end;

-- Host commands into mdn_front

ruleset l: lba_t do
  rule "host write"
    host_lba(l) & writes_left > 0 & window_count < WINDOW_DEPTH
  ==>
  var a: addr_t;
  begin
    a := next_addr;
    next_addr := next_addr + 1;
    origin[a] := a;
    p2l[a] := l;
    host_map[l] := a;
    window[window_count].kind := WIN_WRITE;
    window[window_count].state := WIN_HELD;
    window[window_count].lba := l;
    window[window_count].value := a;
    window[window_count].seq := next_seq;
    next_seq := next_seq + 1;
    window_count := window_count + 1;
    writes_left := writes_left - 1;
  end;

  rule "host trim"
    host_lba(l) & trims_left > 0 & window_count < WINDOW_DEPTH
  ==>
  begin
    host_map[l] := 0;
    window[window_count].kind := WIN_TRIM;
    window[window_count].state := WIN_HELD;
    window[window_count].lba := l;
    window[window_count].value := 0;
    window[window_count].seq := next_seq;
    next_seq := next_seq + 1;
    window_count := window_count + 1;
    trims_left := trims_left - 1;
  end;

  rule "host read"
    host_lba(l) & reads_left > 0 & front_count < FRONT_QUEUE_DEPTH
  ==>
  var hit: 0..WINDOW_DEPTH;
  begin
    reads_left := reads_left - 1;
    hit := WINDOW_DEPTH;
    for i: window_idx_t do
      if i < window_count & window[i].lba = l then
        hit := i;
      end;
    end;
    if hit != WINDOW_DEPTH then
      -- youngest window match answers at once
      assert origin_of(window[hit].value) = host_map[l] "window answer is not the youngest write or trim";
    else
      assert origin_of(accepted_map[l]) = host_map[l] "read missed the window before its LBA's update was accepted";
      front_queue[front_count].op := OP_LOOKUP;
      front_queue[front_count].src := SRC_FRONT;
      front_queue[front_count].lba := l;
      front_queue[front_count].new_value := 0;
      front_queue[front_count].expect_value := 0;
      front_queue[front_count].seq := 0;
      undefine front_queue[front_count].ref_old;
      undefine front_queue[front_count].ref_applied;
      front_count := front_count + 1;
    end;
  end;
end;

-- Window entries leave for mdn_alloc or mdn_mapc

ruleset i: window_idx_t do
  rule "front sends window entry"
    i < window_count & window[i].state = WIN_HELD & !window_blocked(i)
    & (window[i].kind = WIN_WRITE ->
         (alloc_count < WINDOW_DEPTH
          & forall j: window_idx_t do
              j < i -> !(window[j].kind = WIN_WRITE & window[j].state = WIN_HELD)
            end))
    & (window[i].kind = WIN_TRIM -> front_count < FRONT_QUEUE_DEPTH)
  ==>
  begin
    if window[i].kind = WIN_WRITE then
      alloc_queue[alloc_count].op := OP_UPDATE;
      alloc_queue[alloc_count].src := SRC_ALLOC;
      alloc_queue[alloc_count].lba := window[i].lba;
      alloc_queue[alloc_count].new_value := window[i].value;
      alloc_queue[alloc_count].expect_value := 0;
      alloc_queue[alloc_count].seq := window[i].seq;
      undefine alloc_queue[alloc_count].ref_old;
      undefine alloc_queue[alloc_count].ref_applied;
      alloc_count := alloc_count + 1;
    else
      front_queue[front_count].op := OP_UPDATE;
      front_queue[front_count].src := SRC_FRONT;
      front_queue[front_count].lba := window[i].lba;
      front_queue[front_count].new_value := 0;
      front_queue[front_count].expect_value := 0;
      front_queue[front_count].seq := window[i].seq;
      undefine front_queue[front_count].ref_old;
      undefine front_queue[front_count].ref_applied;
      front_count := front_count + 1;
    end;
    window[i].state := WIN_SENT;
  end;
end;

ruleset k: 0..NUM_SEQS-1 do
  rule "retire notice reaches the front"
    k < retire_count & (RULE_RETIRE_IN_ORDER -> k = 0)
  ==>
  var found: boolean; s: seq_t;
  begin
    s := retire_queue[k];
    for j: 0..NUM_SEQS-1 do
      if j >= k & j + 1 < retire_count then
        retire_queue[j] := retire_queue[j + 1];
      end;
    end;
    retire_count := retire_count - 1;
    undefine retire_queue[retire_count];
    found := false;
    for i: window_idx_t do
      if !found & i < window_count then
        if window[i].seq = s then
          assert window[i].state = WIN_SENT "retire notice for an entry that was never sent";
          window_remove(i);
          found := true;
        end;
      end;
    end;
    assert found "retire notice for no window entry";
  end;
end;

-- GC relocation of one programmed address

ruleset a: addr_t do
  rule "gc picks a source page"
    gc_left > 0 & gc_state = GC_IDLE & a != 0 & a < next_addr
  ==>
  begin
    gc_left := gc_left - 1;
    gc_source := a;
    gc_req.op := OP_LOOKUP;
    gc_req.src := SRC_GC;
    gc_req.lba := p2l[a];
    gc_req.new_value := 0;
    gc_req.expect_value := 0;
    gc_req.seq := 0;
    undefine gc_req.ref_old;
    undefine gc_req.ref_applied;
    gc_state := GC_LOOKUP;
  end;
end;

-- Arbiter: one source wins per acceptance

rule "mapc accepts from the front"
  front_count > 0 & can_accept(front_queue[0].lba)
==>
var r: map_req_t;
begin
  r := front_queue[0];
  for j: 0..FRONT_QUEUE_DEPTH-2 do
    front_queue[j] := front_queue[j + 1];
  end;
  undefine front_queue[FRONT_QUEUE_DEPTH - 1];
  front_count := front_count - 1;
  accept(r);
end;

rule "mapc accepts from the allocator"
  alloc_count > 0 & can_accept(alloc_queue[0].lba)
==>
var r: map_req_t;
begin
  r := alloc_queue[0];
  for j: 0..WINDOW_DEPTH-2 do
    alloc_queue[j] := alloc_queue[j + 1];
  end;
  undefine alloc_queue[WINDOW_DEPTH - 1];
  alloc_count := alloc_count - 1;
  accept(r);
end;

rule "mapc accepts from gc"
  (gc_state = GC_LOOKUP | gc_state = GC_COND) & can_accept(gc_req.lba)
==>
var r: map_req_t;
begin
  r := gc_req;
  if gc_state = GC_LOOKUP then
    gc_state := GC_WAIT_LOOKUP;
  else
    gc_state := GC_WAIT_COND;
  end;
  accept(r);
end;

-- DRAM channels, unordered against each other

ruleset m: mshr_t do
  rule "dram answers a line read"
    mshrs[m].state = MSHR_READ
  ==>
  begin
    mshrs[m].data := dram[mshrs[m].line];
    mshrs[m].failed := false;
    mshrs[m].state := MSHR_DATA;
  end;

  rule "dram answers a line read with an error"
    mshrs[m].state = MSHR_READ & read_errors_left > 0
  ==>
  begin
    read_errors_left := read_errors_left - 1;
    undefine mshrs[m].data;
    mshrs[m].failed := true;
    mshrs[m].state := MSHR_DATA;
  end;
end;

ruleset b: wb_t do
  rule "dram takes a write"
    wb[b].state = WB_WRITE
  ==>
  begin
    dram[wb[b].line] := wb[b].sent;
    wb[b].failed := false;
    wb[b].state := WB_RESP;
  end;

  rule "dram refuses a write"
    wb[b].state = WB_WRITE & write_errors_left > 0
  ==>
  begin
    write_errors_left := write_errors_left - 1;
    wb[b].failed := true;
    wb[b].state := WB_RESP;
  end;

  rule "mapc takes a write response"
    wb[b].state = WB_RESP
  ==>
  begin
    if (wb[b].failed & RULE_WRITE_ERROR_RETRY) | wb[b].again then
      -- write the newest data again, the entry stays the owner
      wb[b].sent := wb[b].data;
      wb[b].again := false;
      wb[b].failed := false;
      wb[b].state := WB_WRITE;
    else
      undefine wb[b];
      wb[b].state := WB_FREE;
    end;
  end;
end;

-- Fill, eviction and replay

ruleset m: mshr_t do
  ruleset v: way_t do
    rule "mapc fills a line"
      mshrs[m].state = MSHR_DATA & !mshrs[m].failed & victim_ok(v)
    ==>
    begin
      evict(v);
      install(v, mshrs[m].line, mshrs[m].data);
      undefine mshrs[m].data;
      mshrs[m].state := MSHR_REPLAY;
    end;
  end;

  rule "mapc takes a read error"
    mshrs[m].state = MSHR_DATA & mshrs[m].failed
  ==>
  begin
    if RULE_READ_ERROR_RETRY then
      mshrs[m].failed := false;
      mshrs[m].state := MSHR_READ;
    else
      -- report to every waiting requester and drop the list
      for k: replay_idx_t do
        if k < mshrs[m].count then
          respond_error(mshrs[m].list[k]);
        end;
      end;
      replay_used := replay_used - mshrs[m].count;
      free_mshr_entry(m);
    end;
  end;

  rule "mapc replays the head of a list"
    mshrs[m].state = MSHR_REPLAY
  ==>
  var w: 0..NUM_WAYS; r: map_req_t;
  begin
    w := hit_way(mshrs[m].line);
    if w = NUM_WAYS then
      error "replay found its line evicted";
    end;
    r := mshrs[m].list[0];
    for k: 0..REPLAY_DEPTH-2 do
      mshrs[m].list[k] := mshrs[m].list[k + 1];
    end;
    undefine mshrs[m].list[REPLAY_DEPTH - 1];
    mshrs[m].count := mshrs[m].count - 1;
    replay_used := replay_used - 1;
    if mshrs[m].count = 0 then
      free_mshr_entry(m);
    end;
    apply_req(w, r);
  end;
end;

-- Clean command

rule "clean starts"
  cleans_left > 0 & !clean_active
==>
begin
  cleans_left := cleans_left - 1;
  clean_active := true;
end;

ruleset w: way_t do
  rule "clean writes back a dirty line"
    clean_active & ways[w].valid & ways[w].dirty
    & (free_wb() != NUM_WB | (RULE_WB_MERGE & wb_of(ways[w].line) != NUM_WB))
  ==>
  begin
    push_writeback(ways[w].line, ways[w].data);
    ways[w].dirty := false;
  end;
end;

rule "clean finishes"
  clean_active & (forall w: way_t do !(ways[w].valid & ways[w].dirty) end)
  & (forall b: wb_t do wb[b].state = WB_FREE end)
==>
begin
  clean_active := false;
end;

-- Nothing left to do
rule "idle"
  quiescent()
==>
begin
end;

-- Ownership

invariant "one cache way per line"
  forall w1: way_t do forall w2: way_t do
    (w1 != w2 & ways[w1].valid & ways[w2].valid) -> ways[w1].line != ways[w2].line
  end end;

invariant "one write-back entry per line"
  forall b1: wb_t do forall b2: wb_t do
    (b1 != b2 & wb[b1].state != WB_FREE & wb[b2].state != WB_FREE) -> wb[b1].line != wb[b2].line
  end end;

invariant "owner copy holds every applied update"
  forall l: lba_t do owner_value(l) = applied_map[l] end;

invariant "a line being read is not held on chip"
  forall m: mshr_t do
    (mshrs[m].state = MSHR_READ | mshrs[m].state = MSHR_DATA)
    -> (hit_way(mshrs[m].line) = NUM_WAYS & wb_of(mshrs[m].line) = NUM_WB)
  end;

invariant "clean cache line matches DRAM or the write-back buffer"
  forall w: way_t do
    (ways[w].valid & !ways[w].dirty & wb_of(ways[w].line) = NUM_WB)
    -> ways[w].data = dram[ways[w].line]
  end;

-- Valid counts follow the applied (old, new) pairs

function mapped_count(a: addr_t): lba_cnt_t;
var n: lba_cnt_t;
begin
  n := 0;
  for l: lba_t do
    if applied_map[l] = a then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "valid counts match the map"
  forall a: addr_t do
    a != 0 -> valid_count[a] = mapped_count(a)
  end;

-- Host order and the GC race at rest

invariant "every LBA ends at its last host write or trim"
  quiescent() -> forall l: lba_t do origin_of(owner_value(l)) = host_map[l] end;

liveness "the model can always drain"
  quiescent();
