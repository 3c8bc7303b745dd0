// GC destination size

`include "mdn_assert.svh"

module mdn_gc_space
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Members of the superblock opened last by either stream
    input logic               opened_valid_i,
    input logic [NumDies-1:0] opened_member_i,

    // Data units of such a superblock, and the highest valid count of a victim whose relocation
    // frees space
    output logic                   known_o,
    output logic [ValidCountW-1:0] capacity_o,
    output logic [ValidCountW-1:0] gain_limit_o
);

  localparam int unsigned LastGroupSize = NumDies - (NumGroups - 1) * GroupWidth;
  localparam int unsigned RowDataW = $clog2(NumDies + 1);
  localparam int unsigned UnitsPerDataDie = SectorsPerPage * (PagesPerBlock - 1);
  localparam logic [DieIdxW:0] LastDie = (DieIdxW + 1)'(NumDies - 1);
  localparam logic [GroupIdxW-1:0] LastGroup = GroupIdxW'(NumGroups - 1);

  typedef enum logic [1:0] {
    SpaceIdle  = 2'd0,
    SpaceScan  = 2'd1,
    SpaceSize  = 2'd2,
    SpaceLimit = 2'd3
  } space_state_e;

  space_state_e state_q;
  logic [DieSpan-1:0] member_q;
  logic [DieIdxW:0] die_q;
  logic [GroupPosW-1:0] off_q;
  logic [GroupIdxW-1:0] group_q;
  logic [MemberCountW-1:0] count_q;
  logic [RowDataW-1:0] row_data_q;
  logic [MemberCountW-1:0] widest_q;
  logic [ValidCountW-1:0] capacity_q;
  logic [ValidCountW-1:0] margin_q;
  logic known_q;
  logic [ValidCountW-1:0] gain_limit_q;

  logic [GroupPosW:0] group_size;
  logic group_end;
  logic [MemberCountW-1:0] count_next;
  logic [MemberCountW-1:0] group_data;

  assign group_size = (group_q == LastGroup) ? (GroupPosW + 1)'(LastGroupSize) :
                                               (GroupPosW + 1)'(GroupWidth);
  assign group_end = ({1'b0, off_q} == group_size - 1'b1);
  assign count_next = count_q + MemberCountW'(member_q[die_q[DieIdxW-1:0]]);

  // A group of fewer than two members is skipped, and one member of a live group holds parity
  assign group_data = (count_next >= MemberCountW'(2)) ? count_next - 1'b1 : '0;

  // Count the data pages of a row one die a cycle, then size the superblock. A new open during
  // the count starts it again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SpaceIdle;
      member_q <= '0;
      die_q <= '0;
      off_q <= '0;
      group_q <= '0;
      count_q <= '0;
      row_data_q <= '0;
      widest_q <= '0;
      capacity_q <= '0;
      margin_q <= '0;
      known_q <= 1'b0;
      gain_limit_q <= '0;
    end else if (opened_valid_i) begin
      state_q <= SpaceScan;
      member_q <= DieSpan'(opened_member_i);
      die_q <= '0;
      off_q <= '0;
      group_q <= '0;
      count_q <= '0;
      row_data_q <= '0;
      widest_q <= '0;
    end else begin
      unique case (state_q)
        SpaceScan: begin
          count_q <= count_next;
          off_q   <= off_q + 1'b1;
          die_q   <= die_q + 1'b1;
          if (group_end) begin
            row_data_q <= row_data_q + RowDataW'(group_data);
            if (group_data > widest_q) begin
              widest_q <= group_data;
            end
            count_q <= '0;
            off_q   <= '0;
            group_q <= group_q + 1'b1;
          end
          if (die_q == LastDie) begin
            state_q <= SpaceSize;
          end
        end

        // Size the data rows, and keep one stripe back for the pad that can end a relocation
        SpaceSize: begin
          capacity_q <= ValidCountW'(row_data_q) * ValidCountW'(UnitsPerDataDie);
          margin_q <= ValidCountW'(widest_q) * ValidCountW'(SectorsPerPage);
          state_q <= SpaceLimit;
        end

        SpaceLimit: begin
          known_q <= 1'b1;
          gain_limit_q <= (capacity_q > margin_q) ? capacity_q - margin_q : '0;
          state_q <= SpaceIdle;
        end

        default: begin
        end
      endcase
    end
  end

  assign known_o = known_q;
  assign capacity_o = capacity_q;
  assign gain_limit_o = gain_limit_q;

  `MDN_ASSERT(mdn_gc_space_die_range, state_q == SpaceScan |-> die_q <= LastDie)
  `MDN_ASSERT(mdn_gc_space_row_data, row_data_q <= RowDataW'(NumDies))

endmodule
