// Single-port SRAM model for the proofs

module mdn_fv_sram #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Words)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);

  logic [Width-1:0] storage[Words];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
