-- Map cache pipeline, cycle by cycle

-- Geometry: one set of two ways, three lines of two entries
const
  NUM_WAYS: 2;
  NUM_LINES: 3;
  LINE_ENTRIES: 2;
  NUM_LBAS: 6;
  NUM_MSHRS: 2;
  NUM_WB: 2;
  REPLAY_DEPTH: 3;

  -- Stimulus: LBAs used (bit per LBA) and request budget
  HOST_LBA_MASK: 23;
  REQUEST_BUDGET: 4;

  NUM_VALUES: REQUEST_BUDGET;

  -- Design rules added after counterexamples (run.sh clears each in turn)
  RULE_MSHR_BEFORE_HIT: true;
  RULE_REPLAY_WAY_LOCK: true;
  RULE_WB_MERGE: true;
  RULE_WB_STALL: true;
  RULE_TAG_FORWARD: true;
  RULE_MSHR_FREE_LATE: true;
  RULE_ISSUE_RESERVE: true;
  RULE_WB_PIN: true;

type
  lba_t: 0..NUM_LBAS-1;
  line_t: 0..NUM_LINES-1;
  entry_t: 0..LINE_ENTRIES-1;
  way_t: 0..NUM_WAYS-1;
  mshr_t: 0..NUM_MSHRS-1;
  wb_t: 0..NUM_WB-1;
  value_t: 0..NUM_VALUES;
  replay_idx_t: 0..REPLAY_DEPTH-1;
  replay_cnt_t: 0..REPLAY_DEPTH;

  line_data_t: array [entry_t] of value_t;

  op_t: enum { OP_LOOKUP, OP_UPDATE };

  map_req_t: record
    op: op_t;
    lba: lba_t;
    new_value: value_t;
    ref_old: value_t;
  end;

  tag_entry_t: record
    valid: boolean;
    dirty: boolean;
    line: line_t;
  end;

  mshr_state_t: enum { MSHR_FREE, MSHR_READ, MSHR_DATA, MSHR_FILL, MSHR_REPLAY };

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    data: line_data_t;
    count: replay_cnt_t;
    list: array [replay_idx_t] of map_req_t;
  end;

  wb_state_t: enum { WB_FREE, WB_WRITE, WB_HELD };

  wb_entry_t: record
    state: wb_state_t;
    line: line_t;
    data: line_data_t;
    sent: line_data_t;
    again: boolean;
  end;

  tag_view_t: array [way_t] of tag_entry_t;
  wb_view_t: array [wb_t] of wb_entry_t;

  -- tag stage register
  tag_kind_t: enum { TAG_EMPTY, TAG_REQUEST, TAG_REPLAY, TAG_FILL };

  tag_stage_t: record
    kind: tag_kind_t;
    req: map_req_t;
    mshr: mshr_t;
  end;

  -- data stage register
  data_kind_t: enum { DATA_EMPTY, DATA_HIT, DATA_FILL, DATA_REINSTALL, DATA_IN_WB };

  data_stage_t: record
    kind: data_kind_t;
    req: map_req_t;
    way: way_t;
    mshr: mshr_t;
    wb: wb_t;
  end;

  in_kind_t: enum { IN_NONE, IN_LOOKUP, IN_UPDATE };

var
  requests_left: 0..REQUEST_BUDGET;
  next_value: 1..NUM_VALUES+1;
  accepted_map: array [lba_t] of value_t;
  applied_map: array [lba_t] of value_t;
  answered: 0..REQUEST_BUDGET;

  tags: tag_view_t;
  data: array [way_t] of line_data_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  replay_used: replay_cnt_t;
  wb: wb_view_t;
  tag_stage: tag_stage_t;
  data_stage: data_stage_t;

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

function hit_way(t: tag_view_t; line: line_t): 0..NUM_WAYS;
begin
  for w: way_t do
    if t[w].valid & t[w].line = line then
      return w;
    end;
  end;
  return NUM_WAYS;
end;

