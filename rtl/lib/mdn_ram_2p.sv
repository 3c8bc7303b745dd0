// Two-port RAM wrapper

`include "mdn_assert.svh"

module mdn_ram_2p
  import mdn_ram_pkg::*;
#(
    parameter int unsigned Words = 128,
    parameter int unsigned Width = 64,
    // Largest array kept in flops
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

  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned NumMacros = 3;

  // Platform macros: fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46
  localparam macro_dims_t MacroWordsTable = {
    32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd32, 32'd64, 32'd128
  };
  localparam macro_dims_t MacroWidthTable = {
    32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd46, 32'd64, 32'd64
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

  // A read of the word being written in the same cycle returns the old word,
  // so a caller that needs the new one must bypass around the wrapper.
  if (UseFlops) begin : gen_flops

    logic [Width-1:0] storage_q [Words];
    logic [Width-1:0] read_word;
    logic [Width-1:0] rd_data_q;

    // Write the bits under the mask
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        storage_q[wr_addr_i] <= (storage_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    // Pick the word, by a full mux where the address can pass the end
    if (Words == (1 << AddrW)) begin : gen_read_index
      assign read_word = storage_q[rd_addr_i];
    end else begin : gen_read_mux
      always_comb begin
        read_word = '0;
        for (int unsigned word = 0; word < Words; word++) begin
          if (rd_addr_i == AddrW'(word)) begin
            read_word = storage_q[word];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= read_word;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros

    logic [Cols*MacroWidth-1:0] wr_data_wide;
    logic [Cols*MacroWidth-1:0] wr_mask_wide;
    logic [Cols*MacroWidth-1:0] rd_data_row[Rows];
    logic [Cols*MacroWidth-1:0] row_word;
    logic [MacroAddrW-1:0] wr_macro_addr;
    logic [MacroAddrW-1:0] rd_macro_addr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] rd_row_q;

    // Split the addresses into row and macro word
    if (Rows > 1) begin : gen_row_addr
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_row = RowW'(wr_addr_i[AddrW-1:MacroAddrW]);
      assign rd_row = RowW'(rd_addr_i[AddrW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign wr_macro_addr = MacroAddrW'(wr_addr_i);
      assign rd_macro_addr = MacroAddrW'(rd_addr_i);
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Remember the row of the last read for the output select
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    if (PadW > 0) begin : gen_pad
      assign wr_data_wide = {{PadW{1'b0}}, wr_data_i};
      assign wr_mask_wide = {{PadW{1'b0}}, wr_mask_i};
    end else begin : gen_no_pad
      assign wr_data_wide = wr_data_i;
      assign wr_mask_wide = wr_mask_i;
    end

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_wen;
      logic row_ren;

      assign row_wen = wr_en_i && (wr_row == RowW'(row));
      assign row_ren = rd_en_i && (rd_row == RowW'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (MacroKind == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[col*MacroWidth+:MacroWidth]),
              .rdata_out(rd_data_row[row][col*MacroWidth+:MacroWidth])
          );
        end else if (MacroKind == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[col*MacroWidth+:MacroWidth]),
              .rdata_out(rd_data_row[row][col*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_ren),
              .wen_in   (row_wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in (wr_mask_wide[col*MacroWidth+:MacroWidth]),
              .rdata_out(rd_data_row[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Select the row of the last read
    always_comb begin
      row_word = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (rd_row_q == RowW'(row)) begin
          row_word = rd_data_row[row];
        end
      end
    end

    // Drop the padding columns
    if (PadW > 0) begin : gen_out_pad
      logic [PadW-1:0] unused_pad;
      assign {unused_pad, rd_data_o} = row_word;
    end else begin : gen_out
      assign rd_data_o = row_word;
    end

  end

  `MDN_ASSERT_INIT(mdn_ram_2p_size_check, Words >= 2 && Width >= 1)
  `MDN_ASSERT_INIT(mdn_ram_2p_flop_limit, !UseFlops || Words * Width <= 1024)

  // The wrapper has no reset, so the checks run from the first edge
  `MDN_ASSERT(mdn_ram_2p_wr_addr_range, wr_en_i |-> {1'b0, wr_addr_i} < (AddrW + 1)'(Words), clk_i,
              1'b1)
  `MDN_ASSERT(mdn_ram_2p_rd_addr_range, rd_en_i |-> {1'b0, rd_addr_i} < (AddrW + 1)'(Words), clk_i,
              1'b1)

endmodule
