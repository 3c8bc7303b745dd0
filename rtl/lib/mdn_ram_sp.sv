// Single-port RAM wrapper

`include "mdn_assert.svh"

module mdn_ram_sp
  import mdn_ram_pkg::*;
#(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 256,
    // Largest array kept in flops
    parameter int unsigned FlopBitsMax = 1024
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Words)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned NumMacros = 6;

  // Platform macros: fakeram7_256x256, fakeram7_64x256, fakeram7_128x64, fakeram7_256x32,
  // fakeram7_64x25, fakeram7_256x34
  localparam macro_dims_t MacroWordsTable = {
    32'd0, 32'd0, 32'd256, 32'd64, 32'd256, 32'd128, 32'd64, 32'd256
  };
  localparam macro_dims_t MacroWidthTable = {
    32'd0, 32'd0, 32'd34, 32'd25, 32'd32, 32'd64, 32'd256, 32'd256
  };

  localparam bit UseFlops = (Words * Width <= FlopBitsMax);
  localparam int unsigned MacroKind = pick_macro(
      Words, Width, NumMacros, MacroWordsTable, MacroWidthTable
  );
  localparam int unsigned MacroWords = MacroWordsTable[MacroKind];
  localparam int unsigned MacroWidth = MacroWidthTable[MacroKind];
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroWidth - Width;

  logic read;

  assign read = req_i && !we_i;

  if (UseFlops) begin : gen_flops

    logic [Width-1:0] storage_q [Words];
    logic [Width-1:0] read_word;
    logic [Width-1:0] rdata_q;

    // Write one word
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
    end

    // Pick the word, by a full mux where the address can pass the end
    if (Words == (1 << AddrW)) begin : gen_read_index
      assign read_word = storage_q[addr_i];
    end else begin : gen_read_mux
      always_comb begin
        read_word = '0;
        for (int unsigned word = 0; word < Words; word++) begin
          if (addr_i == AddrW'(word)) begin
            read_word = storage_q[word];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_row[Rows];
    logic [Cols*MacroWidth-1:0] row_word;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] row_q;

    // Split the address into row and macro word
    if (Rows > 1) begin : gen_row_addr
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row_sel = RowW'(addr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign macro_addr = MacroAddrW'(addr_i);
      assign row_sel = '0;
    end

    // Remember the row of the last read for the output select
    always_ff @(posedge clk_i) begin
      if (read) begin
        row_q <= row_sel;
      end
    end

    if (PadW > 0) begin : gen_pad
      assign wdata_wide = {{PadW{1'b0}}, wdata_i};
    end else begin : gen_no_pad
      assign wdata_wide = wdata_i;
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_ce;

      assign row_ce = req_i && (row_sel == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (MacroKind == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 2) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 4) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_row[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row of the last read
    always_comb begin
      row_word = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (row_q == RowW'(row)) begin
          row_word = rdata_row[row];
        end
      end
    end

    // Drop the padding columns
    if (PadW > 0) begin : gen_out_pad
      logic [PadW-1:0] unused_pad;
      assign {unused_pad, rdata_o} = row_word;
    end else begin : gen_out
      assign rdata_o = row_word;
    end

  end

  `MDN_ASSERT_INIT(mdn_ram_sp_size_check, Words >= 2 && Width >= 1)
  `MDN_ASSERT_INIT(mdn_ram_sp_flop_limit, !UseFlops || Words * Width <= 1024)

  // The wrapper has no reset, so the checks run from the first edge
  `MDN_ASSERT(mdn_ram_sp_addr_range, req_i |-> {1'b0, addr_i} < (AddrW + 1)'(Words), clk_i, 1'b1)

endmodule
