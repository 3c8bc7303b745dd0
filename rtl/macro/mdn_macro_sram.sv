// Single-port SRAM macro model

module mdn_macro_sram #(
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

  localparam int unsigned Chunks = (Width + 31) / 32;

  logic [Width-1:0] storage[Words];

  // Count this macro, then fill it with random words on request, else leave it unknown
  initial begin
    mdn_macro_tally_pkg::add(Words, Width);
    if ($test$plusargs("mdn_ram_random")) begin
      for (int unsigned word = 0; word < Words; word++) begin
        logic [Width-1:0] value;
        value = '0;
        for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
          value = Width'({value, $urandom});
        end
        storage[word] = value;
      end
    end
  end

  // Write, or read with the output held until the next read
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
