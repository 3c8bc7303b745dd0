// Map cache miss status registers

`include "mdn_assert.svh"

module mdn_mapc_mshr
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    // Line compare of the tag stage
    input logic [LineAddrW-1:0] cmp_line_i,
    output logic [Mshrs-1:0] cmp_match_o,

    // Allocation of a new miss
    input  logic                 alloc_valid_i,
    input  logic [ MshrIdxW-1:0] alloc_idx_i,
    input  logic [LineAddrW-1:0] alloc_line_i,
    input  logic                 alloc_from_wb_i,
    input  logic [   WbIdxW-1:0] alloc_wb_idx_i,
    output logic                 free_valid_o,
    output logic [ MshrIdxW-1:0] free_idx_o,
    output logic [   MshrIdxW:0] free_count_o,

    // Fill issued: the MSHR is freed with its last request, else waits for the way
    input logic                fill_valid_i,
    input logic [MshrIdxW-1:0] fill_mshr_i,
    input logic                fill_last_i,
    input logic                fill_peek_i,

    // Line installed with requests left to replay
    input logic                install_valid_i,
    input logic [MshrIdxW-1:0] install_mshr_i,
    input logic [ WayIdxW-1:0] install_way_i,

    // Replay issued
    input logic                replay_valid_i,
    input logic [MshrIdxW-1:0] replay_mshr_i,
    input logic                replay_last_i,
    input logic                replay_modify_i,

    // Fill from a written entry sent to DRAM instead
    input logic                redirect_i,
    input logic [MshrIdxW-1:0] redirect_mshr_i,

    // Clean pass: lines installed before it started may need a copy, for which a replay needs a
    // write-back entry
    input logic pass_start_i,
    input logic walking_i,
    input logic copy_room_i,

    // First request of each list, kept with the candidates
    input replay_key_t head_key_i[Mshrs],

    // Candidates for the issue stage
    input  logic        [   NumWb-1:0] wb_waits_i,
    output logic                       wbfill_valid_o,
    output logic        [MshrIdxW-1:0] wbfill_mshr_o,
    output logic        [ SetIdxW-1:0] wbfill_set_o,
    output replay_key_t                wbfill_key_o,
    output logic        [  WbIdxW-1:0] wbfill_wb_idx_o,
    output logic                       replay_valid_o,
    output logic        [MshrIdxW-1:0] replay_mshr_o,
    output logic        [ SetIdxW-1:0] replay_set_o,
    output replay_key_t                replay_key_o,
    output logic                       replay_prior_o,

    // Table contents
    output logic        [LineAddrW-1:0] line_o [Mshrs],
    output logic        [  WayIdxW-1:0] way_o  [Mshrs],
    output mshr_state_e                 state_o[Mshrs]
);

  mshr_state_e state_q[Mshrs];
  logic [LineAddrW-1:0] line_q[Mshrs];
  logic [WayIdxW-1:0] way_q[Mshrs];
  logic [WbIdxW-1:0] wb_idx_q[Mshrs];
  logic [MshrIdxW:0] free_count_q;
  logic [Mshrs-1:0] prior_q;
  logic [Mshrs-1:0] replay_hold;
  logic [MshrIdxW-1:0] free_idx;
  logic freed;
  logic freed_q;
  logic free_found;
  logic wbfill_found;
  logic [MshrIdxW-1:0] wbfill_pick;
  logic replay_found;
  logic [MshrIdxW-1:0] replay_pick;
  logic wbfill_cand_q;
  logic [MshrIdxW-1:0] wbfill_idx_q;
  logic replay_cand_q;
  logic [MshrIdxW-1:0] replay_idx_q;
  logic [SetIdxW-1:0] wbfill_set_q;
  logic [SetIdxW-1:0] replay_set_q;
  replay_key_t wbfill_key_q;
  replay_key_t replay_key_q;
  logic [MshrIdxW-1:0] freed_idx;

  // Find the lowest free entry
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int mshr = Mshrs - 1; mshr >= 0; mshr--) begin
      if (state_q[mshr] == MSHR_FREE) begin
        free_found = 1'b1;
        free_idx   = MshrIdxW'(mshr);
      end
    end
  end

  assign free_valid_o = free_found;
  assign free_idx_o   = free_idx;
  assign free_count_o = free_count_q;

  // Compare the line with every busy entry
  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_cmp
    assign cmp_match_o[mshr] = (state_q[mshr] != MSHR_FREE) && (line_q[mshr] == cmp_line_i);
    assign line_o[mshr] = line_q[mshr];
    assign way_o[mshr] = way_q[mshr];
    assign state_o[mshr] = state_q[mshr];

    `MDN_ASSERT(mdn_mapc_mshr_alloc_unique,
                alloc_valid_i && state_q[mshr] != MSHR_FREE &&
                !(freed && freed_idx == MshrIdxW'(mshr)) |-> line_q[mshr] != alloc_line_i)
  end

  // Pass over a line from before the pass whose next request may need a copy while no entry
  // can be had, so that it holds no other line's replays
  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_hold
    assign replay_hold[mshr] = walking_i && prior_q[mshr] && !copy_room_i &&
        (head_key_i[mshr].op != MAP_LOOKUP);
  end

  // Pick the lowest entries waiting for a fill from the write-back buffer and for replay.
  // The choice is registered with the set and the first request of its entry to keep the
  // search and the selects out of the issue path, and the issue stage checks that the entry
  // is still in that state. A replay's first request changes with each replay, but the same
  // set stays busy for three cycles after it, and the register follows a cycle later.
  always_comb begin
    wbfill_found = 1'b0;
    wbfill_pick  = '0;
    replay_found = 1'b0;
    replay_pick  = '0;
    for (int mshr = Mshrs - 1; mshr >= 0; mshr--) begin
      // Pass over a line held in an entry that waits for a report, unless a lookup heads its list
      if (state_q[mshr] == MSHR_WB_DATA &&
          (!wb_waits_i[wb_idx_q[mshr]] || head_key_i[mshr].op == MAP_LOOKUP)) begin
        wbfill_found = 1'b1;
        wbfill_pick  = MshrIdxW'(mshr);
      end
      if (state_q[mshr] == MSHR_REPLAY && !replay_hold[mshr]) begin
        replay_found = 1'b1;
        replay_pick  = MshrIdxW'(mshr);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbfill_cand_q <= 1'b0;
      wbfill_idx_q  <= '0;
      replay_cand_q <= 1'b0;
      replay_idx_q  <= '0;
      wbfill_set_q  <= '0;
      replay_set_q  <= '0;
      wbfill_key_q  <= '0;
      replay_key_q  <= '0;
    end else begin
      wbfill_cand_q <= wbfill_found;
      wbfill_idx_q  <= wbfill_pick;
      replay_cand_q <= replay_found;
      replay_idx_q  <= replay_pick;
      wbfill_set_q  <= set_of(line_q[wbfill_pick]);
      replay_set_q  <= set_of(line_q[replay_pick]);
      wbfill_key_q  <= head_key_i[wbfill_pick];
      replay_key_q  <= head_key_i[replay_pick];
    end
  end

  assign wbfill_valid_o = wbfill_cand_q && state_q[wbfill_idx_q] == MSHR_WB_DATA;
  assign wbfill_mshr_o = wbfill_idx_q;
  assign wbfill_set_o = wbfill_set_q;
  assign wbfill_key_o = wbfill_key_q;
  assign wbfill_wb_idx_o = wb_idx_q[wbfill_idx_q];
  assign replay_valid_o = replay_cand_q && state_q[replay_idx_q] == MSHR_REPLAY;
  assign replay_mshr_o = replay_idx_q;
  assign replay_set_o = replay_set_q;
  assign replay_key_o = replay_key_q;
  assign replay_prior_o = prior_q[replay_idx_q];

  assign freed = (fill_valid_i && fill_last_i) || (replay_valid_i && replay_last_i);
  assign freed_idx = fill_valid_i ? fill_mshr_i : replay_mshr_i;

  // Step the state of each entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int mshr = 0; mshr < Mshrs; mshr++) begin
        state_q[mshr] <= MSHR_FREE;
        line_q[mshr] <= '0;
        way_q[mshr] <= '0;
        wb_idx_q[mshr] <= '0;
      end
      free_count_q <= (MshrIdxW + 1)'(Mshrs);
      freed_q <= 1'b0;
    end else begin
      if (fill_valid_i) begin
        if (fill_last_i) begin
          state_q[fill_mshr_i] <= MSHR_FREE;
        end else if (!fill_peek_i) begin
          state_q[fill_mshr_i] <= MSHR_FILLING;
        end
      end
      if (install_valid_i) begin
        state_q[install_mshr_i] <= MSHR_REPLAY;
        way_q[install_mshr_i]   <= install_way_i;
      end
      if (replay_valid_i && replay_last_i) begin
        state_q[replay_mshr_i] <= MSHR_FREE;
      end
      if (redirect_i) begin
        state_q[redirect_mshr_i] <= MSHR_READ;
      end

      // An entry freed by this cycle's issue is taken again from the next cycle
      if (alloc_valid_i) begin
        state_q[alloc_idx_i]  <= alloc_from_wb_i ? MSHR_WB_DATA : MSHR_READ;
        line_q[alloc_idx_i]   <= alloc_line_i;
        wb_idx_q[alloc_idx_i] <= alloc_wb_idx_i;
      end

      // Count a release a cycle late, which keeps the issue choice off the counter. The count
      // is then low for a cycle, so the request room check of the issue stage stays safe.
      freed_q <= freed;
      if (alloc_valid_i && !freed_q) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (freed_q && !alloc_valid_i) begin
        free_count_q <= free_count_q + 1'b1;
      end
    end
  end

  // Mark the lines that are installed, or about to be, as a pass starts. A modifying replay
  // issued while the walk is on visits its way, so the next ones need no copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_q <= '0;
    end else begin
      for (int mshr = 0; mshr < Mshrs; mshr++) begin
        if ((walking_i && replay_valid_i && replay_modify_i && replay_mshr_i == MshrIdxW'(mshr)) ||
            (alloc_valid_i && alloc_idx_i == MshrIdxW'(mshr))) begin
          prior_q[mshr] <= 1'b0;
        end
        if (pass_start_i) begin
          prior_q[mshr] <= (state_q[mshr] == MSHR_FILLING) || (state_q[mshr] == MSHR_REPLAY);
        end
      end
    end
  end

  `MDN_ASSERT(mdn_mapc_mshr_alloc_free, alloc_valid_i |-> state_q[alloc_idx_i] == MSHR_FREE)
  `MDN_ASSERT(mdn_mapc_mshr_redirect_state, redirect_i |-> state_q[redirect_mshr_i] == MSHR_WB_DATA)
  `MDN_ASSERT(mdn_mapc_mshr_redirect_alone, redirect_i |-> !fill_valid_i && !replay_valid_i)
  `MDN_COVER(mdn_mapc_mshr_cover_hold, replay_hold != '0)
  `MDN_ASSERT(
      mdn_mapc_mshr_fill_state,
      fill_valid_i |-> (state_q[fill_mshr_i] == MSHR_READ || state_q[fill_mshr_i] == MSHR_WB_DATA))
  `MDN_ASSERT(mdn_mapc_mshr_peek_state,
              fill_valid_i && fill_peek_i |-> state_q[fill_mshr_i] == MSHR_WB_DATA)
  `MDN_ASSERT(mdn_mapc_mshr_install_state,
              install_valid_i |-> state_q[install_mshr_i] == MSHR_FILLING)
  `MDN_ASSERT(mdn_mapc_mshr_replay_state, replay_valid_i |-> state_q[replay_mshr_i] == MSHR_REPLAY)
  `MDN_ASSERT(mdn_mapc_mshr_one_free,
              !(fill_valid_i && fill_last_i && replay_valid_i && replay_last_i))
  `MDN_ASSERT(mdn_mapc_mshr_count_range, free_count_q <= (MshrIdxW + 1)'(Mshrs))

`ifdef MDN_ASSERTIONS_ON
  // Free entries, with the release of the last cycle not yet counted
  logic [Mshrs-1:0] free_vec;

  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_free_vec
    assign free_vec[mshr] = (state_q[mshr] == MSHR_FREE);
  end
`endif

  `MDN_ASSERT(mdn_mapc_mshr_count_lag, 32'(free_count_q) + 32'(freed_q) == $countones(free_vec))
  `MDN_ASSERT_KNOWN(mdn_mapc_mshr_ctrl_known, {alloc_valid_i, fill_valid_i, install_valid_i,
                                               replay_valid_i})

endmodule
