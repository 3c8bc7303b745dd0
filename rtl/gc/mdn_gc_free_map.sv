// Free index map

`include "mdn_assert.svh"

module mdn_gc_free_map #(
    parameter int unsigned Entries = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Indices returned this cycle
    input logic [Entries-1:0] return_i,

    // Lowest free index
    output logic                       take_valid_o,
    input  logic                       take_i,
    output logic [$clog2(Entries)-1:0] take_idx_o
);

  localparam int unsigned IdxW = $clog2(Entries);

  logic [Entries-1:0] free_q;
  logic [Entries-1:0] take_vec;
  logic [IdxW-1:0] low_idx;

  // Find the lowest free index
  always_comb begin
    low_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        low_idx = IdxW'(i);
      end
    end
  end

  assign take_valid_o = (free_q != '0);
  assign take_idx_o   = low_idx;

  always_comb begin
    take_vec = '0;
    if (take_i) begin
      take_vec[low_idx] = 1'b1;
    end
  end

  // Update the map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else begin
      free_q <= (free_q & ~take_vec) | return_i;
    end
  end

  `MDN_ASSERT(mdn_gc_free_map_take_valid, take_i |-> take_valid_o)
  `MDN_ASSERT(mdn_gc_free_map_return_out, (return_i & free_q) == '0)
  `MDN_ASSERT_KNOWN(mdn_gc_free_map_take_known, take_i)
  `MDN_COVER(mdn_gc_free_map_two_returns, !$onehot0(return_i))

endmodule
