// Map cache tag stage

`include "mdn_assert.svh"

module mdn_mapc_tag
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation in the tag stage with its registered tag word and compares
    input logic                      valid_i,
    input op_kind_e                  kind_i,
    input logic                      error_i,
    input logic                      keep_dirty_i,
    input logic                      peek_i,
    input map_op_e                   op_i,
    input logic                      in_pass_i,
    input logic      [  NumWays-1:0] allowed_i,
    input logic      [LineAddrW-1:0] line_i,
    input tag_word_t                 tags_i,
    input logic      [    Mshrs-1:0] mshr_match_i,
    input logic      [    NumWb-1:0] wb_match_i,
    input logic      [  WayIdxW-1:0] clean_way_i,

    // Clean pass: the walk is on, and the ways of the set that it has visited
    input logic               walking_i,
    input logic [NumWays-1:0] visited_i,

    // MSHR table, for the ways held by replays
    input mshr_state_e                 mshr_state_i[Mshrs],
    input logic        [LineAddrW-1:0] mshr_line_i [Mshrs],
    input logic        [  WayIdxW-1:0] mshr_way_i  [Mshrs],

    // Decision
    output act_e                act_o,
    output logic [ WayIdxW-1:0] way_o,
    output logic                hit_o,
    output logic [ WayIdxW-1:0] hit_way_o,
    output logic [ NumWays-1:0] dirty_vec_o,
    output logic [ WayIdxW-1:0] victim_o,
    output logic                more_dirty_o,
    output logic                copy_o,
    output logic                visit_o,
    output logic                late_o,
    output logic                merge_o,
    output logic [MshrIdxW-1:0] mshr_idx_o,
    output logic                need_mshr_o,
    output logic                wb_hit_o,
    output logic [  WbIdxW-1:0] wb_idx_o
);

  logic [NumWays-1:0] hit_vec;
  logic hit;
  logic [WayIdxW-1:0] hit_way;
  logic [NumWays-1:0] dirty_vec;
  logic [NumWays-1:0] lock_vec;
  logic mshr_hit;
  logic [MshrIdxW-1:0] mshr_idx;
  logic wb_hit;
  logic [WbIdxW-1:0] wb_idx;
  logic [WayIdxW-1:0] victim;
  logic [NumWays-1:0] clean_vec;
  logic [WayIdxW-1:0] first_dirty;
  logic more_dirty;
  act_e act;
  logic [WayIdxW-1:0] chosen_way;
  logic merge;
  logic need_mshr;
  logic touch;
  logic [2:0] plru_q[NumSets];

  logic [2:0] plru;
  logic [WayIdxW-1:0] plru_victim;
  logic [NumWays-1:0] allowed;
  logic [NumWays-1:0] free_ways;

  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    first_dirty = '0;
    more_dirty = 1'b0;
    for (int way = 0; way < NumWays; way++) begin
      hit_vec[way]   = tags_i[way].valid && (tags_i[way].tag == tag_of(line_i));
      dirty_vec[way] = tags_i[way].valid && tags_i[way].dirty;
    end
    // A clean step looks only at the dirty ways not yet visited, from the walk's cursor on
    for (int way = 0; way < NumWays; way++) begin
      clean_vec[way] = dirty_vec[way] && !visited_i[way] && (WayIdxW'(way) >= clean_way_i);
    end
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (hit_vec[way]) begin
        hit = 1'b1;
        hit_way = WayIdxW'(way);
      end
      if (clean_vec[way]) begin
        first_dirty = WayIdxW'(way);
      end
    end
    more_dirty = (clean_vec & (clean_vec - 1'b1)) != '0;
  end

  always_comb begin
    mshr_hit = 1'b0;
    mshr_idx = '0;
    for (int mshr = 0; mshr < Mshrs; mshr++) begin
      if (mshr_match_i[mshr]) begin
        mshr_hit = 1'b1;
        mshr_idx = MshrIdxW'(mshr);
      end
    end
    wb_hit = 1'b0;
    wb_idx = '0;
    for (int entry = 0; entry < NumWb; entry++) begin
      if (wb_match_i[entry]) begin
        wb_hit = 1'b1;
        wb_idx = WbIdxW'(entry);
      end
    end
  end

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

  // Choose the victim: an unlocked invalid way, the pseudo-LRU way, or any unlocked way. A fill
  // that took no write-back entry keeps the dirty lines, and the issue stage may leave out
  // more of them for the clean pass.
  assign lock_vec = locked_ways(set_of(line_i), lock_state, lock_line, lock_way);
  assign plru = plru_q[set_of(line_i)];
  assign plru_victim = plru[0] ? (plru[2] ? 2'd3 : 2'd2) : (plru[1] ? 2'd1 : 2'd0);
  assign allowed = ~lock_vec & ~(keep_dirty_i ? dirty_vec : '0) & allowed_i;

  always_comb begin
    victim = plru_victim;
    for (int way = 0; way < NumWays; way++) begin
      free_ways[way] = allowed[way] && !tags_i[way].valid;
    end
    if (free_ways != '0) begin
      for (int way = NumWays - 1; way >= 0; way--) begin
        if (free_ways[way]) begin
          victim = WayIdxW'(way);
        end
      end
    end else if (!allowed[plru_victim]) begin
      for (int way = NumWays - 1; way >= 0; way--) begin
        if (allowed[way]) begin
          victim = WayIdxW'(way);
        end
      end
    end
  end

  // Decide what the operation does
  always_comb begin
    act = ACT_NONE;
    chosen_way = hit_way;
    merge = 1'b0;
    need_mshr = 1'b0;
    unique case (kind_i)
      OPK_REQ: begin
        if (mshr_hit) begin
          merge = 1'b1;
        end else if (hit) begin
          act = ACT_HIT;
        end else begin
          need_mshr = 1'b1;
        end
      end
      OPK_REPLAY: begin
        act = ACT_HIT;
      end
      OPK_FILL: begin
        if (peek_i) begin
          act = ACT_PEEK;
        end else begin
          act = error_i ? ACT_RETRY : ACT_INSTALL;
          chosen_way = victim;
        end
      end
      default: begin
        act = (clean_vec != '0) ? ACT_CLEAN : ACT_NONE;
        chosen_way = first_dirty;
      end
    endcase
    if (!valid_i) begin
      act = ACT_NONE;
      merge = 1'b0;
      need_mshr = 1'b0;
    end
  end

  assign touch = (act == ACT_HIT) || (act == ACT_INSTALL);

  // While the walk is on, a modifying request of the pass copies a dirty way that the walk has
  // not visited yet before it changes it. Every change marks its way visited, except one of a
  // request from before the pass to a dirty way, which the walk copies later. A new line is
  // visited, and so is a way that the walk cleans.
  always_comb begin
    copy_o  = 1'b0;
    visit_o = 1'b0;
    late_o  = 1'b0;
    if (act == ACT_HIT && op_i != MAP_LOOKUP && walking_i) begin
      copy_o  = in_pass_i && dirty_vec[chosen_way] && !visited_i[chosen_way];
      visit_o = in_pass_i || !dirty_vec[chosen_way];
    end
    if (act == ACT_INSTALL || act == ACT_CLEAN) begin
      visit_o = 1'b1;
    end
    // The victim of a fill is owed to the pass unless the walk has visited it
    if (act == ACT_INSTALL) begin
      late_o = walking_i && dirty_vec[chosen_way] && visited_i[chosen_way];
    end
  end

  // Update the pseudo-LRU bits of the touched way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < NumSets; set++) begin
        plru_q[set] <= '0;
      end
    end else if (touch) begin
      if (chosen_way[1] == 1'b0) begin
        plru_q[set_of(line_i)][0] <= 1'b1;
        plru_q[set_of(line_i)][1] <= !chosen_way[0];
      end else begin
        plru_q[set_of(line_i)][0] <= 1'b0;
        plru_q[set_of(line_i)][2] <= !chosen_way[0];
      end
    end
  end

  assign act_o = act;
  assign way_o = chosen_way;
  assign hit_o = hit;
  assign hit_way_o = hit_way;
  assign dirty_vec_o = dirty_vec;
  assign victim_o = victim;
  assign more_dirty_o = more_dirty;
  assign merge_o = merge;
  assign mshr_idx_o = mshr_idx;
  assign need_mshr_o = need_mshr;
  assign wb_hit_o = wb_hit;
  assign wb_idx_o = wb_idx;

  `MDN_ASSERT(mdn_mapc_tag_victim_free, act == ACT_INSTALL |-> allowed[victim])
  `MDN_ASSERT(mdn_mapc_tag_clean_unvisited, act == ACT_CLEAN |-> !visited_i[chosen_way])
  `MDN_ASSERT(mdn_mapc_tag_copy_hit, copy_o |-> hit && kind_i != OPK_FILL)
  `MDN_COVER(mdn_mapc_tag_cover_copy, copy_o)
  `MDN_COVER(
      mdn_mapc_tag_cover_early_change,
      act == ACT_HIT && op_i != MAP_LOOKUP && walking_i && !in_pass_i && dirty_vec[chosen_way] && !visited_i[chosen_way])
  `MDN_ASSERT(mdn_mapc_tag_keep_dirty, act == ACT_INSTALL && keep_dirty_i |-> !dirty_vec[victim])
  `MDN_ASSERT(mdn_mapc_tag_one_hit, $onehot0(hit_vec))
  `MDN_ASSERT(mdn_mapc_tag_one_mshr, !valid_i || $onehot0(mshr_match_i))
  `MDN_ASSERT(mdn_mapc_tag_fill_misses, valid_i && kind_i == OPK_FILL |-> !hit)
  `MDN_ASSERT(mdn_mapc_tag_replay_hits, valid_i && kind_i == OPK_REPLAY |-> hit)

endmodule
