// Slot macro without data for the parity proof

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  // Leave the read data undriven, so the solver picks it in every cycle. The proof counts units
  // and never looks at a word.
  logic unused_in;
  assign unused_in = ^{clk, ce_in, we_in, addr_in, wd_in};

endmodule
