// GC victim policy and claims

`include "mdn_assert.svh"

module mdn_gc_policy
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input cfg_t cfg_i,

    // Pass results of the scan and free count of the metadata unit
    input logic                pass_valid_i,
    input gc_pass_t            pass_i,
    input logic     [BlockW:0] free_count_i,

    // Gain limit from the last open, and data units of the next superblock opened
    input logic                   space_known_i,
    input logic [ValidCountW-1:0] gain_limit_i,
    input logic                   next_known_i,
    input logic [ValidCountW-1:0] next_capacity_i,

    // Flagged superblocks first in the order of the next pass
    output logic flags_first_o,

    // Host writes waiting at the allocator for credits or a free superblock
    input logic credit_wait_i,
    input logic sb_wait_i,

    // Second claim port of the metadata unit
    output logic          claim_valid_o,
    input  logic          claim_ready_i,
    output sb_claim_t     claim_o,
    input  logic          claim_rsp_valid_i,
    input  sb_claim_rsp_t claim_rsp_i,

    // Rebuild jobs
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  reloc_job_t  job_i,
    output logic        job_done_valid_o,
    input  logic        job_done_ready_i,
    output reloc_done_t job_done_o,

    // Jobs to the fetch stage and their ends in the engine
    output logic        fetch_valid_o,
    input  logic        fetch_ready_i,
    output gc_job_t     fetch_o,
    input  logic        done_valid_i,
    output logic        done_ready_o,
    input  reloc_done_t done_i,

    // Victims passed to the erase stage
    input logic               victim_valid_i,
    input logic               victim_ready_i,
    input logic [ BlockW-1:0] victim_sb_i,
    input logic [EraseIdxW:0] erase_free_slots_i,
    input logic               erase_idle_i,

    // Idle of the fetch, relocation, erase and pool
    input logic engine_idle_i,

    // Status and events
    output logic idle_o,
    output logic feed_idle_o,
    output logic no_space_o,
    output logic evt_victim_o
);

  localparam int unsigned SpreadW = EraseCountW;
  localparam int unsigned VictimCountW = EraseIdxW + 1;
  localparam logic [BlockW:0] FreeKeep = 2;
  localparam int unsigned RebuildSlots = 4;
  localparam int unsigned RebuildSlotW = $clog2(RebuildSlots + 1);
  localparam int unsigned RebuildIdxW = $clog2(RebuildSlots);
  localparam int unsigned NeedW = 2;
  localparam int unsigned NeedSumW = $clog2(3 * NumEraseSlots + 1);
  localparam int unsigned ReserveW = $clog2(3 * (NumEraseSlots + RebuildSlots) + 1);

  // Inputs gated after reset
  logic job_in_valid;
  logic claim_rsp_valid;

  // Policy
  logic p1_valid_q;
  gc_pass_t p1_pass_q;
  logic [SpreadW-1:0] p1_spread_q;
  logic p2_valid_q;
  gc_pass_t p2_pass_q;
  logic p2_spread_over_q;
  logic p2_below_start_q;
  logic below_start_q;
  logic free_low_q;
  logic host_wait_q;
  logic pick_open;
  logic victim_due_q;
  logic rebuild_hold;
  logic rebuild_wait_q;
  logic rebuild_turn_q;
  logic rebuild_turn;
  logic p2_ratio_met_q;
  logic p2_gains_q;
  logic [NeedW-1:0] p1_need_normal_q;
  logic [NeedW-1:0] p1_need_wl_q;
  logic [NeedW-1:0] p2_need_normal_q;
  logic [NeedW-1:0] p2_need_wl_q;
  logic p2_space_normal_q;
  logic p2_space_wl_q;
  logic p2_engine_empty_q;
  logic space_normal;
  logic space_wl;
  logic space_ok;
  logic flag_skip_q;
  logic [NeedW-1:0] claim_need_q;
  logic [NeedSumW-1:0] need_sum_q;
  logic [ReserveW-1:0] reserve_q;
  logic [NumEraseSlots-1:0] need_valid_q;
  logic [NumEraseSlots-1:0][BlockW-1:0] need_sb_q;
  logic [NumEraseSlots-1:0][NeedW-1:0] need_q;
  logic victim_exit;
  logic [NumEraseSlots-1:0] exit_hit;
  logic [NeedW-1:0] exit_need;
  logic [EraseIdxW-1:0] need_free_slot;
  logic wl_due;
  logic normal_ok;
  logic wl_ok;
  logic pick_want;
  logic no_space_check;
  logic no_space_seen_q;
  logic no_space_q;
  logic [7:0] normals_q;
  logic can_pick;
  logic pick_wl;
  logic pick_normal;
  logic claim_valid_q;
  sb_claim_t claim_q;
  logic claim_wl_q;
  logic claim_left_open_q;
  logic [ValidCountW-1:0] claim_count_q;
  logic claim_wait_q;
  logic vjob_valid_q;
  gc_job_t vjob_q;
  logic [VictimCountW-1:0] victims_q;
  logic granted;
  logic evt_victim_q;
  gc_claim_kind_e claim_kind_q;

  // Rebuild job and its claim
  logic rjob_valid_q;
  reloc_job_t rjob_q;
  logic rjob_claimed_q;
  logic rjob_refused_q;
  logic rjob_enter;
  logic take_load;
  logic return_load;
  logic return_sent_q;
  logic return_done_q;
  logic [RebuildSlots-1:0] held_q;
  logic [RebuildSlots-1:0][NeedW-1:0] held_need_q;
  logic [ValidCountW-1:0] rjob_units_q;
  logic [NeedW-1:0] rjob_need_q;
  logic rjob_fits_q;
  logic rjob_all_rows;
  logic rjob_entered_q;
  logic pick_now;
  logic [RebuildSlotW-1:0] held_count_q;
  logic held_push;
  logic held_pop;
  logic unused_in;

  // Gate the inputs until the cycle after reset
  assign job_in_valid = job_valid_i && active_i;
  assign claim_rsp_valid = claim_rsp_valid_i && active_i;

  // Superblocks of the GC stream that a victim's valid units can fill, counted up to three
  function automatic logic [NeedW-1:0] need_of(input logic [ValidCountW-1:0] count,
                                               input logic known,
                                               input logic [ValidCountW-1:0] sb_units);
    if (!known || (count <= sb_units)) begin
      need_of = NeedW'(1);
    end else if ({1'b0, count} <= {sb_units, 1'b0}) begin
      need_of = NeedW'(2);
    end else begin
      need_of = NeedW'(3);
    end
  endfunction

  // Check the free superblocks against the reserve of the engine's jobs and the candidate
  // A victim of one superblock is also taken into an empty engine, because the GC stream's open
  // superblock can still hold it.
  assign space_normal = ((reserve_q == '0) && (p1_need_normal_q == NeedW'(1))) ||
      ((BlockW + 1)'(reserve_q + ReserveW'(p1_need_normal_q)) <= free_count_i);
  assign space_wl = ((reserve_q == '0) && (p1_need_wl_q == NeedW'(1))) ||
      ((BlockW + 1)'(reserve_q + ReserveW'(p1_need_wl_q)) <= free_count_i);

  // Spread of the erase counts and space for the candidates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_pass_q <= '0;
      p1_spread_q <= '0;
      p1_need_normal_q <= '0;
      p1_need_wl_q <= '0;
      p2_need_normal_q <= '0;
      p2_need_wl_q <= '0;
      p2_space_normal_q <= 1'b0;
      p2_space_wl_q <= 1'b0;
      p2_engine_empty_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_pass_q <= '0;
      p2_spread_over_q <= 1'b0;
      p2_below_start_q <= 1'b0;
      p2_ratio_met_q <= 1'b0;
      p2_gains_q <= 1'b0;
    end else begin
      p1_valid_q <= pass_valid_i;
      if (pass_valid_i) begin
        p1_pass_q <= pass_i;
        p1_spread_q <= pass_i.wear_max - pass_i.wear_min;
        p1_need_normal_q <= need_of(pass_i.normal_count, next_known_i, next_capacity_i);
        p1_need_wl_q <= need_of(pass_i.wl_count, next_known_i, next_capacity_i);
      end
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_pass_q <= p1_pass_q;
        p2_spread_over_q <= p1_pass_q.wear_valid && (p1_spread_q > cfg_i.wl_threshold);
        p2_below_start_q <= (free_count_i <= cfg_i.gc_start) ||
            (rebuild_wait_q && (free_count_i <= FreeKeep));
        p2_ratio_met_q <= (normals_q >= cfg_i.wl_ratio);
        p2_gains_q <= !space_known_i || (p1_pass_q.normal_count <= gain_limit_i);
        p2_need_normal_q <= p1_need_normal_q;
        p2_need_wl_q <= p1_need_wl_q;
        p2_space_normal_q <= space_normal;
        p2_space_wl_q <= space_wl;
        p2_engine_empty_q <= (reserve_q == '0);
      end
    end
  end

  // Pick at most one victim per pass
  // Quiescing stops picks except where work accepted before the quiesce needs a victim to end:
  // host writes waiting for credits or a free superblock, and a rebuild job held at the reserve.
  // Either holds IDLE low until a victim frees space.
  assign pick_open = !cfg_i.quiesce || host_wait_q || (rebuild_wait_q && free_low_q);
  assign can_pick = cfg_i.enable && pick_open &&
      p2_valid_q && !claim_valid_q && !claim_wait_q && !return_load &&
      !vjob_valid_q && fetch_ready_i && (victims_q < erase_free_slots_i) && space_ok &&
      !rjob_entered_q;
  assign wl_due = p2_pass_q.wl_valid && p2_spread_over_q && p2_ratio_met_q && !credit_wait_i;
  // A wear-leveling victim that the free superblocks cannot take leaves the pick to the normal one
  assign pick_wl = wl_due && p2_space_wl_q && p2_below_start_q && !rebuild_turn &&
      !(p2_pass_q.normal_valid && p2_pass_q.normal_flagged);
  assign pick_normal = p2_pass_q.normal_valid &&
      (p2_pass_q.normal_flagged || (p2_below_start_q && !rebuild_turn && !pick_wl && p2_gains_q));
  assign space_ok = pick_wl ? p2_space_wl_q : p2_space_normal_q;

  // Order the next pass without flags after a flagged victim that the free superblocks cannot
  // take while the engine holds no victim
  // Such a victim would be first in every pass, and only other victims can free the space it
  // needs. A pass without the flag order sees no flagged victim, so the passes alternate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_skip_q <= 1'b0;
    end else if (p2_valid_q) begin
      flag_skip_q <= p2_pass_q.normal_valid && p2_pass_q.normal_flagged && p2_engine_empty_q &&
          !p2_space_normal_q;
    end
  end

  assign flags_first_o = !flag_skip_q;

  assign claim_valid_o = claim_valid_q;
  assign claim_o = claim_q;
  assign granted = claim_rsp_valid && claim_rsp_i.granted && (claim_kind_q == CLAIM_VICTIM);

  // Return a finished rebuild job's superblock first, then pick, then take a rebuild job
  assign return_load = !claim_valid_q && !claim_wait_q && done_valid_i && held_q[0] &&
      !return_sent_q;
  assign pick_now = can_pick && (pick_wl || pick_normal);
  assign take_load = !claim_valid_q && !claim_wait_q && !return_load && !pick_now &&
      rjob_valid_q && !rjob_claimed_q && !rjob_refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_valid_q <= 1'b0;
      claim_q <= '0;
      claim_wl_q <= 1'b0;
      claim_left_open_q <= 1'b0;
      claim_count_q <= '0;
      claim_need_q <= '0;
      claim_wait_q <= 1'b0;
      claim_kind_q <= CLAIM_VICTIM;
      vjob_valid_q <= 1'b0;
      vjob_q <= '0;
      normals_q <= '0;
      victims_q <= '0;
      evt_victim_q <= 1'b0;
    end else begin
      evt_victim_q <= 1'b0;
      if (return_load) begin
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: done_i.sb, from_state: SB_RELOCATING, to_state: SB_CLOSED};
        claim_kind_q <= CLAIM_RETURN;
      end else if (take_load) begin
        claim_valid_q <= 1'b1;
        claim_q <= '{sb: rjob_q.sb, from_state: SB_CLOSED, to_state: SB_RELOCATING};
        claim_kind_q <= CLAIM_TAKE;
      end else if (can_pick && p2_below_start_q && pick_wl) begin
        claim_kind_q <= CLAIM_VICTIM;
        claim_valid_q <= 1'b1;
        claim_q <= '{
            sb: p2_pass_q.wl_sb,
            from_state: p2_pass_q.wl_left_open ? SB_OPEN : SB_CLOSED,
            to_state: SB_RELOCATING
        };
        claim_wl_q <= 1'b1;
        claim_left_open_q <= p2_pass_q.wl_left_open;
        claim_count_q <= p2_pass_q.wl_count;
        claim_need_q <= p2_need_wl_q;
      end else if (can_pick && pick_normal) begin
        claim_kind_q <= CLAIM_VICTIM;
        claim_valid_q <= 1'b1;
        claim_q <= '{
            sb: p2_pass_q.normal_sb,
            from_state: p2_pass_q.normal_left_open ? SB_OPEN : SB_CLOSED,
            to_state: SB_RELOCATING
        };
        claim_wl_q <= 1'b0;
        claim_left_open_q <= p2_pass_q.normal_left_open;
        claim_count_q <= p2_pass_q.normal_count;
        claim_need_q <= p2_need_normal_q;
      end
      if (claim_valid_q && claim_ready_i) begin
        claim_valid_q <= 1'b0;
        claim_wait_q  <= 1'b1;
      end

      // A refused claim is dropped; the next pass decides again
      if (claim_rsp_valid) begin
        claim_wait_q <= 1'b0;
        if (claim_rsp_i.granted && (claim_kind_q == CLAIM_VICTIM)) begin
          vjob_valid_q <= 1'b1;
          vjob_q <= '{
              job: '{
                  kind: JOB_VICTIM,
                  sb: claim_q.sb,
                  row_first: '0,
                  row_last: '1,
                  die_filter_en: 1'b0,
                  die_filter: '0
              },
              valid_count: claim_count_q,
              refused: 1'b0,
              left_open: claim_left_open_q
          };
          evt_victim_q <= 1'b1;
          if (claim_wl_q) begin
            normals_q <= '0;
          end else if (normals_q != '1) begin
            normals_q <= normals_q + 1'b1;
          end
        end
      end
      if (vjob_valid_q && fetch_ready_i) begin
        vjob_valid_q <= 1'b0;
      end
      victims_q <= victims_q + VictimCountW'(granted) - VictimCountW'(victim_valid_i && victim_ready_i);
    end
  end

  assign evt_victim_o = evt_victim_q;

  // Keep free superblocks for the victims in the engine
  // A victim is erased only once all its units are placed, so victims that together need more
  // than the free superblocks stop the GC stream for good. Each victim reserves the GC
  // superblocks its valid units fill, up to three, which can be more than one once dies have
  // failed since it was written. A victim with nothing left to relocate can pass to the erase
  // stage ahead of older ones, so its need is found by its superblock.
  assign victim_exit  = victim_valid_i && victim_ready_i;

  always_comb begin
    exit_need = '0;
    need_free_slot = '0;
    for (int slot = NumEraseSlots - 1; slot >= 0; slot--) begin
      exit_hit[slot] = need_valid_q[slot] && (need_sb_q[slot] == victim_sb_i);
      if (exit_hit[slot]) begin
        exit_need = need_q[slot];
      end
      if (!need_valid_q[slot]) begin
        need_free_slot = EraseIdxW'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_sum_q <= '0;
      need_valid_q <= '0;
      need_sb_q <= '0;
      need_q <= '0;
    end else begin
      if (victim_exit) begin
        need_valid_q <= need_valid_q & ~exit_hit;
      end
      if (granted) begin
        need_valid_q[need_free_slot] <= 1'b1;
        need_sb_q[need_free_slot] <= claim_q.sb;
        need_q[need_free_slot] <= claim_need_q;
      end
      need_sum_q <= need_sum_q + (granted ? NeedSumW'(claim_need_q) : '0) -
          (victim_exit ? NeedSumW'(exit_need) : '0);
    end
  end

  // Add the rebuild jobs in the engine to the reserve
  // A rebuild job's units go through the GC stream too, and it frees no superblock, so it must
  // not take what the victims ahead of it were granted. Its need is counted from the rows and
  // dies it may relocate, and it leaves in job order when the job is reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
    end else begin
      reserve_q <= reserve_q + (granted ? ReserveW'(claim_need_q) : '0) +
          (rjob_enter ? ReserveW'(rjob_need_q) : '0) -
          (victim_exit ? ReserveW'(exit_need) : '0) -
          (held_pop ? ReserveW'(held_need_q[0]) : '0);
    end
  end

  // Flag a want of space that no victim can give
  // The flag changes only at a pass end with no victim in the unit, because a victim in flight
  // still frees a superblock, and it is set only after two such passes in a row, so that a free
  // count not yet raised by the last erase does not set it.
  assign normal_ok = (p2_pass_q.normal_flagged || p2_gains_q) && p2_space_normal_q;
  assign wl_ok = wl_due && p2_space_wl_q;
  assign pick_want = p2_below_start_q && pick_open;
  assign no_space_check = p2_valid_q && (victims_q == '0) && erase_idle_i && !claim_valid_q &&
      !claim_wait_q && !vjob_valid_q && (reserve_q == ReserveW'(need_sum_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_space_seen_q <= 1'b0;
      no_space_q <= 1'b0;
    end else if (!cfg_i.enable || granted) begin
      no_space_seen_q <= 1'b0;
      no_space_q <= 1'b0;
    end else if (no_space_check) begin
      no_space_seen_q <= pick_want && p2_pass_q.normal_valid && !normal_ok && !wl_ok;
      no_space_q <= pick_want && p2_pass_q.normal_valid && !normal_ok && !wl_ok && no_space_seen_q;
    end
  end

  assign no_space_o = no_space_q;

  // Owe a victim pick while at or below the start level
  // A pass end that could pick clears the debt for one cycle, so a rebuild job can enter only
  // where no victim was found. The free count of two or less is kept for the GC stream's own
  // superblocks, so rebuild jobs wait there until victims have freed more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      below_start_q <= 1'b0;
      free_low_q <= 1'b0;
      host_wait_q <= 1'b0;
      victim_due_q <= 1'b0;
    end else begin
      below_start_q <= cfg_i.enable && (!cfg_i.quiesce || host_wait_q) &&
          (free_count_i <= cfg_i.gc_start);
      free_low_q <= (free_count_i <= FreeKeep);
      host_wait_q <= credit_wait_i || sb_wait_i;
      victim_due_q <= below_start_q && !(p2_valid_q && can_pick);
    end
  end

  assign rebuild_hold = free_low_q ||
      (below_start_q && ((victim_due_q && !rebuild_turn) || claim_valid_q || claim_wait_q));

  // Note a rebuild job waiting for space and whose turn it is
  // A waiting job makes the policy pick at the reserve whatever GC_START is. After each victim
  // granted while a job waits, the job goes next once the free count is above the reserve, so a
  // stream of normal victims cannot starve the rebuild.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_wait_q <= 1'b0;
      rebuild_turn_q <= 1'b0;
    end else begin
      rebuild_wait_q <= job_in_valid || rjob_valid_q;
      if (granted && rebuild_wait_q) begin
        rebuild_turn_q <= 1'b1;
      end
      if (rjob_enter || !rebuild_wait_q) begin
        rebuild_turn_q <= 1'b0;
      end
    end
  end

  assign rebuild_turn = rebuild_turn_q && !free_low_q;

  // Take a rebuild job and claim its superblock from closed to relocating
  // The claim keeps the superblock from being picked and erased under the job. A refused claim
  // means that a victim job owns the superblock, and the job still passes through the engine,
  // reading no summary page, so that it ends in order with the rebuild jobs ahead of it.
  assign job_ready_o = !rjob_valid_q && !rebuild_hold && active_i;
  assign rjob_enter = rjob_valid_q && (rjob_claimed_q || rjob_refused_q) && !vjob_valid_q &&
      !rebuild_hold && fetch_ready_i && (held_count_q < RebuildSlotW'(RebuildSlots)) &&
      rjob_fits_q && !claim_valid_q && !claim_wait_q && !pick_now;

  // A job over every row leaves out the summary row, which holds no data unit of the die
  assign rjob_all_rows = (job_i.row_first == '0) && (job_i.row_last == PageW'(PagesPerBlock - 1));

  // Size the buffered rebuild job, then check its need against the free superblocks
  // The units are counted in the cycle the job is taken, the need against the next superblock in
  // the next, and the fit in the one after, which a victim granted meanwhile holds back through
  // its claim. A refused job relocates nothing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rjob_units_q <= '0;
      rjob_need_q <= '0;
      rjob_fits_q <= 1'b0;
      rjob_entered_q <= 1'b0;
    end else begin
      if (job_in_valid && job_ready_o) begin
        if (rjob_all_rows) begin
          rjob_units_q <= ValidCountW'({job_i.row_last, 2'b00});
        end else begin
          rjob_units_q <= ValidCountW'({
            ((PageW + 1)'(job_i.row_last) - (PageW + 1)'(job_i.row_first)) + 1'b1, 2'b00
          });
        end
      end
      if (rjob_refused_q) begin
        rjob_need_q <= '0;
      end else if (rjob_q.die_filter_en) begin
        rjob_need_q <= need_of(rjob_units_q, next_known_i, next_capacity_i);
      end else begin
        rjob_need_q <= NeedW'(3);
      end
      rjob_fits_q <= rjob_valid_q && !(job_in_valid && job_ready_o) &&
          ((BlockW + 1)'(reserve_q + ReserveW'(rjob_need_q)) <= free_count_i);
      rjob_entered_q <= rjob_enter;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rjob_valid_q <= 1'b0;
      rjob_q <= '0;
      rjob_claimed_q <= 1'b0;
      rjob_refused_q <= 1'b0;
    end else begin
      if (job_in_valid && job_ready_o) begin
        rjob_valid_q <= 1'b1;
        rjob_q <= job_i;
        rjob_claimed_q <= 1'b0;
        rjob_refused_q <= 1'b0;
      end
      if (claim_rsp_valid && (claim_kind_q == CLAIM_TAKE)) begin
        rjob_claimed_q <= claim_rsp_i.granted;
        rjob_refused_q <= !claim_rsp_i.granted;
      end
      if (rjob_enter) begin
        rjob_valid_q <= 1'b0;
      end
    end
  end

  // Victims go ahead of rebuild jobs
  assign fetch_valid_o = vjob_valid_q || rjob_enter;
  assign fetch_o = vjob_valid_q ? vjob_q : '{
          job: rjob_q,
          valid_count: '0,
          refused: rjob_refused_q,
          left_open: 1'b0
      };

  // Note in job order which rebuild jobs hold their superblock
  assign held_push = rjob_enter;
  assign held_pop = done_valid_i && done_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_need_q <= '0;
      held_count_q <= '0;
      return_sent_q <= 1'b0;
      return_done_q <= 1'b0;
    end else begin
      if (held_pop) begin
        held_q <= held_q >> 1;
        held_need_q <= held_need_q >> NeedW;
      end
      if (held_push) begin
        held_q[RebuildIdxW'(held_count_q-RebuildSlotW'(held_pop))] <= rjob_claimed_q;
        held_need_q[RebuildIdxW'(held_count_q-RebuildSlotW'(held_pop))] <= rjob_need_q;
      end
      held_count_q <= held_count_q + RebuildSlotW'(held_push) - RebuildSlotW'(held_pop);
      if (return_load) begin
        return_sent_q <= 1'b1;
      end
      if (claim_rsp_valid && (claim_kind_q == CLAIM_RETURN)) begin
        return_done_q <= 1'b1;
      end
      if (held_pop) begin
        return_sent_q <= 1'b0;
        return_done_q <= 1'b0;
      end
    end
  end

  // Report a rebuild job once its superblock is closed again
  assign job_done_valid_o = done_valid_i && (!held_q[0] || return_done_q);
  assign job_done_o = done_i;
  assign done_ready_o = job_done_ready_i && (!held_q[0] || return_done_q);

  // Report no claim or job in flight
  assign feed_idle_o = !claim_valid_q && !claim_wait_q && !vjob_valid_q && !job_valid_i &&
      !rjob_valid_q;
  assign idle_o = engine_idle_i && !claim_valid_q &&
      !claim_wait_q &&
      !vjob_valid_q && !rjob_valid_q && (held_count_q == '0);

  assign unused_in = ^{cfg_i, p2_pass_q};

  `MDN_ASSERT(mdn_gc_claim_rsp_expected, claim_rsp_valid_i |-> claim_wait_q)
  `MDN_ASSERT(mdn_gc_claim_rsp_sb, claim_rsp_valid_i |-> claim_rsp_i.sb == claim_q.sb)
  `MDN_ASSERT(mdn_gc_victims_bound, victims_q <= VictimCountW'(NumEraseSlots))
  `MDN_ASSERT(mdn_gc_need_exit, victim_valid_i |-> $onehot(exit_hit))
  `MDN_ASSERT(mdn_gc_need_room, granted |-> !need_valid_q[need_free_slot])
  `MDN_ASSERT(mdn_gc_need_empty, (need_valid_q == '0) == (need_sum_q == '0))
  `MDN_ASSERT(mdn_gc_reserve_covers, reserve_q >= ReserveW'(need_sum_q))
  `MDN_ASSERT(mdn_gc_reserve_empty, (held_count_q == '0) |-> reserve_q == ReserveW'(need_sum_q))
  `MDN_ASSERT(mdn_gc_held_bound, held_count_q <= RebuildSlotW'(RebuildSlots))
  `MDN_ASSERT(mdn_gc_held_done, done_valid_i |-> held_count_q != '0)
  `MDN_ASSERT(mdn_gc_claim_open_left,
              claim_valid_o && (claim_o.from_state == SB_OPEN) |->
              (claim_kind_q == CLAIM_VICTIM) && claim_left_open_q)
  `MDN_ASSERT(mdn_gc_return_granted,
              claim_rsp_valid_i && (claim_kind_q == CLAIM_RETURN) |-> claim_rsp_i.granted)

endmodule