function wb_of(v: wb_view_t; line: line_t): 0..NUM_WB;
begin
  for b: wb_t do
    if v[b].state != WB_FREE & v[b].line = line then
      return b;
    end;
  end;
  return NUM_WB;
end;

function free_wb(v: wb_view_t): 0..NUM_WB;
begin
  for b: wb_t do
    if v[b].state = WB_FREE then
      return b;
    end;
  end;
  return NUM_WB;
end;

function free_wb_count(): 0..NUM_WB;
var n: 0..NUM_WB;
begin
  n := 0;
  for b: wb_t do
    if wb[b].state = WB_FREE then
      n := n + 1;
    end;
  end;
  return n;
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

function owner_value(lba: lba_t): value_t;
var w: 0..NUM_WAYS; b: 0..NUM_WB;
begin
  w := hit_way(tags, line_of(lba));
  if w != NUM_WAYS then
    return data[w][entry_of(lba)];
  end;
  b := wb_of(wb, line_of(lba));
  if b != NUM_WB then
    return wb[b].data[entry_of(lba)];
  end;
  return dram[line_of(lba)][entry_of(lba)];
end;

function way_usable(t: tag_view_t; w: way_t): boolean;
begin
  if !RULE_REPLAY_WAY_LOCK | !t[w].valid then
    return true;
  end;
  return mshr_of(t[w].line) = NUM_MSHRS;
end;

-- Offered way if the design may take it, else the first usable one
function pick_victim(t: tag_view_t; offered: way_t): 0..NUM_WAYS;
begin
  if way_usable(t, offered) then
    return offered;
  end;
  for w: way_t do
    if way_usable(t, w) then
      return w;
    end;
  end;
  return NUM_WAYS;
end;

procedure free_mshr_entry(m: mshr_t);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
  mshrs[m].count := 0;
end;

procedure push_writeback(line: line_t; d: line_data_t);
var b: 0..NUM_WB;
begin
  b := NUM_WB;
  if RULE_WB_MERGE then
    b := wb_of(wb, line);
  end;
  if b != NUM_WB then
    wb[b].data := d;
    if wb[b].state = WB_HELD then
      wb[b].state := WB_WRITE;
      wb[b].sent := d;
    else
      wb[b].again := true;
    end;
  else
    b := free_wb(wb);
    if b = NUM_WB then
      error "write-back buffer overflow";
    end;
    wb[b].state := WB_WRITE;
    wb[b].line := line;
    wb[b].data := d;
    wb[b].sent := d;
    wb[b].again := false;
  end;
end;

-- Evict a way at the data stage, reading its dirty bit and data there
procedure evict(w: way_t);
begin
  if tags[w].valid & tags[w].dirty then
    push_writeback(tags[w].line, data[w]);
  end;
  undefine tags[w];
  tags[w].valid := false;
  tags[w].dirty := false;
  undefine data[w];
end;

procedure install(w: way_t; line: line_t; d: line_data_t);
begin
  tags[w].valid := true;
  tags[w].dirty := false;
  tags[w].line := line;
  data[w] := d;
end;

procedure apply_req(w: way_t; r: map_req_t);
var e: entry_t; old: value_t;
begin
  if !(tags[w].valid & tags[w].line = line_of(r.lba)) then
    error "data stage works on a way that does not hold its line";
  end;
  e := entry_of(r.lba);
  old := data[w][e];
  assert old = r.ref_old "response old entry differs from the acceptance-order reference";
  if r.op = OP_UPDATE then
    data[w][e] := r.new_value;
    tags[w].dirty := true;
    applied_map[r.lba] := r.new_value;
  end;
  answered := answered + 1;
end;

procedure append_replay(m: mshr_t; r: map_req_t);
begin
  if mshrs[m].count = REPLAY_DEPTH | replay_used = REPLAY_DEPTH then
    error "replay queue overflow";
  end;
  mshrs[m].list[mshrs[m].count] := r;
  mshrs[m].count := mshrs[m].count + 1;
  replay_used := replay_used + 1;
end;

