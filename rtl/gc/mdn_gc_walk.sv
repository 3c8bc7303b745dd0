// Walk over data positions

`include "mdn_assert.svh"

module mdn_gc_walk
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Member mask and rotation of the superblock record, held by the fetch stage from setup until
    // the walks of the job end
    input  logic                 setup_valid_i,
    output logic                 setup_ready_o,
    input  logic [  NumDies-1:0] member_i,
    input  logic [GroupPosW-1:0] rotation_i,
    output logic                 setup_done_o,
    output logic                 no_data_o,

    // Walk from a row for a number of positions
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  logic [   PageW-1:0] cmd_row_i,
    input  logic [PageSeqW-1:0] cmd_count_i,

    // Positions in placement order
    output logic    pos_valid_o,
    input  logic    pos_ready_i,
    output gc_pos_t pos_o
);

  localparam logic [DieIdxW-1:0] LastDie = DieIdxW'(NumDies - 1);
  localparam logic [GroupPosW-1:0] LastGroupPos = GroupPosW'(GroupWidth - 1);

  typedef enum logic [1:0] {
    WK_IDLE,
    WK_SETUP,
    WK_READY,
    WK_WALK
  } walk_state_e;

  walk_state_e state_q;
  logic [DieSpan-1:0] member_span;
  logic [DieIdxW-1:0] die_q;
  logic [GroupPosW-1:0] group_pos_q;
  logic [GroupIdxW-1:0] group_q;
  logic [PageW-1:0] row_q;
  logic [PageSeqW-1:0] remain_q;
  logic any_data_q;

  // Group table
  logic [MemberCountW-1:0] group_count_q[NumGroups];
  logic [GroupPosW-1:0] group_parity_q[NumGroups];
  logic [MemberCountW-1:0] cur_count;
  logic [GroupPosW-1:0] cur_parity;

  // Setup accumulators of the current group
  logic [MemberCountW-1:0] acc_count_q;
  logic acc_above_q;
  logic [GroupPosW-1:0] acc_above_pos_q;
  logic acc_low_q;
  logic [GroupPosW-1:0] acc_low_pos_q;

  logic die_member;
  logic group_end;
  logic [MemberCountW-1:0] count_next;
  logic above_next;
  logic [GroupPosW-1:0] above_pos_next;
  logic low_next;
  logic [GroupPosW-1:0] low_pos_next;
  logic is_data;
  logic out_free;
  logic step;
  logic row_end;

  assign die_member = member_span[die_q];
  assign member_span = DieSpan'(member_i);
  assign group_end = (group_pos_q == LastGroupPos) || (die_q == LastDie);
  assign row_end = (die_q == LastDie);

  // Fold the die into its group
  always_comb begin
    count_next = acc_count_q;
    above_next = acc_above_q;
    above_pos_next = acc_above_pos_q;
    low_next = acc_low_q;
    low_pos_next = acc_low_pos_q;
    if (die_member) begin
      count_next = acc_count_q + 1'b1;
      if (!acc_above_q && (group_pos_q >= rotation_i)) begin
        above_next = 1'b1;
        above_pos_next = group_pos_q;
      end
      if (!acc_low_q) begin
        low_next = 1'b1;
        low_pos_next = group_pos_q;
      end
    end
  end

  // Select the current group's count and parity position
  always_comb begin
    cur_count  = '0;
    cur_parity = '0;
    for (int group = 0; group < NumGroups; group++) begin
      if (group_q == GroupIdxW'(group)) begin
        cur_count  = group_count_q[group];
        cur_parity = group_parity_q[group];
      end
    end
  end

  // Data member of a usable group, not its parity die
  assign is_data = die_member && (cur_count >= MemberCountW'(2)) && (group_pos_q != cur_parity);

  assign pos_valid_o = (state_q == WK_WALK) && is_data;
  assign pos_o = '{die: die_q, row: row_q, last: (remain_q == PageSeqW'(1))};
  assign out_free = !is_data || pos_ready_i;
  assign step = (state_q == WK_WALK) && out_free;

  assign setup_ready_o = (state_q == WK_IDLE) || (state_q == WK_READY);
  assign setup_done_o = (state_q == WK_READY);
  assign no_data_o = !any_data_q;
  assign cmd_ready_o = (state_q == WK_READY);

  // Run setup, then walks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WK_IDLE;
      die_q <= '0;
      group_pos_q <= '0;
      group_q <= '0;
      row_q <= '0;
      remain_q <= '0;
      any_data_q <= 1'b0;
      acc_count_q <= '0;
      acc_above_q <= 1'b0;
      acc_above_pos_q <= '0;
      acc_low_q <= 1'b0;
      acc_low_pos_q <= '0;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        group_count_q[group]  <= '0;
        group_parity_q[group] <= '0;
      end
    end else begin
      unique case (state_q)
        WK_IDLE, WK_READY: begin
          if (setup_valid_i) begin
            state_q <= WK_SETUP;
            die_q <= '0;
            group_pos_q <= '0;
            group_q <= '0;
            any_data_q <= 1'b0;
            acc_count_q <= '0;
            acc_above_q <= 1'b0;
            acc_low_q <= 1'b0;
          end else if (cmd_valid_i && (state_q == WK_READY)) begin
            state_q <= (cmd_count_i == '0) ? WK_READY : WK_WALK;
            row_q <= cmd_row_i;
            remain_q <= cmd_count_i;
            die_q <= '0;
            group_pos_q <= '0;
            group_q <= '0;
          end
        end

        WK_SETUP: begin
          if (group_end) begin
            group_count_q[group_q]  <= count_next;
            group_parity_q[group_q] <= above_next ? above_pos_next : low_pos_next;
            if (count_next >= MemberCountW'(2)) begin
              any_data_q <= 1'b1;
            end
            acc_count_q <= '0;
            acc_above_q <= 1'b0;
            acc_low_q <= 1'b0;
            group_pos_q <= '0;
            group_q <= group_q + 1'b1;
          end else begin
            acc_count_q <= count_next;
            acc_above_q <= above_next;
            acc_above_pos_q <= above_pos_next;
            acc_low_q <= low_next;
            acc_low_pos_q <= low_pos_next;
            group_pos_q <= group_pos_q + 1'b1;
          end
          die_q <= die_q + 1'b1;
          if (row_end) begin
            state_q <= WK_READY;
            die_q   <= '0;
            group_q <= '0;
          end
        end

        WK_WALK: begin
          if (step) begin
            if (pos_valid_o && (remain_q == PageSeqW'(1))) begin
              state_q <= WK_READY;
            end
            if (pos_valid_o) begin
              remain_q <= remain_q - 1'b1;
            end
            if (row_end) begin
              die_q <= '0;
              group_pos_q <= '0;
              group_q <= '0;
              row_q <= row_q + 1'b1;
            end else begin
              die_q <= die_q + 1'b1;
              if (group_pos_q == LastGroupPos) begin
                group_pos_q <= '0;
                group_q <= group_q + 1'b1;
              end else begin
                group_pos_q <= group_pos_q + 1'b1;
              end
            end
          end
        end

        default: state_q <= WK_IDLE;
      endcase
    end
  end

  `MDN_ASSERT_HANDSHAKE(mdn_gc_walk_pos, pos_valid_o, pos_ready_i, pos_o)
  `MDN_ASSERT(mdn_gc_walk_walk_has_data, (state_q == WK_WALK) |-> any_data_q)
  `MDN_ASSERT(mdn_gc_walk_cmd_ready, cmd_valid_i && cmd_ready_o |-> !setup_valid_i)

`ifdef MDN_ASSERTIONS_ON
  // Check that the record stays put while it is read
  logic record_read;

  assign record_read = (state_q == WK_SETUP) || (state_q == WK_WALK);

  `MDN_ASSERT(mdn_gc_walk_member_held, record_read |=> $stable(member_i))
  `MDN_ASSERT(mdn_gc_walk_rotation_held, record_read |=> $stable(rotation_i))
`endif

endmodule
