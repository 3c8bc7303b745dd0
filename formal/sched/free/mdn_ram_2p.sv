// Two-port RAM with free read data

module mdn_ram_2p #(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned FlopBitsMax = 1024
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(Words)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i,
    input  logic [        Width-1:0] wr_mask_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(Words)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o
);

  // Load the read register from an undriven wire, which the script makes free in every
  // cycle. The wire has this one use, so every reader of the register sees the same word.
  logic [Width-1:0] free_data;
  logic [Width-1:0] read_q;

  always_ff @(posedge clk_i) begin
    read_q <= free_data;
  end

  assign rd_data_o = read_q;

  logic unused_inputs;
  assign unused_inputs = ^{wr_en_i, wr_addr_i, wr_data_i, wr_mask_i, rd_en_i, rd_addr_i};

endmodule