function ops_in_flight(): 0..2;
var n: 0..2;
begin
  n := 0;
  if tag_stage.kind != TAG_EMPTY then
    n := n + 1;
  end;
  if data_stage.kind != DATA_EMPTY then
    n := n + 1;
  end;
  return n;
end;

-- Issue stalls: MSHRs or replay queue full, and the write-back room check
function free_mshr_count(): 0..NUM_MSHRS;
var n: 0..NUM_MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function input_stalled(): boolean;
var reserved: 0..1;
begin
  reserved := 0;
  if RULE_ISSUE_RESERVE & tag_stage.kind = TAG_REQUEST then
    -- the request in the tag stage may still take an MSHR and a replay slot
    reserved := 1;
  end;
  if free_mshr_count() <= reserved | replay_used + reserved >= REPLAY_DEPTH then
    return true;
  end;
  return RULE_WB_STALL & free_wb_count() <= ops_in_flight();
end;

function fill_stalled(): boolean;
begin
  return RULE_WB_STALL & free_wb_count() <= ops_in_flight();
end;

-- One clock edge

procedure clock(in_kind: in_kind_t; in_lba: lba_t; read_ret: 0..NUM_MSHRS; write_ret: 0..NUM_WB; victim: way_t);
var
  tag_view: tag_view_t;
  wb_view: wb_view_t;
  mshr_start: array [mshr_t] of mshr_entry_t;
  next_tag: tag_stage_t;
  next_data: data_stage_t;
  r: map_req_t;
  w: 0..NUM_WAYS;
  m: 0..NUM_MSHRS;
  b: 0..NUM_WB;
  issued: boolean;
  popped: 0..NUM_MSHRS;
  popped_count: replay_cnt_t;
  fill_ok: boolean;
  v: 0..NUM_WAYS;
  install_data: line_data_t;
