// Two-port register file macro model

module mdn_macro_regfile #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(Words)-1:0] raddr_in,
    input  logic [$clog2(Words)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,
    output logic [        Width-1:0] rdata_out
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

  // Write the bits under the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the word as it stood before a write on the same edge
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
