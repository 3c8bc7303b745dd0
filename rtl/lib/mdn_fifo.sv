// Flop FIFO

`include "mdn_assert.svh"

module mdn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2,
    // Producers of a relaxed valid/ready protocol may withdraw a push
    parameter bit CheckPushHold = 1'b1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    output logic                       push_ready_o,
    input  logic [          Width-1:0] push_data_i,
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic [          Width-1:0] pop_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam int unsigned MaxFlopBits = 1024;

  logic [Width-1:0] storage_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic active_q;
  logic full;
  logic push;
  logic pop;

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign full = (count_q == FullCount);
  assign push_ready_o = active_q && !full;
  assign pop_valid_o = (count_q != '0);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Write storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[wr_ptr_q] <= push_data_i;
    end
  end

  // Read the head entry, by a full mux where the pointer can pass the end
  if (Depth == (1 << PtrW)) begin : gen_head_index
    assign pop_data_o = storage_q[rd_ptr_q];
  end else begin : gen_head_mux
    always_comb begin
      pop_data_o = '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (rd_ptr_q == PtrW'(entry)) begin
          pop_data_o = storage_q[entry];
        end
      end
    end
  end

  `MDN_ASSERT_INIT(mdn_fifo_depth_check, Depth >= 1)
  `MDN_ASSERT_INIT(mdn_fifo_size_check, Depth * Width <= MaxFlopBits)

  if ((1 << CountW) - 1 > Depth) begin : gen_count_range
    `MDN_ASSERT(mdn_fifo_count_range, count_q <= FullCount)
  end
  `MDN_ASSERT(mdn_fifo_no_underflow, pop |-> count_q != '0)
  `MDN_ASSERT(mdn_fifo_count_track, push && !pop |=> count_q == $past(count_q) + 1'b1)
  `MDN_ASSERT_HANDSHAKE(mdn_fifo_pop, pop_valid_o, pop_ready_i, pop_data_o)
  `MDN_ASSERT_KNOWN(mdn_fifo_push_valid_known, push_valid_i)
  `MDN_ASSERT_KNOWN(mdn_fifo_pop_ready_known, pop_ready_i)

  if (CheckPushHold) begin : gen_push_hold
    `MDN_ASSERT_HANDSHAKE(mdn_fifo_push, push_valid_i, push_ready_o, push_data_i)
  end

endmodule
