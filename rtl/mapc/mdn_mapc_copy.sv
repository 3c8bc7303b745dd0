// Map cache visited flags of a clean pass

`include "mdn_assert.svh"

module mdn_mapc_copy
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pass state
    input logic pass_start_i,
    input logic pass_walking_i,

    // Ways that need no write-back, one word per set
    input logic [NumWays-1:0] spare_i[NumSets],

    // Tag stage: the flags of its set, and the way it visits
    input  logic [SetIdxW-1:0] s2_set_i,
    output logic [NumWays-1:0] s2_visited_o,
    input  logic               visit_valid_i,
    input  logic [WayIdxW-1:0] visit_way_i,

    // Issue stage: the flags of the fill candidates' sets
    input  logic [SetIdxW-1:0] fill_set_i,
    output logic [NumWays-1:0] fill_visited_o,
    input  logic [SetIdxW-1:0] wbfill_set_i,
    output logic [NumWays-1:0] wbfill_visited_o,

    // Sets in which a modifying request may need a copy
    output logic [NumSets-1:0] copy_sets_o
);

  localparam int unsigned SettleCycles = 2;

  logic [NumWays-1:0] visited_q[NumSets];
  logic [SettleCycles-1:0] settle_q;

  // Clear every flag as a pass starts, else set the way that the tag stage visits. The same set
  // is never in the tag stage and at issue together, so the flags need no bypass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < NumSets; set++) begin
        visited_q[set] <= '0;
      end
    end else if (pass_start_i) begin
      for (int set = 0; set < NumSets; set++) begin
        visited_q[set] <= '0;
      end
    end else if (visit_valid_i) begin
      visited_q[s2_set_i][visit_way_i] <= 1'b1;
    end
  end

  assign s2_visited_o = visited_q[s2_set_i];
  assign fill_visited_o = visited_q[fill_set_i];
  assign wbfill_visited_o = visited_q[wbfill_set_i];

  // An operation whose tag stage was at or before the start sets its dirty bit up to a cycle
  // later without a flag, so count every set for two cycles after the start. From then on a
  // way becomes dirty only once it is visited, and the sets only shrink.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[SettleCycles-2:0], pass_start_i};
    end
  end

  // Mark the sets that hold a dirty way not yet visited
  for (genvar set = 0; set < NumSets; set++) begin : gen_sets
    assign copy_sets_o[set] = pass_walking_i &&
        ((settle_q != '0) || ((~spare_i[set] & ~visited_q[set]) != '0));
  end

  // The arbiter grants by these sets, so a set must never join them while the walk goes on
  `MDN_ASSERT(mdn_mapc_copy_sets_shrink,
              $past(pass_walking_i) && pass_walking_i |-> (copy_sets_o & ~$past(copy_sets_o)) == '0)
  `MDN_COVER(mdn_mapc_copy_cover_settle, pass_walking_i && (settle_q != '0))

endmodule
