// Map cache replay lists

`include "mdn_assert.svh"

module mdn_mapc_replay
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
#(
    parameter int unsigned Mshrs = NumMshrs
) (
    input logic clk_i,
    input logic rst_ni,

    // Take a free slot and store a request in it
    input  logic                         alloc_valid_i,
    input  replay_key_t                  alloc_key_i,
    input  replay_rec_t                  alloc_rec_i,
    output logic        [ReplayIdxW-1:0] alloc_idx_o,
    output logic        [  ReplayIdxW:0] free_count_o,

    // Link a slot behind the tail of an existing list
    input logic                  append_valid_i,
    input logic [  MshrIdxW-1:0] append_mshr_i,
    input logic [ReplayIdxW-1:0] append_idx_i,

    // Start the list of a newly allocated MSHR
    input logic                  start_valid_i,
    input logic [  MshrIdxW-1:0] start_mshr_i,
    input logic [ReplayIdxW-1:0] start_idx_i,

    // Pop the head of a list, whose record follows a cycle later
    input  logic                       pop_valid_i,
    input  logic        [MshrIdxW-1:0] pop_mshr_i,
    output replay_rec_t                pop_rec_o,

    // List state seen by the issue stage
    output logic        [ReplayCountW-1:0] count_o   [Mshrs],
    output replay_key_t                    head_key_o[Mshrs]
);

  localparam int unsigned RecW = $bits(replay_rec_t);

  logic [ReplayIdxW-1:0] next_q[ReplayDepth];
  replay_key_t key_q[ReplayDepth];
  logic [ReplayDepth-1:0] free_q;
  logic [ReplayIdxW:0] free_count_q;
  logic [ReplayIdxW-1:0] head_q[Mshrs];
  logic [ReplayIdxW-1:0] tail_q[Mshrs];
  logic [ReplayCountW-1:0] count_q[Mshrs];
  logic [ReplayIdxW-1:0] alloc_idx;
  logic [ReplayIdxW-1:0] pop_idx;
  logic wr_en_q;
  logic [ReplayIdxW-1:0] wr_addr_q;
  replay_rec_t wr_rec_q;
  logic [RecW-1:0] rd_data;
  logic [Mshrs-1:0] add;
  logic [Mshrs-1:0] take;
  logic [Mshrs-1:0] take_q;

  // Find the lowest free slot
  always_comb begin
    alloc_idx = '0;
    for (int slot = ReplayDepth - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_idx = ReplayIdxW'(slot);
      end
    end
  end

  assign alloc_idx_o = alloc_idx;
  assign free_count_o = free_count_q;
  assign pop_idx = head_q[pop_mshr_i];

  // Track free slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      free_count_q <= (ReplayIdxW + 1)'(ReplayDepth);
    end else begin
      if (alloc_valid_i) begin
        free_q[alloc_idx] <= 1'b0;
      end
      if (pop_valid_i) begin
        free_q[pop_idx] <= 1'b1;
      end
      if (alloc_valid_i && !pop_valid_i) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (pop_valid_i && !alloc_valid_i) begin
        free_count_q <= free_count_q + 1'b1;
      end
    end
  end

  // Keep the key and link of each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < ReplayDepth; slot++) begin
        next_q[slot] <= '0;
        key_q[slot]  <= '0;
      end
    end else begin
      if (alloc_valid_i) begin
        key_q[alloc_idx] <= alloc_key_i;
      end
      if (append_valid_i) begin
        next_q[tail_q[append_mshr_i]] <= append_idx_i;
      end
    end
  end

  // Lists that grow or shrink this cycle
  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_change
    assign add[mshr] = (append_valid_i && append_mshr_i == MshrIdxW'(mshr)) ||
        (start_valid_i && start_mshr_i == MshrIdxW'(mshr));
    assign take[mshr] = pop_valid_i && pop_mshr_i == MshrIdxW'(mshr);
  end

  // Maintain head, tail and length of every list. A pop is counted a cycle late, which
  // keeps the issue choice off the count adders. The issue stage reads a list's length
  // at the earliest four cycles after its last pop, because the same set is busy until then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
      for (int mshr = 0; mshr < Mshrs; mshr++) begin
        head_q[mshr]  <= '0;
        tail_q[mshr]  <= '0;
        count_q[mshr] <= '0;
      end
    end else begin
      take_q <= take;
      for (int mshr = 0; mshr < Mshrs; mshr++) begin
        if (start_valid_i && start_mshr_i == MshrIdxW'(mshr)) begin
          head_q[mshr] <= start_idx_i;
          tail_q[mshr] <= start_idx_i;
        end else begin
          if (append_valid_i && append_mshr_i == MshrIdxW'(mshr)) begin
            tail_q[mshr] <= append_idx_i;
          end
          if (take[mshr]) begin
            head_q[mshr] <= next_q[head_q[mshr]];
          end
        end
        if (add[mshr] && !take_q[mshr]) begin
          count_q[mshr] <= count_q[mshr] + 1'b1;
        end else if (take_q[mshr] && !add[mshr]) begin
          count_q[mshr] <= count_q[mshr] - 1'b1;
        end
      end
    end
  end

  // Write the record one cycle after the slot is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      wr_addr_q <= '0;
      wr_rec_q  <= '0;
    end else begin
      wr_en_q <= alloc_valid_i;
      if (alloc_valid_i) begin
        wr_addr_q <= alloc_idx;
        wr_rec_q  <= alloc_rec_i;
      end
    end
  end

  mdn_ram_2p #(
      .Words(ReplayDepth),
      .Width(RecW)
  ) u_records (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en_q),
      .wr_addr_i(wr_addr_q),
      .wr_data_i(wr_rec_q),
      .wr_mask_i('1),
      .rd_en_i  (pop_valid_i),
      .rd_addr_i(pop_idx),
      .rd_data_o(rd_data)
  );

  assign pop_rec_o = replay_rec_t'(rd_data);

  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_out
    assign count_o[mshr] = count_q[mshr];
    assign head_key_o[mshr] = key_q[head_q[mshr]];
  end

`ifdef MDN_ASSERTIONS_ON
  // List lengths with the pop of the last cycle taken off
  logic [ReplayCountW-1:0] count_now[Mshrs];

  for (genvar mshr = 0; mshr < Mshrs; mshr++) begin : gen_count_now
    assign count_now[mshr] = count_q[mshr] - ReplayCountW'(take_q[mshr]);
  end
