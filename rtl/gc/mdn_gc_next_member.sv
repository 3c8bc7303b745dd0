// Members of the next open

`include "mdn_assert.svh"

module mdn_gc_next_member
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dies left out of newly opened superblocks, and failed dies
    input logic [NumDies-1:0] die_excl_mask_i,
    input logic [NumDies-1:0] die_failed_mask_i,

    // Members that a superblock opened now would get, shown after reset and at each change
    output logic               next_valid_o,
    output logic [NumDies-1:0] next_member_o
);

  logic [NumDies-1:0] excl_q;
  logic [NumDies-1:0] failed_q;
  logic [NumDies-1:0] member_q;
  logic [NumDies-1:0] shown_q;
  logic shown_valid_q;
  logic started_q;
  logic primed_q;

  logic [NumDies-1:0] strict_member;
  logic [NumDies-1:0] loose_member;
  logic [NumGroups-1:0] group_pair;

  // Follow the allocator's choice, which leaves the excluded dies out only while a group of two
  // members remains and otherwise leaves out the failed dies alone. Retired blocks of the
  // superblock that is opened are not known here.
  assign strict_member = ~excl_q;
  assign loose_member  = ~failed_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [GroupWidth-1:0] group_bits;
      group_bits = '0;
      for (int p = 0; p < GroupWidth; p++) begin
        if (g * GroupWidth + p < NumDies) begin
          group_bits[p] = strict_member[g*GroupWidth+p];
        end
      end
      group_pair[g] = (group_bits & (group_bits - 1'b1)) != '0;
    end
  end

  // Register the masks, pick the members, then show them when they change
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_q <= '0;
      failed_q <= '0;
      member_q <= '0;
      shown_q <= '0;
      shown_valid_q <= 1'b0;
      started_q <= 1'b0;
      primed_q <= 1'b0;
    end else begin
      excl_q <= die_excl_mask_i;
      failed_q <= die_failed_mask_i;
      member_q <= (group_pair != '0) ? strict_member : loose_member;
      started_q <= 1'b1;
      primed_q <= started_q;
      shown_q <= member_q;
      shown_valid_q <= started_q && (!primed_q || (member_q != shown_q));
    end
  end

  assign next_valid_o  = shown_valid_q;
  assign next_member_o = shown_q;

  `MDN_ASSERT_KNOWN(mdn_gc_next_member_valid_known, next_valid_o)
  `MDN_ASSERT(mdn_gc_next_member_choice,
              started_q |=> (member_q == ~$past(excl_q)) || (member_q == ~$past(failed_q)))

endmodule