begin
  fill_ok := !fill_stalled();
  -- keep start-of-cycle copies for the stages that read before the edge
  tag_view := tags;
  wb_view := wb;
  mshr_start := mshrs;
  undefine next_tag;
  next_tag.kind := TAG_EMPTY;
  undefine next_data;
  next_data.kind := DATA_EMPTY;

  -- data stage
  switch data_stage.kind
  case DATA_HIT:
    apply_req(data_stage.way, data_stage.req);
  case DATA_FILL:
    m := data_stage.mshr;
    evict(data_stage.way);
    install(data_stage.way, mshrs[m].line, mshrs[m].data);
    undefine mshrs[m].data;
    mshrs[m].state := MSHR_REPLAY;
  case DATA_REINSTALL:
    b := data_stage.wb;
    if !(wb[b].state != WB_FREE & wb[b].line = line_of(data_stage.req.lba)) then
      error "reinstall from a write-back entry that has gone";
    end;
    r := data_stage.req;
    install_data := wb[b].data;
    if wb[b].state = WB_HELD then
      undefine wb[b];
      wb[b].state := WB_FREE;
    end;
    evict(data_stage.way);
    install(data_stage.way, line_of(r.lba), install_data);
    apply_req(data_stage.way, r);
  case DATA_IN_WB:
    b := data_stage.wb;
    if !(wb[b].state != WB_FREE & wb[b].line = line_of(data_stage.req.lba)) then
      error "write-back entry has gone before it served a request";
    end;
    r := data_stage.req;
    assert wb[b].data[entry_of(r.lba)] = r.ref_old "response old entry differs from the acceptance-order reference";
    if r.op = OP_UPDATE then
      wb[b].data[entry_of(r.lba)] := r.new_value;
      wb[b].again := true;
      applied_map[r.lba] := r.new_value;
    end;
    if wb[b].state = WB_HELD then
      if wb[b].again then
        wb[b].state := WB_WRITE;
        wb[b].sent := wb[b].data;
        wb[b].again := false;
      else
        undefine wb[b];
        wb[b].state := WB_FREE;
      end;
    end;
    answered := answered + 1;
  else
  end;

  if RULE_TAG_FORWARD then
    -- tag and write-back addresses written above are seen by the tag stage
    tag_view := tags;
    wb_view := wb;
  end;

  -- tag stage
  switch tag_stage.kind
  case TAG_REQUEST:
    r := tag_stage.req;
    w := hit_way(tag_view, line_of(r.lba));
    m := mshr_of(line_of(r.lba));
    b := wb_of(wb_view, line_of(r.lba));
    if RULE_MSHR_BEFORE_HIT & m != NUM_MSHRS then
      append_replay(m, r);
    elsif w != NUM_WAYS then
      next_data.kind := DATA_HIT;
      next_data.req := r;
      next_data.way := w;
    elsif m != NUM_MSHRS then
      append_replay(m, r);
    elsif b != NUM_WB then
      v := pick_victim(tag_view, victim);
      if v = NUM_WAYS then
        -- every way is locked by a running replay, so serve inside the entry
        next_data.kind := DATA_IN_WB;
      else
        next_data.kind := DATA_REINSTALL;
        next_data.way := v;
      end;
      next_data.req := r;
      next_data.wb := b;
    else
      m := free_mshr();
      if m = NUM_MSHRS then
        error "MSHR overflow";
      end;
      mshrs[m].state := MSHR_READ;
      mshrs[m].line := line_of(r.lba);
      mshrs[m].count := 0;
      append_replay(m, r);
    end;
  case TAG_REPLAY:
    r := tag_stage.req;
    w := hit_way(tag_view, line_of(r.lba));
    if w = NUM_WAYS then
      error "replay found its line evicted";
    end;
    next_data.kind := DATA_HIT;
    next_data.req := r;
    next_data.way := w;
  case TAG_FILL:
    v := pick_victim(tag_view, victim);
    if v = NUM_WAYS then
      error "fill found every way locked";
    end;
    next_data.kind := DATA_FILL;
    next_data.way := v;
    next_data.mshr := tag_stage.mshr;
  else
  end;

  -- issue stage: fill, then replay, then new input
  issued := false;
  popped := NUM_MSHRS;
  for k: mshr_t do
    if !issued & mshr_start[k].state = MSHR_DATA & fill_ok then
      mshrs[k].state := MSHR_FILL;
      next_tag.kind := TAG_FILL;
      next_tag.mshr := k;
      issued := true;
    end;
  end;
  for k: mshr_t do
    if !issued & mshr_start[k].state = MSHR_REPLAY & mshr_start[k].count > 0 then
      next_tag.kind := TAG_REPLAY;
      next_tag.req := mshrs[k].list[0];
      next_tag.mshr := k;
      popped := k;
      popped_count := mshr_start[k].count;
      issued := true;
    end;
  end;
  if popped != NUM_MSHRS then
    for j: 0..REPLAY_DEPTH-2 do
      if j + 1 < mshrs[popped].count then
        mshrs[popped].list[j] := mshrs[popped].list[j + 1];
      end;
    end;
    mshrs[popped].count := mshrs[popped].count - 1;
    undefine mshrs[popped].list[mshrs[popped].count];
    replay_used := replay_used - 1;
    if RULE_MSHR_FREE_LATE then
      if mshrs[popped].count = 0 then
        free_mshr_entry(popped);
      end;
    else
      -- frees on the pop of the entry that was last at the start of the cycle
      if popped_count = 1 then
        replay_used := replay_used - mshrs[popped].count;
        free_mshr_entry(popped);
      end;
    end;
  end;

  if in_kind != IN_NONE then
    assert !issued "issue slot taken twice";
    r.lba := in_lba;
    r.ref_old := accepted_map[in_lba];
    if in_kind = IN_UPDATE then
      r.op := OP_UPDATE;
      r.new_value := next_value;
      next_value := next_value + 1;
      accepted_map[in_lba] := r.new_value;
    else
      r.op := OP_LOOKUP;
      r.new_value := 0;
    end;
    next_tag.kind := TAG_REQUEST;
    next_tag.req := r;
    requests_left := requests_left - 1;
  end;

  -- DRAM read data and write responses
  if read_ret != NUM_MSHRS then
    mshrs[read_ret].data := dram[mshrs[read_ret].line];
    mshrs[read_ret].state := MSHR_DATA;
  end;
  if write_ret != NUM_WB then
    dram[wb[write_ret].line] := wb[write_ret].sent;
    if wb[write_ret].again then
      wb[write_ret].sent := wb[write_ret].data;
      wb[write_ret].again := false;
    elsif RULE_WB_PIN & (next_data.kind = DATA_REINSTALL | next_data.kind = DATA_IN_WB)
          & next_data.wb = write_ret then
      -- a request matched this entry in the tag stage, so hold it for the data stage
      wb[write_ret].state := WB_HELD;
    else
      undefine wb[write_ret];
      wb[write_ret].state := WB_FREE;
    end;
  end;

  tag_stage := next_tag;
  data_stage := next_data;
