// Programmed page completion queue

`include "mdn_assert.svh"

module mdn_alloc_done_queue
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
#(
    parameter int unsigned Width   = 1,
    parameter int unsigned Depth   = 4,
    parameter bit          MapWait = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries in completion order
    input logic                push_i,
    input logic [   Width-1:0] push_data_i,
    input logic [MapPendW-1:0] push_map_left_i,
    input logic [ XorSeqW-1:0] push_xor_end_i,

    // Map updates accepted, and the oldest XOR request not retired
    input logic               map_acc_i,
    input logic [XorSeqW-1:0] xor_retired_i,

    // Head entry once its waits are over
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [Width-1:0] pop_data_o,

    // Occupancy and the head's waits
    output logic [$clog2(Depth+1)-1:0] count_o,
    output logic                       head_map_wait_o,
    output logic                       head_xor_wait_o
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned FillW = $clog2(Depth + 1);

  logic [Depth-1:0][Width-1:0] entry_q;
  logic [Depth-1:0][XorSeqW-1:0] xor_end_q;
  logic [Depth-1:0] xor_ok_q;
  logic [IdxW-1:0] head_q;
  logic [IdxW-1:0] tail_q;
  logic [FillW-1:0] count_q;
  logic [Depth-1:0][XorSeqW-1:0] xor_lead;
  logic pop;

  // An entry's XOR requests are retired once the oldest unretired one is at or past its end.
  // Check every entry each cycle and keep the result, because the modular compare is only
  // valid while the retired pointer stays within half the sequence range of the entry.
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      xor_lead[e] = xor_retired_i - xor_end_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      xor_end_q <= '0;
      xor_ok_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      for (int e = 0; e < Depth; e++) begin
        if (!xor_lead[e][XorSeqW-1]) begin
          xor_ok_q[e] <= 1'b1;
        end
      end
      if (push_i) begin
        entry_q[tail_q] <= push_data_i;
        xor_end_q[tail_q] <= push_xor_end_i;
        xor_ok_q[tail_q] <= 1'b0;
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + FillW'(push_i) - FillW'(pop);
    end
  end

  // Count down the map updates each entry still waits for
  if (MapWait) begin : gen_map_wait
    logic [Depth-1:0][MapPendW-1:0] map_left_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        map_left_q <= '0;
      end else begin
        for (int e = 0; e < Depth; e++) begin
          if (map_acc_i && map_left_q[e] != '0) begin
            map_left_q[e] <= map_left_q[e] - 1'b1;
          end
        end
        if (push_i) begin
          map_left_q[tail_q] <= push_map_left_i;
        end
      end
    end

    assign head_map_wait_o = (map_left_q[head_q] != '0);
  end else begin : gen_no_map_wait
    logic unused_map;
    assign unused_map = ^{map_acc_i, push_map_left_i};
    assign head_map_wait_o = 1'b0;
  end

  assign head_xor_wait_o = !xor_ok_q[head_q];
  assign pop_valid_o = (count_q != '0) && !head_map_wait_o && !head_xor_wait_o;
  assign pop_data_o = entry_q[head_q];
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  `MDN_ASSERT_INIT(mdn_alloc_done_queue_depth, Depth >= 2 && (Depth & (Depth - 1)) == 0)

  `MDN_ASSERT(mdn_alloc_done_queue_room, push_i |-> count_q != FillW'(Depth))
  `MDN_ASSERT(mdn_alloc_done_queue_pointers, IdxW'(tail_q - head_q) == IdxW'(count_q))
  `MDN_ASSERT(mdn_alloc_done_queue_count_range, count_q <= FillW'(Depth))

endmodule
