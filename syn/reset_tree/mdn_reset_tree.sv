// Top-level reset tree

// Timing harness of the block's reset distribution, not part of the design. It holds the block's
// reset synchronizer and drives one output for the rst_ni pin of each laid-out unit, so that the
// layout builds and times the top-level part of the reset tree on its own.

module mdn_reset_tree #(
    parameter int unsigned Units = 11
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [Units-1:0] unit_rst_no
);

  logic rst_n;

  mdn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Fan out to the unit pins
  assign unit_rst_no = {Units{rst_n}};

endmodule