end;

-- Whether this cycle's issue slot is free for a new request
function issue_free(): boolean;
begin
  for k: mshr_t do
    if mshrs[k].state = MSHR_DATA & !fill_stalled() then
      return false;
    end;
    if mshrs[k].state = MSHR_REPLAY & mshrs[k].count > 0 then
      return false;
    end;
  end;
  return !input_stalled();
end;

function quiescent(): boolean;
begin
  return tag_stage.kind = TAG_EMPTY & data_stage.kind = DATA_EMPTY
    & (forall m: mshr_t do mshrs[m].state = MSHR_FREE end)
    & (forall b: wb_t do wb[b].state = WB_FREE end);
end;

startstate "reset"
begin
  requests_left := REQUEST_BUDGET;
  next_value := 1;
  answered := 0;
  for l: lba_t do
    accepted_map[l] := 0;
    applied_map[l] := 0;
  end;
  for w: way_t do
    undefine tags[w];
    tags[w].valid := false;
    tags[w].dirty := false;
    undefine data[w];
  end;
  for m: mshr_t do
    free_mshr_entry(m);
  end;
  replay_used := 0;
  for b: wb_t do
    undefine wb[b];
    wb[b].state := WB_FREE;
  end;
  undefine tag_stage;
  tag_stage.kind := TAG_EMPTY;
  undefine data_stage;
  data_stage.kind := DATA_EMPTY;
  for l: line_t do
    for e: entry_t do
      dram[l][e] := 0;
    end;
  end;
end;

-- Each rule is one clock edge with one choice of inputs

ruleset in_kind: in_kind_t; in_lba: lba_t; read_ret: 0..NUM_MSHRS; write_ret: 0..NUM_WB; victim: way_t do
  rule "clock"
    (in_kind = IN_NONE -> in_lba = 0)
    & (in_kind != IN_NONE -> (requests_left > 0 & host_lba(in_lba) & issue_free()))
    & (read_ret != NUM_MSHRS -> mshrs[read_ret].state = MSHR_READ)
    & (write_ret != NUM_WB -> wb[write_ret].state = WB_WRITE)
    -- the victim input matters only where a way is chosen
    & (tag_stage.kind != TAG_FILL & tag_stage.kind != TAG_REQUEST -> victim = 0)
  ==>
  begin
    clock(in_kind, in_lba, read_ret, write_ret, victim);
  end;
end;

-- Ownership

invariant "one cache way per line"
  forall w1: way_t do forall w2: way_t do
    (w1 != w2 & tags[w1].valid & tags[w2].valid) -> tags[w1].line != tags[w2].line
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
    -> (hit_way(tags, mshrs[m].line) = NUM_WAYS & wb_of(wb, mshrs[m].line) = NUM_WB)
  end;

invariant "replay count matches the lists"
  replay_used = (mshrs[0].count + mshrs[1].count);

-- Every request is answered and the tables drain

invariant "every request answered at rest"
  quiescent() -> answered = REQUEST_BUDGET - requests_left;

liveness "the pipeline can always drain"
  quiescent();
