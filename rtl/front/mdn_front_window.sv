// Front end write window

`include "mdn_assert.svh"

module mdn_front_window
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry allocation at split
    output logic               free_valid_o,
    output logic [WinIdxW-1:0] free_idx_o,
    input  logic               alloc_i,
    input  logic               alloc_trim_i,
    input  logic [   LbaW-1:0] alloc_lba_i,
    input  logic [HandleW-1:0] alloc_handle_i,
    input  logic [   TagW-1:0] alloc_tag_i,

    // Compare at the split, pick in stage S
    input logic            search_load_i,
    input logic [LbaW-1:0] search_lba_i,
    input logic            pick_load_i,

    // Stage C, youngest older match
    output logic               hit_o,
    output logic               hit_trim_o,
    output logic [HandleW-1:0] hit_handle_o,

    // Dependency of a committed write or trim
    input  logic               commit_i,
    input  logic               commit_trim_i,
    input  logic [WinIdxW-1:0] commit_idx_i,
    output logic               commit_blocked_o,

    // Retirements
    input logic               retire_write_i,
    input logic [WinIdxW-1:0] retire_write_idx_i,
    input logic               retire_trim_i,
    input logic [WinIdxW-1:0] retire_trim_idx_i,

    // Write queue head check
    input  logic [WinIdxW-1:0] wait_idx_i,
    output logic               wait_o,

    // Trims released from waiting
    output logic               park_valid_o,
    output logic [WinIdxW-1:0] park_idx_o,
    output logic [   LbaW-1:0] park_lba_o,
    output logic [   TagW-1:0] park_tag_o,
    input  logic               park_take_i,

    output logic pad_req_o,
    output logic empty_o
);

  localparam int unsigned Depth = WindowDepth;

  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] trim_q;
  logic [Depth-1:0] wait_q;
  logic [Depth-1:0] dep_write_q;
  logic [Depth-1:0] parked_q;
  logic [Depth-1:0] match_q;
  logic [Depth-1:0] pick_q;
  logic [WinIdxW-1:0] dep_q[Depth];
  logic [LbaW-1:0] lba_q[Depth];
  // A trim keeps its tag in the handle field, because a trim hit uses no handle
  logic [HandleW-1:0] handle_q[Depth];
  // Age order of each pair, kept once: after_q[(i - 1) * i / 2 + j] is set when entry i was
  // allocated after entry j (i > j). A pair is only read while both entries are live.
  localparam int unsigned Pairs = Depth * (Depth - 1) / 2;
  logic [Pairs-1:0] after_q;
  logic pad_req_q;

  logic [Depth-1:0] alloc_vec;
  logic [Depth-1:0] retire_vec;
  logic [Depth-1:0] search_eq;
  logic [Depth-1:0] youngest;
  logic [Depth-1:0] older[Depth];
  logic [Depth-1:0] park_ready;
  logic [Depth-1:0] park_vec;
  logic [Depth-1:0] commit_vec;
  logic [Depth-1:0] wait_clear;
  logic [Depth-1:0] pad_vec;
  logic [WinIdxW-1:0] hit_idx;
  logic hit_retiring;
  logic [WinIdxW-1:0] free_idx;
  logic free_found;
  logic [WinIdxW-1:0] park_idx;
  logic park_found;

  // Find the lowest free entry
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = WinIdxW'(i);
      end
    end
  end

  assign free_valid_o = free_found;
  assign free_idx_o   = free_idx;

  // Decode allocation, commit and retirement
  always_comb begin
    alloc_vec  = '0;
    retire_vec = '0;
    commit_vec = '0;
    if (alloc_i) begin
      alloc_vec[free_idx] = 1'b1;
    end
    if (retire_write_i) begin
      retire_vec[retire_write_idx_i] = 1'b1;
    end
    if (retire_trim_i) begin
      retire_vec[retire_trim_idx_i] = 1'b1;
    end
    if (commit_i) begin
      commit_vec[commit_idx_i] = 1'b1;
    end
  end

  // Compare the unit's LBA with every live entry as it leaves the splitter. Its own entry is
  // taken in that cycle, so it is not live yet.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      search_eq[i] = valid_q[i] && (lba_q[i] == search_lba_i);
    end
  end

  // Expand the pairs: older[i][j] is set when entry j was allocated before entry i
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      for (int j = 0; j < Depth; j++) begin
        if (i > j) begin
          older[i][j] = after_q[(i-1)*i/2+j];
        end else if (i < j) begin
          older[i][j] = !after_q[(j-1)*j/2+i];
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  // Pick the youngest match through the age bits in stage S
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic younger_hit;
      younger_hit = 1'b0;
      for (int j = 0; j < Depth; j++) begin
        younger_hit = younger_hit | (match_q[j] & older[j][i]);
      end
      youngest[i] = match_q[i] & !younger_hit;
    end
  end

  // Read the picked entry through a onehot select in stage C
  always_comb begin
    hit_idx = '0;
    hit_trim_o = 1'b0;
    hit_handle_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (pick_q[i]) begin
        hit_idx = hit_idx | WinIdxW'(i);
        hit_trim_o = hit_trim_o | trim_q[i];
        hit_handle_o = hit_handle_o | handle_q[i];
      end
    end
  end

  assign hit_o = |pick_q;
  assign hit_retiring = |(pick_q & retire_vec);

  // A trim waits on any older entry, a write only on an older trim
  assign commit_blocked_o = hit_o && !hit_retiring && (commit_trim_i || hit_trim_o);

  // Clear waits whose older entry retires now
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      wait_clear[i] = (retire_write_i && (dep_q[i] == retire_write_idx_i)) ||
          (retire_trim_i && (dep_q[i] == retire_trim_idx_i));
    end
  end

  assign wait_o = wait_q[wait_idx_i];

  // Find the lowest trim released from its wait
  assign park_ready = parked_q & ~wait_q & valid_q;

  always_comb begin
    park_found = 1'b0;
    park_idx   = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (park_ready[i]) begin
        park_found = 1'b1;
        park_idx   = WinIdxW'(i);
      end
    end
    park_vec = '0;
    if (park_take_i) begin
      park_vec[park_idx] = 1'b1;
    end
  end

  assign park_valid_o = park_found;
  assign park_idx_o   = park_idx;
  assign park_lba_o   = lba_q[park_idx];
  assign park_tag_o   = TagW'(handle_q[park_idx]);

  // Entry control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      trim_q <= '0;
      wait_q <= '0;
      dep_write_q <= '0;
      parked_q <= '0;
      match_q <= '0;
      pick_q <= '0;
      for (int i = 0; i < Depth; i++) begin
        dep_q[i] <= '0;
      end
    end else begin
      valid_q <= (valid_q & ~retire_vec) | alloc_vec;

      // Drop matches of retired or reused entries so a stalled unit never sees a newer entry.
      // Once the youngest match is picked, the older ones no longer count, because entries of
      // one LBA retire in age order.
      if (search_load_i) begin
        match_q <= search_eq & ~retire_vec;
      end else begin
        match_q <= match_q & ~retire_vec & ~alloc_vec;
      end
      if (pick_load_i) begin
        pick_q <= youngest & ~retire_vec & ~alloc_vec;
      end else begin
        pick_q <= pick_q & ~retire_vec & ~alloc_vec;
      end

      for (int i = 0; i < Depth; i++) begin
        if (alloc_vec[i]) begin
          trim_q[i]   <= alloc_trim_i;
          wait_q[i]   <= 1'b0;
          parked_q[i] <= 1'b0;
        end else if (commit_vec[i] && commit_blocked_o) begin
          wait_q[i] <= 1'b1;
          dep_q[i] <= hit_idx;
          dep_write_q[i] <= !hit_trim_o;
          parked_q[i] <= commit_trim_i;
        end else begin
          if (wait_clear[i]) begin
            wait_q[i] <= 1'b0;
          end
          if (park_vec[i]) begin
            parked_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Age order. The new entry is younger than every other entry, live or not.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (alloc_i) begin
      for (int i = 1; i < Depth; i++) begin
        for (int j = 0; j < i; j++) begin
          if (alloc_vec[i]) begin
            after_q[(i-1)*i/2+j] <= 1'b1;
          end else if (alloc_vec[j]) begin
            after_q[(i-1)*i/2+j] <= 1'b0;
          end
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (alloc_vec[i]) begin
        lba_q[i] <= alloc_lba_i;
        handle_q[i] <= alloc_trim_i ? HandleW'(alloc_tag_i) : alloc_handle_i;
      end
    end
  end

  // Ask the host stream to pad while a trim waits on a write
  assign pad_vec = valid_q & trim_q & wait_q & dep_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_req_q <= 1'b0;
    end else begin
      pad_req_q <= |pad_vec;
    end
  end

  assign pad_req_o = pad_req_q;
  assign empty_o   = (valid_q == '0);

  `MDN_ASSERT(mdn_front_window_alloc_free, alloc_i |-> free_found)
  `MDN_ASSERT(mdn_front_window_pick_onehot, $onehot0(pick_q))
  `MDN_ASSERT(mdn_front_window_search_alone, search_load_i |-> (search_eq & alloc_vec) == '0)
  `MDN_ASSERT(mdn_front_window_retire_live, retire_write_i |-> valid_q[retire_write_idx_i])
  `MDN_ASSERT(mdn_front_window_retire_trim,
              retire_trim_i |-> valid_q[retire_trim_idx_i] && trim_q[retire_trim_idx_i])
  `MDN_ASSERT(mdn_front_window_retire_write_kind, retire_write_i |-> !trim_q[retire_write_idx_i])
  `MDN_ASSERT(mdn_front_window_retire_distinct,
              retire_write_i && retire_trim_i |-> retire_write_idx_i != retire_trim_idx_i)
  `MDN_ASSERT(mdn_front_window_wait_live, (wait_q & ~valid_q) == '0)
  `MDN_ASSERT(mdn_front_window_commit_live, commit_i |-> valid_q[commit_idx_i])
  `MDN_ASSERT(mdn_front_window_park_take, park_take_i |-> park_found)
  `MDN_ASSERT(mdn_front_window_park_trim, park_found |-> trim_q[park_idx])
  `MDN_ASSERT_KNOWN(mdn_front_window_retire_known, retire_write_i)
  `MDN_COVER(mdn_front_window_full, valid_q == '1)
  `MDN_COVER(mdn_front_window_trim_waits_write, |pad_vec)

endmodule