`endif

  `MDN_ASSERT(mdn_mapc_replay_alloc_free, alloc_valid_i |-> free_q[alloc_idx])
  `MDN_ASSERT(mdn_mapc_replay_pop_nonempty, pop_valid_i |-> count_now[pop_mshr_i] != '0)
  `MDN_ASSERT(mdn_mapc_replay_pop_apart, pop_valid_i |-> !take_q[pop_mshr_i])
  `MDN_ASSERT(mdn_mapc_replay_pop_busy, pop_valid_i |-> !free_q[pop_idx])
  `MDN_ASSERT(mdn_mapc_replay_start_empty,
              start_valid_i && !take[start_mshr_i] |-> count_now[start_mshr_i] == '0)
  `MDN_ASSERT(mdn_mapc_replay_start_last,
              start_valid_i && take[start_mshr_i] |-> count_now[start_mshr_i] == 1)
  `MDN_ASSERT(mdn_mapc_replay_append_nonempty, append_valid_i |-> count_now[append_mshr_i] != '0)
  `MDN_ASSERT(mdn_mapc_replay_one_link,
              !(append_valid_i && start_valid_i && append_mshr_i == start_mshr_i))
  `MDN_ASSERT(mdn_mapc_replay_no_pop_race,
              !(pop_valid_i && append_valid_i && pop_mshr_i == append_mshr_i))
  `MDN_ASSERT(mdn_mapc_replay_count_range, free_count_q <= (ReplayIdxW + 1)'(ReplayDepth))
  `MDN_ASSERT_KNOWN(mdn_mapc_replay_ctrl_known, {alloc_valid_i, append_valid_i, start_valid_i,
                                                 pop_valid_i})

endmodule
