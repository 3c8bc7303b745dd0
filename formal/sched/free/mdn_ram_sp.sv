// Single-port RAM with free read data

module mdn_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned FlopBitsMax = 1024
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  // Load the read register from an undriven wire, which the script makes free in every
  // cycle. The wire has this one use, so every reader of the register sees the same word.
  logic [Width-1:0] free_data;
  logic [Width-1:0] read_q;

  always_ff @(posedge clk_i) begin
    read_q <= free_data;
  end

  assign rdata_o = read_q;

  logic unused_inputs;
  assign unused_inputs = ^{req_i, we_i, addr_i, wdata_i};

endmodule
