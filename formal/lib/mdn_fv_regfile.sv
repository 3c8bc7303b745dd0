// Two-port register file model for the proofs

module mdn_fv_regfile #(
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

  logic [Width-1:0] storage[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
