// Map cache issue stage

`include "mdn_assert.svh"

module mdn_mapc_issue
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,

    // New request
    input logic               req_valid_i,
    input map_op_e            req_op_i,
    input logic    [LbaW-1:0] req_lba_i,

    // Operations between issue and the array writes, oldest last
    input logic [          4:0] stage_valid_i,
    input op_t  [          4:0] stage_i,
    input logic                 s3_writer_i,
    input logic                 park_valid_i,
    input logic [LineAddrW-1:0] park_line_i,

    // Candidates
    input logic                       fill_valid_i,
    input logic        [MshrIdxW-1:0] fill_mshr_i,
    input logic        [ SetIdxW-1:0] fill_set_i,
    input replay_key_t                fill_key_i,
    input logic                       fill_error_i,
    input logic                       wbfill_valid_i,
    input logic        [MshrIdxW-1:0] wbfill_mshr_i,
    input logic        [ SetIdxW-1:0] wbfill_set_i,
    input replay_key_t                wbfill_key_i,
    input logic        [  WbIdxW-1:0] wbfill_wb_idx_i,
    input logic                       replay_valid_i,
    input logic        [MshrIdxW-1:0] replay_mshr_i,
    input logic        [ SetIdxW-1:0] replay_set_i,
    input replay_key_t                replay_key_i,
    input logic                       clean_walk_i,
    input logic        [ SetIdxW-1:0] clean_set_i,
    input logic                       clean_urgent_i,
    // Write-back entries held by pages still being programmed, and the ways that a fill of
    // each candidate's set can take without a write-back
    input logic                       wb_blocked_i,
    input logic        [   NumWb-1:0] wb_waits_i,
    input logic        [ NumWays-1:0] fill_spare_i,
    input logic        [ NumWays-1:0] wbfill_spare_i,

    // Clean pass: the walk is on, the ways of the fill candidates' sets that the walk has
    // visited and that must stay in the cache, entries of lines pushed after their visit, the
    // entries held by programs, and whether the candidate replay's line is from before the pass
    input logic                walking_i,
    input logic [ NumWays-1:0] fill_visited_i,
    input logic [ NumWays-1:0] wbfill_visited_i,
    input logic [ NumWays-1:0] fill_guard_i,
    input logic [ NumWays-1:0] wbfill_guard_i,
    input logic                late_busy_i,
    input logic [WbCountW-1:0] blocked_count_i,
    input logic                replay_prior_i,

    // Write-back entries offered to modifying requests of the arbiter, and the flags of the
    // new request
    input  logic req_resv_i,
    input  logic req_in_pass_i,
    input  logic req_gen_i,
    input  logic ask_take_i,
    input  logic ask_waiting_i,
    output logic copy_offer_o,
    output logic copy_room_o,

    // Resources
    input logic        [           LineAddrW-1:0] mshr_line_i      [Mshrs],
    input logic        [             WayIdxW-1:0] mshr_way_i       [Mshrs],
    input mshr_state_e                            mshr_state_i     [Mshrs],
    input logic        [              MshrIdxW:0] mshr_free_count_i,
    input logic        [        ReplayCountW-1:0] rq_count_i       [Mshrs],
    input logic        [            ReplayIdxW:0] rq_free_count_i,
    input logic        [            WbCountW-1:0] wb_free_count_i,
    input logic        [               NumWb-1:0] wb_done_i,
    input logic        [$clog2(RspDepth + 1)-1:0] rsp_count_i,
    input logic        [ $clog2(VcDepth + 1)-1:0] vc_count_i,
    input logic        [ $clog2(ArDepth + 1)-1:0] ar_count_i,

    // Chosen operation
    output logic                issue_valid_o,
    output logic                issue_fill_o,
    output logic                issue_replay_o,
    output logic                issue_req_o,
    output logic                issue_redirect_o,
    output logic [MshrIdxW-1:0] issue_mshr_o,
    output op_t                 issue_op_o
);

  // A set may have one operation between issue and the array writes
  function automatic logic set_busy(logic [SetIdxW-1:0] set, logic [2:0] valid,
                                    logic [2:0][SetIdxW-1:0] busy_sets);
    logic busy;
    busy = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      if (valid[stage] && busy_sets[stage] == set) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  function automatic logic [2:0] count_flags(logic [4:0] flags);
    logic [2:0] total;
    total = '0;
    for (int bit_idx = 0; bit_idx < 5; bit_idx++) begin
      total = total + 3'(flags[bit_idx]);
    end
    return total;
  endfunction

  logic issue_allowed;
  logic urgent;
  logic offer_q;
  logic [1:0] fifo_resv_q;
  logic offer_now;
  logic [3:0] resv_total;
  logic late_inflight;
  logic late_block;
  logic [NumWays-1:0] fill_avoid;
  logic [NumWays-1:0] fill_base;
  logic fill_stuck;
  logic [NumWays-1:0] wbfill_avoid;
  logic [NumWays-1:0] wbfill_base;
  logic wbfill_redirect;
  logic replay_copy;
  logic fill_keep;
  logic fill_bounce;
  logic wbfill_keep;
  logic [2:0][SetIdxW-1:0] busy_sets;
  logic park_blocks_req;
  logic fill_busy;
  logic wbfill_busy;
  logic replay_busy;
  logic req_busy;
  logic clean_set_busy;
  logic [2:0] rsp_inflight;
  logic [2:0] vc_inflight;
  logic [2:0] resv_inflight;
  logic [1:0] req_inflight;
  logic [2:0] ar_inflight;
  logic ar_room;
  logic fill_room;
  logic req_room;
  logic rsp_room;
  logic vc_room;
  logic wb_room;
  logic fill_wb_room;
  logic fifo_fill_busy;
  logic clean_busy_pipe;
  logic [LineAddrW-1:0] fill_line;
  logic [LineAddrW-1:0] wbfill_line;
  logic [LineAddrW-1:0] replay_line;
  logic [LineAddrW-1:0] req_line;
  replay_key_t fill_key;
  replay_key_t wbfill_key;
  replay_key_t replay_key;
  logic fill_ok;
  logic wbfill_ok;
  logic replay_ok;
  logic req_ok;
  logic clean_ok;
  logic wbfill_reuse;
  logic wbfill_peek;
  logic fill_last;
  logic wbfill_last;
  logic replay_last;
  logic [NumWays-1:0] fill_lock;
  logic [NumWays-1:0] wbfill_lock;
  logic issue_fill;
  logic issue_wbfill;
  logic issue_replay;
  logic issue_req;
  logic issue_clean;
  logic [MshrIdxW-1:0] issue_mshr;
  op_t issue_op;

  assign rsp_inflight = count_flags(
      {
        stage_valid_i[0] && stage_i[0].rsp,
        stage_valid_i[1] && stage_i[1].rsp,
        stage_valid_i[2] && stage_i[2].rsp,
        stage_valid_i[3] && stage_i[3].rsp,
        stage_valid_i[4] && stage_i[4].rsp
      }
  );
  assign vc_inflight = count_flags(
      {
        stage_valid_i[0] && stage_i[0].vc,
        stage_valid_i[1] && stage_i[1].vc,
        stage_valid_i[2] && stage_i[2].vc,
        stage_valid_i[3] && stage_i[3].vc,
        stage_valid_i[4] && stage_i[4].vc
      }
  );
  assign resv_inflight = count_flags(
      {
        stage_valid_i[0] && stage_i[0].wb_resv,
        stage_valid_i[1] && stage_i[1].wb_resv,
        stage_valid_i[2] && stage_i[2].wb_resv,
        stage_valid_i[3] && stage_i[3].wb_resv,
        1'b0
      }
  );
  assign req_inflight = 2'(stage_valid_i[0] && stage_i[0].kind == OPK_REQ)
                      + 2'(stage_valid_i[1] && stage_i[1].kind == OPK_REQ);

  assign rsp_room = (4'(rsp_count_i) + 4'(rsp_inflight)) < 4'(RspDepth);
  assign vc_room = (4'(vc_count_i) + 4'(vc_inflight)) < 4'(VcDepth);

  // Misses and failed fills in S1 and S2, and the parked miss, may each push a read address
  assign ar_inflight = 3'(stage_valid_i[0] && (stage_i[0].kind == OPK_REQ || stage_i[0].error))
                     + 3'(stage_valid_i[1] && (stage_i[1].kind == OPK_REQ || stage_i[1].error))
                     + 3'(park_valid_i);
  assign ar_room = (3'(ar_count_i) + ar_inflight) < 3'(ArDepth);

  // An entry that waits for a program to report is freed only by that report, and an entry
  // offered or held for a copy only once its request issues, which may wait behind new
  // requests. The walk is urgent only while some entry is neither, so that its step never
  // holds new requests for a report, and new requests still go ahead of it otherwise. Every
  // other entry frees without a report or a new fill.
  assign urgent = clean_urgent_i &&
      ((3'(blocked_count_i) + 3'(offer_q) + 3'(fifo_resv_q)) < 3'(NumWb));

  // Offer an entry to a modifying request that waits in the arbiter, one at a time and ahead
  // of the fills and clean steps. The request may be held in the arbiter's queue while the
  // walk is urgent, so a second offer would leave the urgent step no entry.
  assign offer_now = walking_i && ask_waiting_i && !urgent && !offer_q && (fifo_resv_q == '0) &&
      (3'(wb_free_count_i) > resv_inflight);
  assign resv_total = 4'(resv_inflight) + 4'(fifo_resv_q) + 4'(offer_q) + 4'(offer_now);
  assign wb_room = 4'(wb_free_count_i) > resv_total;

  // While the walk is urgent a fill leaves the last free write-back entry to its step, so the
  // step waits for one write response and not for the write-backs of every admitted fill
  assign fill_wb_room = 4'(wb_free_count_i) > resv_total + 4'(urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      fifo_resv_q <= '0;
    end else begin
      offer_q <= offer_now || (offer_q && !ask_take_i && ask_waiting_i && walking_i);
      fifo_resv_q <= fifo_resv_q + 2'(ask_take_i) - 2'(issue_req && req_resv_i);
    end
  end

  assign copy_offer_o = offer_q;
  assign copy_room_o = wb_room;

  // While the walk is on, one entry at a time may take a line that the walk has visited, which
  // may name pages accepted after the pass started. Other fills leave those lines in the cache,
  // so that such entries never hold both entries from the pass.
  assign late_inflight = (stage_valid_i[0] && stage_i[0].kind == OPK_FILL && stage_i[0].late)
                      || (stage_valid_i[1] && stage_i[1].kind == OPK_FILL && stage_i[1].late)
                      || (stage_valid_i[2] && stage_i[2].kind == OPK_FILL && stage_i[2].late)
                      || (stage_valid_i[3] && stage_i[3].kind == OPK_FILL && stage_i[3].late);
  assign late_block = walking_i && (late_busy_i || late_inflight);

  assign fifo_fill_busy = (stage_valid_i[0] && stage_i[0].kind == OPK_FILL && !stage_i[0].fill_wb)
                       || (stage_valid_i[1] && stage_i[1].kind == OPK_FILL && !stage_i[1].fill_wb)
                       || (stage_valid_i[2] && stage_i[2].kind == OPK_FILL && !stage_i[2].fill_wb)
                       || (stage_valid_i[3] && stage_i[3].kind == OPK_FILL && !stage_i[3].fill_wb);
  assign clean_busy_pipe = (stage_valid_i[0] && stage_i[0].kind == OPK_CLEAN)
                        || (stage_valid_i[1] && stage_i[1].kind == OPK_CLEAN)
                        || (stage_valid_i[2] && stage_i[2].kind == OPK_CLEAN);

  // Nothing issues over an array write of the operation three stages ahead
  assign issue_allowed = !init_i && !(stage_valid_i[2] && s3_writer_i);

  for (genvar stage = 0; stage < 3; stage++) begin : gen_busy
    assign busy_sets[stage] = set_of(stage_i[stage].line);
  end

  assign park_blocks_req = park_valid_i && set_of(park_line_i) == set_of(req_line);

  // Widen the MSHR table to the package size for the lock search, the missing entries free
  mshr_state_e lock_state[NumMshrs];
  logic [LineAddrW-1:0] lock_line[NumMshrs];
  logic [WayIdxW-1:0] lock_way[NumMshrs];

  for (genvar mshr = 0; mshr < NumMshrs; mshr++) begin : gen_lock_table
    if (mshr < Mshrs) begin : gen_used
      assign lock_state[mshr] = mshr_state_i[mshr];
      assign lock_line[mshr]  = mshr_line_i[mshr];
      assign lock_way[mshr]   = mshr_way_i[mshr];
    end else begin : gen_unused
      assign lock_state[mshr] = MSHR_FREE;
      assign lock_line[mshr]  = '0;
      assign lock_way[mshr]   = '0;
    end
  end

  // The set of a fill comes from the fill queue, which keeps the wide select off the set compares
  assign fill_line = {tag_of(mshr_line_i[fill_mshr_i]), fill_set_i};
  assign fill_key = fill_key_i;
  assign wbfill_line = {tag_of(mshr_line_i[wbfill_mshr_i]), wbfill_set_i};
  assign wbfill_key = wbfill_key_i;
  assign replay_line = {tag_of(mshr_line_i[replay_mshr_i]), replay_set_i};
  assign replay_key = replay_key_i;
  assign req_line = req_lba_i[LbaW-1:EntryIdxW];
  assign wbfill_reuse = wb_done_i[wbfill_wb_idx_i];
  assign fill_lock = locked_ways(set_of(fill_line), lock_state, lock_line, lock_way);
  assign wbfill_lock = locked_ways(set_of(wbfill_line), lock_state, lock_line, lock_way);

  assign fill_busy = set_busy(set_of(fill_line), stage_valid_i[2:0], busy_sets);
  assign wbfill_busy = set_busy(set_of(wbfill_line), stage_valid_i[2:0], busy_sets);
  assign replay_busy = set_busy(set_of(replay_line), stage_valid_i[2:0], busy_sets);
  assign req_busy = set_busy(set_of(req_line), stage_valid_i[2:0], busy_sets) || park_blocks_req;
  assign clean_set_busy = set_busy(clean_set_i, stage_valid_i[2:0], busy_sets);

  // Decide per candidate whether it is the last request of its list, beside the choice
  assign fill_last = (rq_count_i[fill_mshr_i] == ReplayCountW'(1));
  assign wbfill_last = (rq_count_i[wbfill_mshr_i] == ReplayCountW'(1));
  assign replay_last = (rq_count_i[replay_mshr_i] == ReplayCountW'(1));

  // Ways a fill may take: not locked, and no dirty line that the pass keeps in the cache
  assign fill_avoid = (fill_guard_i | (late_block ? fill_visited_i : '0)) & ~fill_spare_i;
  assign fill_base = ~fill_lock & ~fill_avoid;
  assign fill_stuck = (fill_base == '0) && (fill_lock != '1);
  assign wbfill_avoid = (wbfill_guard_i | (late_block ? wbfill_visited_i : '0)) & ~wbfill_spare_i;
  assign wbfill_base = ~wbfill_lock & ~wbfill_avoid;

  // While an entry is held by a program, a fill with no entry of its own takes a way that needs
  // no write-back. With none in its set, the line goes back to DRAM and is read again, so that
  // no fill waits at the head of the fill queue, which would stop the shared read channel. The
  // same holds for a fill whose unlocked ways the pass all keeps.
  assign fill_keep = wb_blocked_i && !fill_wb_room && ((fill_spare_i & ~fill_lock) != '0);
  assign fill_bounce = !fill_error_i && ((wb_blocked_i && !fill_wb_room && !fill_keep) ||
      fill_stuck);
  assign wbfill_keep = wb_blocked_i && !wbfill_reuse && !fill_wb_room &&
      ((wbfill_spare_i & ~wbfill_lock) != '0);

  // A fill from a written entry whose unlocked ways the pass all keeps reads its line from
  // DRAM instead, which frees the entry. Otherwise the entry could wait for the fill, and the
  // fill for a report.
  assign wbfill_redirect = !wbfill_peek && wbfill_reuse && (wbfill_base == '0) &&
      (wbfill_lock != '1);

  // A failed line read only goes back to DRAM, so it needs a read address slot alone
  assign fill_room = (fill_error_i || fill_bounce) ? ar_room :
      (rsp_room && (fill_key.op == MAP_LOOKUP || vc_room) && (fill_wb_room || fill_keep) &&
       fill_base != '0);
  assign fill_ok = fill_valid_i && !fifo_fill_busy && !fill_busy && fill_room;
  // A line that waits in an entry for a report is not installed, so that no newer entry joins it
  // before it has been written. A lookup at the head of its list is answered from the entry, and
  // an update waits there with the requests behind it.
  assign wbfill_peek = wb_waits_i[wbfill_wb_idx_i];
  assign wbfill_ok = wbfill_valid_i && !wbfill_busy && (wbfill_redirect ? ar_room :
      (rsp_room && (wbfill_peek ? wbfill_key.op == MAP_LOOKUP :
      ((wbfill_key.op == MAP_LOOKUP || vc_room) &&
      (wbfill_reuse || fill_wb_room || wbfill_keep) && wbfill_base != '0))));
  // A modifying replay of a line installed before the pass may copy it, so it takes an entry
  assign replay_copy = walking_i && replay_prior_i && (replay_key.op != MAP_LOOKUP);
  assign replay_ok = replay_valid_i && !replay_busy && rsp_room &&
      (replay_key.op == MAP_LOOKUP || vc_room) && (!replay_copy || wb_room);
  assign req_room = rsp_room && ar_room && (req_op_i == MAP_LOOKUP || vc_room) &&
      ((MshrIdxW + 1)'(req_inflight) < mshr_free_count_i + (MshrIdxW + 1)'(!park_valid_i)) &&
      ((ReplayIdxW + 1)'(req_inflight) < rq_free_count_i);
  // Keep new requests out while the walk is urgent, so only fills and replays go ahead of it
  assign req_ok = req_valid_i && !req_busy && req_room && !urgent;
  assign clean_ok = clean_walk_i && !clean_busy_pipe && !clean_set_busy && wb_room;

  // Fills first, then replays, then new requests, then the clean walk
  always_comb begin
    issue_fill = 1'b0;
    issue_wbfill = 1'b0;
    issue_replay = 1'b0;
    issue_req = 1'b0;
    issue_clean = 1'b0;
    if (issue_allowed) begin
      if (fill_ok) begin
        issue_fill = 1'b1;
      end else if (wbfill_ok) begin
        issue_wbfill = 1'b1;
      end else if (replay_ok) begin
        issue_replay = 1'b1;
      end else if (req_ok) begin
        issue_req = 1'b1;
      end else if (clean_ok) begin
        issue_clean = 1'b1;
      end
    end
  end

  assign issue_valid_o = issue_fill || issue_wbfill || issue_replay || issue_req || issue_clean;
  assign issue_fill_o = (issue_fill && !fill_error_i && !fill_bounce) ||
      (issue_wbfill && !wbfill_redirect);
  assign issue_redirect_o = issue_wbfill && wbfill_redirect;
  assign issue_replay_o = issue_replay;
  assign issue_req_o = issue_req;
  assign issue_mshr_o = issue_mshr;
  assign issue_op_o = issue_op;

  // Build the token
  always_comb begin
    issue_op   = '0;
    issue_mshr = '0;
    if (issue_fill) begin
      issue_mshr = fill_mshr_i;
      issue_op.kind = OPK_FILL;
      issue_op.op = fill_key.op;
      issue_op.line = fill_line;
      issue_op.entry_idx = fill_key.entry_idx;
      issue_op.gen = fill_key.gen;
      issue_op.error = fill_error_i || fill_bounce;
      issue_op.bounce = fill_bounce;
      issue_op.keep_dirty = fill_keep && !fill_error_i;
      issue_op.wb_resv = !fill_error_i && !fill_bounce && !fill_keep;
      issue_op.rsp = !fill_error_i && !fill_bounce;
      issue_op.late = !fill_error_i && !fill_bounce && !late_block;
      issue_op.allowed = fill_base & (fill_keep ? fill_spare_i : '1);
    end else if (issue_wbfill) begin
      issue_mshr = wbfill_mshr_i;
      issue_op.kind = OPK_FILL;
      issue_op.op = wbfill_key.op;
      issue_op.line = wbfill_line;
      issue_op.entry_idx = wbfill_key.entry_idx;
      issue_op.gen = wbfill_key.gen;
      issue_op.fill_wb = 1'b1;
      issue_op.wb_idx = wbfill_wb_idx_i;
      if (wbfill_redirect) begin
        issue_op.error  = 1'b1;
        issue_op.bounce = 1'b1;
      end else begin
        issue_op.wb_reuse = wbfill_reuse && !wbfill_peek;
        issue_op.keep_dirty = wbfill_keep && !wbfill_peek;
        issue_op.wb_resv = !wbfill_reuse && !wbfill_keep && !wbfill_peek;
        issue_op.peek = wbfill_peek;
        issue_op.rsp = 1'b1;
        issue_op.late = !wbfill_peek && !late_block;
        issue_op.allowed = wbfill_base & (wbfill_keep ? wbfill_spare_i : '1);
      end
    end else if (issue_replay) begin
      issue_mshr = replay_mshr_i;
      issue_op.kind = OPK_REPLAY;
      issue_op.op = replay_key.op;
      issue_op.line = replay_line;
      issue_op.entry_idx = replay_key.entry_idx;
      issue_op.gen = replay_key.gen;
      issue_op.wb_resv = replay_copy;
      issue_op.in_pass = walking_i;
      issue_op.rsp = 1'b1;
    end else if (issue_req) begin
      issue_op.kind = OPK_REQ;
      issue_op.op = req_op_i;
      issue_op.line = req_line;
      issue_op.entry_idx = req_lba_i[EntryIdxW-1:0];
      issue_op.wb_resv = req_resv_i;
      issue_op.in_pass = req_in_pass_i;
      issue_op.gen = req_gen_i;
      issue_op.rsp = 1'b1;
    end else begin
      issue_op.kind = OPK_CLEAN;
      issue_op.op = MAP_LOOKUP;
      issue_op.line = LineAddrW'(clean_set_i);
      issue_op.wb_resv = 1'b1;
    end
    issue_op.mshr = issue_mshr;
    issue_op.last = (issue_fill && fill_last) || (issue_wbfill && !wbfill_redirect && wbfill_last) ||
        (issue_replay && replay_last);
    issue_op.vc = issue_op.rsp && (issue_op.op != MAP_LOOKUP);
  end

  // ---------------------------------------------------------------------------

  `MDN_ASSERT(mdn_mapc_issue_one, $onehot0({issue_fill, issue_wbfill, issue_replay, issue_req,
                                            issue_clean}))
  `MDN_ASSERT(mdn_mapc_issue_not_in_init, init_i |-> !issue_valid_o)
  `MDN_ASSERT(mdn_mapc_issue_retry_quiet, issue_op.error |-> !issue_op.rsp && !issue_op.wb_resv)
  `MDN_ASSERT_KNOWN(mdn_mapc_issue_known, {issue_valid_o, issue_req_o})
  `MDN_ASSERT(mdn_mapc_issue_urgent_walk, urgent |-> clean_walk_i && !issue_req)
  `MDN_ASSERT(mdn_mapc_issue_bounce_blocked,
              issue_valid_o && issue_op.bounce && !issue_op.fill_wb |-> wb_blocked_i || fill_stuck)
  `MDN_ASSERT(mdn_mapc_issue_redirect_done, issue_redirect_o |-> wb_done_i[wbfill_wb_idx_i])
  `MDN_ASSERT(mdn_mapc_issue_offer_taken, ask_take_i |-> offer_q)
  `MDN_ASSERT(mdn_mapc_issue_resv_queued, issue_req && req_resv_i |-> fifo_resv_q != '0)
  `MDN_ASSERT(mdn_mapc_issue_resv_range, fifo_resv_q <= 2'd1)
  `MDN_ASSERT(mdn_mapc_issue_late_one,
              late_block && issue_valid_o && issue_op.kind == OPK_FILL |-> !issue_op.late)
  `MDN_COVER(mdn_mapc_issue_cover_offer, offer_now)
  `MDN_COVER(mdn_mapc_issue_cover_stuck, fill_valid_i && fill_stuck && !fill_error_i)
  `MDN_COVER(mdn_mapc_issue_cover_redirect, issue_redirect_o)
  `MDN_COVER(mdn_mapc_issue_cover_replay_copy, issue_replay && replay_copy)
  `MDN_ASSERT(
      mdn_mapc_issue_peek_lookup,
      issue_valid_o && issue_op.peek |-> issue_op.op == MAP_LOOKUP && issue_op.kind == OPK_FILL && issue_op.fill_wb)
  `MDN_COVER(mdn_mapc_issue_cover_peek, issue_valid_o && issue_op.peek && !issue_op.last)
  `MDN_COVER(mdn_mapc_issue_cover_keep, issue_valid_o && issue_op.keep_dirty)
  `MDN_COVER(mdn_mapc_issue_cover_bounce, issue_valid_o && issue_op.bounce)
  `MDN_COVER(mdn_mapc_issue_cover_urgent, clean_urgent_i && req_valid_i && !req_busy && req_room)

`ifdef MDN_ASSERTIONS_ON
  // Leave an urgent step the last free write-back entry
  logic issue_takes_entry;

  assign issue_takes_entry = issue_valid_o && issue_op.kind == OPK_FILL && issue_op.wb_resv;

  `MDN_ASSERT(mdn_mapc_issue_urgent_entry,
              urgent && issue_takes_entry |-> 3'(wb_free_count_i) > resv_inflight + 3'd1)
  `MDN_COVER(mdn_mapc_issue_cover_entry_kept,
             clean_urgent_i && fill_valid_i && !fill_error_i && wb_room && !fill_wb_room)
`endif

endmodule
