// Round-robin arbiter

`include "mdn_assert.svh"

module mdn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Pick the lowest request at or above the pointer, else the lowest overall
  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req_i & (~req_i + 1'b1);
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // Move the pointer past the granted index
  assign mask_d = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i) begin
      mask_q <= mask_d;
    end
  end

  `MDN_ASSERT_INIT(mdn_rr_arb_size_check, N >= 1)

  `MDN_ASSERT(mdn_rr_arb_onehot, $onehot0(gnt_o))
  `MDN_ASSERT(mdn_rr_arb_grant_requested, (gnt_o & ~req_i) == '0)
  `MDN_ASSERT(mdn_rr_arb_work_conserving, (req_i != '0) |-> (gnt_o != '0))
  `MDN_ASSERT(mdn_rr_arb_advance_granted, advance_i |-> (gnt_o != '0))
  `MDN_ASSERT_KNOWN(mdn_rr_arb_req_known, req_i)
  `MDN_ASSERT_KNOWN(mdn_rr_arb_advance_known, advance_i)

endmodule
