// Reset synchronizer

`include "mdn_assert.svh"

module mdn_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  // Gate with the raw reset as well, so the output falls in the same instant as the input even
  // when the flops already hold zero and no clear edge reaches them
  assign rst_no = sync_q && rst_ni;

  `MDN_ASSERT(mdn_rst_sync_order, sync_q |-> meta_q)
  `MDN_COVER(mdn_rst_sync_release, $rose(sync_q))

endmodule
