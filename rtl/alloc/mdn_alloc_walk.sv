// Stream member walk

`include "mdn_assert.svh"

module mdn_alloc_walk
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Superblock roles
    input  logic                 start_i,
    input  logic [  NumDies-1:0] member_i,
    input  logic [GroupPosW-1:0] rotation_i,
    input  logic                 clear_i,
    output logic                 ready_o,
    output logic [  NumDies-1:0] member_o,

    // Next data page position
    output logic             slot_valid_o,
    output logic [ DieW-1:0] slot_die_o,
    output logic [PageW-1:0] slot_row_o,
    output logic             slot_first_o,
    output logic             slot_last_o,
    output logic [ DieW-1:0] parity_die_o,
    output logic             row_touched_o,
    output logic             exhausted_o,
    input  logic             take_i,
    input  logic             jump_i
);

  localparam int unsigned GroupIdxW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  // Round the group tables up to a power of two so that every index is in range
  localparam int unsigned GroupSlots = 1 << GroupIdxW;
  localparam int unsigned MemberCountW = GroupPosW + 1;
  localparam int unsigned LastGroupSize = NumDies - (NumGroups - 1) * GroupWidth;
  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(NumGroups - 1);
  localparam logic [DieIdxW:0] LastDie = (DieIdxW + 1)'(NumDies - 1);
  localparam logic [RowCountW-1:0] RowLimit = RowCountW'(PagesPerBlock);

  typedef enum logic [1:0] {
    WalkIdle = 2'd0,
    WalkScan = 2'd1,
    WalkRun  = 2'd2
  } walk_state_e;

  walk_state_e state_q;
  logic [NumDies-1:0] member_q;
  logic [DieSpan-1:0] member_span;
  logic [GroupPosW-1:0] rotation_q;
  logic [GroupSlots-1:0][GroupPosW-1:0] parity_off_q;
  logic [GroupSlots-1:0][MemberCountW-1:0] count_q;

  // Scan position and group statistics
  logic [DieIdxW:0] scan_die_q;
  logic [GroupPosW-1:0] scan_off_q;
  logic [GroupIdxW-1:0] scan_group_q;
  logic [MemberCountW-1:0] scan_count_q;
  logic scan_hi_found_q;
  logic [GroupPosW-1:0] scan_hi_q;
  logic scan_lo_found_q;
  logic [GroupPosW-1:0] scan_lo_q;

  // Walk position
  logic [RowCountW-1:0] row_q;
  logic [GroupIdxW-1:0] group_q;
  logic [DieIdxW:0] base_q;
  logic [GroupPosW:0] off_q;
  logic [MemberCountW-1:0] k_q;
  logic slot_valid_q;
  logic [DieIdxW-1:0] slot_die_q;
  logic slot_first_q;
  logic slot_last_q;
  logic touched_q;

  logic [GroupPosW:0] group_size;
  logic [GroupPosW:0] scan_group_size;
  logic scan_member;
  logic scan_group_end;
  logic [MemberCountW-1:0] scan_count_next;
  logic [GroupPosW-1:0] scan_parity;
  logic [DieIdxW-1:0] cur_die;
  logic group_live;
  logic group_done;
  logic cur_data;
  logic [RowCountW-1:0] row_next;

  assign scan_group_size = (scan_group_q == LastGroup) ? (GroupPosW + 1)'(LastGroupSize) :
                                                         (GroupPosW + 1)'(GroupWidth);
  assign member_span = DieSpan'(member_q);
  assign scan_member = member_span[scan_die_q[DieIdxW-1:0]];
  assign scan_group_end = ({1'b0, scan_off_q} == scan_group_size - 1'b1);
  assign scan_count_next = scan_count_q + MemberCountW'(scan_member);

  // Pick the parity position at or above the rotation, else wrap to the lowest member
  always_comb begin
    if (scan_hi_found_q) begin
      scan_parity = scan_hi_q;
    end else if (scan_member && scan_off_q >= rotation_q) begin
      scan_parity = scan_off_q;
    end else if (scan_lo_found_q) begin
      scan_parity = scan_lo_q;
    end else begin
      scan_parity = scan_off_q;
    end
  end

  assign group_size = (group_q == LastGroup) ? (GroupPosW + 1)'(LastGroupSize) :
                                               (GroupPosW + 1)'(GroupWidth);
  assign cur_die = DieIdxW'(base_q + (DieIdxW + 1)'(off_q));
  assign group_live = (count_q[group_q] >= MemberCountW'(2));
  assign group_done = !group_live || (off_q >= group_size);
  assign cur_data = member_span[cur_die] && (off_q[GroupPosW-1:0] != parity_off_q[group_q]);
  assign row_next = row_q + 1'b1;

  // Scan the dies one per cycle at open
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      member_q <= '0;
      rotation_q <= '0;
      parity_off_q <= '0;
      count_q <= '0;
      scan_die_q <= '0;
      scan_off_q <= '0;
      scan_group_q <= '0;
      scan_count_q <= '0;
      scan_hi_found_q <= 1'b0;
      scan_hi_q <= '0;
      scan_lo_found_q <= 1'b0;
      scan_lo_q <= '0;
    end else if (clear_i) begin
      state_q <= WalkIdle;
    end else if (start_i) begin
      state_q <= WalkScan;
      member_q <= member_i;
      rotation_q <= rotation_i;
      scan_die_q <= '0;
      scan_off_q <= '0;
      scan_group_q <= '0;
      scan_count_q <= '0;
      scan_hi_found_q <= 1'b0;
      scan_lo_found_q <= 1'b0;
    end else if (state_q == WalkScan) begin
      if (scan_member && scan_off_q >= rotation_q && !scan_hi_found_q) begin
        scan_hi_found_q <= 1'b1;
        scan_hi_q <= scan_off_q;
      end
      if (scan_member && !scan_lo_found_q) begin
        scan_lo_found_q <= 1'b1;
        scan_lo_q <= scan_off_q;
      end
      scan_count_q <= scan_count_next;
      scan_off_q   <= scan_off_q + 1'b1;
      scan_die_q   <= scan_die_q + 1'b1;

      // Store the group entry at its last die
      if (scan_group_end) begin
        parity_off_q[scan_group_q] <= scan_parity;
        count_q[scan_group_q] <= scan_count_next;
        scan_group_q <= scan_group_q + 1'b1;
        scan_off_q <= '0;
        scan_count_q <= '0;
        scan_hi_found_q <= 1'b0;
        scan_lo_found_q <= 1'b0;
      end
      if (scan_die_q == LastDie) begin
        state_q <= WalkRun;
      end
    end
  end

  // Step to the next data member one die per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      group_q <= '0;
      base_q <= '0;
      off_q <= '0;
      k_q <= '0;
      slot_valid_q <= 1'b0;
      slot_die_q <= '0;
      slot_first_q <= 1'b0;
      slot_last_q <= 1'b0;
      touched_q <= 1'b0;
    end else if (start_i || clear_i) begin
      row_q <= '0;
      group_q <= '0;
      base_q <= '0;
      off_q <= '0;
      k_q <= '0;
      slot_valid_q <= 1'b0;
      touched_q <= 1'b0;
    end else if (state_q == WalkRun) begin
      if (jump_i) begin
        if (touched_q) begin
          row_q <= row_next;
        end
        group_q <= '0;
        base_q <= '0;
        off_q <= '0;
        k_q <= '0;
        slot_valid_q <= 1'b0;
        touched_q <= 1'b0;
      end else if (take_i) begin
        slot_valid_q <= 1'b0;
        off_q <= off_q + 1'b1;
        k_q <= k_q + 1'b1;
        touched_q <= 1'b1;
      end else if (!slot_valid_q && row_q != RowLimit) begin
        if (group_done) begin
          off_q <= '0;
          k_q   <= '0;
          if (group_q == LastGroup) begin
            group_q <= '0;
            base_q <= '0;
            row_q <= row_next;
            touched_q <= 1'b0;
          end else begin
            group_q <= group_q + 1'b1;
            base_q  <= base_q + (DieIdxW + 1)'(GroupWidth);
          end
        end else if (cur_data) begin
          slot_valid_q <= 1'b1;
          slot_die_q   <= cur_die;
          slot_first_q <= (k_q == '0);
          slot_last_q  <= (k_q == count_q[group_q] - MemberCountW'(2));
        end else begin
          off_q <= off_q + 1'b1;
        end
      end
    end
  end

  assign ready_o = (state_q == WalkRun);
  assign member_o = member_q;
  assign slot_valid_o = (state_q == WalkRun) && slot_valid_q;
  assign slot_die_o = DieW'(slot_die_q);
  assign slot_row_o = PageW'(row_q);
  assign slot_first_o = slot_first_q;
  assign slot_last_o = slot_last_q;
  assign parity_die_o = DieW'(base_q + (DieIdxW + 1)'(parity_off_q[group_q]));
  assign row_touched_o = touched_q;
  assign exhausted_o = (state_q == WalkRun) && (row_q == RowLimit);

  `MDN_ASSERT(mdn_alloc_walk_take_valid, take_i |-> slot_valid_o)
  `MDN_ASSERT(mdn_alloc_walk_jump_boundary, jump_i |-> (slot_valid_o && slot_first_o) || !touched_q)
  `MDN_ASSERT(mdn_alloc_walk_slot_member, slot_valid_o |-> member_q[slot_die_q])
  `MDN_ASSERT(mdn_alloc_walk_row_range, row_q <= RowLimit)
  `MDN_ASSERT_KNOWN(mdn_alloc_walk_take_known, take_i)

endmodule
