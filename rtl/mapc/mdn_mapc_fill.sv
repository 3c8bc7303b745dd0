// Map cache line fill queue

`include "mdn_assert.svh"

module mdn_mapc_fill
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // DRAM read data
    input  logic   r_valid_i,
    output logic   r_ready_o,
    input  axi_r_t r_i,

    // Set and first request of the MSHR named by the read ID
    input logic        [SetIdxW-1:0] id_set_i,
    input replay_key_t               id_key_i,

    // Complete lines in arrival order
    output logic  head_valid_o,
    output fill_t head_o,
    input  logic  pop_i
);

  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned FillW = $bits(fill_t);

  logic active_q;
  logic beat_q;
  logic [HalfW-1:0] low_q;
  logic low_error_q;
  logic [AxiUidW-1:0] low_id_q;
  logic r_fire;
  logic r_error;
  logic push_ready;
  logic push_valid;
  fill_t push_data;
  logic [FillW-1:0] pop_data;
  logic [$clog2(FillDepth + 1)-1:0] count;

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign r_ready_o = active_q && push_ready;
  assign r_fire = r_valid_i && r_ready_o;
  assign r_error = (r_i.resp == AxiRespSlvErr) || (r_i.resp == AxiRespDecErr);

  // Keep the first beat until the second arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      low_q <= '0;
      low_error_q <= 1'b0;
      low_id_q <= '0;
    end else if (r_fire) begin
      beat_q <= !beat_q;
      if (!beat_q) begin
        low_q <= r_i.data;
        low_error_q <= r_error;
        low_id_q <= r_i.id;
      end
    end
  end

  assign push_valid = r_fire && beat_q;
  assign push_data.mshr = MshrIdxW'(r_i.id);
  assign push_data.set = id_set_i;
  assign push_data.key = id_key_i;
  assign push_data.data = {r_i.data, low_q};
  assign push_data.error = r_error || low_error_q;

  mdn_fifo #(
      .Width(FillW),
      .Depth(FillDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign head_o = fill_t'(pop_data);

  // Bursts of different IDs must not interleave
  `MDN_ASSERT(mdn_mapc_fill_no_interleave, r_valid_i && beat_q |-> r_i.id == low_id_q)
  `MDN_ASSERT(mdn_mapc_fill_two_beats, r_valid_i |-> r_i.last == beat_q)
  `MDN_ASSERT(mdn_mapc_fill_pop_valid, pop_i |-> head_valid_o)
  `MDN_ASSERT(mdn_mapc_fill_count_range, 32'(count) <= FillDepth)
  `MDN_ASSERT_KNOWN(mdn_mapc_fill_r_valid_known, r_valid_i)

endmodule
