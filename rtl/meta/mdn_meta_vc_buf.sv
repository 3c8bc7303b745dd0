// Valid-count change buffer

`include "mdn_assert.svh"

module mdn_meta_vc_buf
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
#(
    parameter int unsigned Entries = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Changes from the map cache
    input  logic       vc_valid_i,
    output logic       vc_ready_o,
    input  vc_change_t vc_i,

    // Combined delta of one superblock
    output logic                     pop_valid_o,
    input  logic                     pop_ready_i,
    output logic        [BlockW-1:0] pop_sb_o,
    output logic signed [DeltaW-1:0] pop_delta_o,

    // Number of entries in use
    output logic [$clog2(Entries+1)-1:0] used_o
);

  localparam int unsigned UsedW = $clog2(Entries + 1);
  localparam logic [UsedW-1:0] ReadyLimit = UsedW'(Entries - 2);

  logic active_q;
  logic stage_valid_q;
  logic stage_dec_q;
  logic stage_inc_q;
  logic [BlockW-1:0] stage_old_q;
  logic [BlockW-1:0] stage_new_q;
  logic [Entries-1:0] valid_q;
  logic [BlockW-1:0] sb_q[Entries];
  logic signed [DeltaW-1:0] delta_q[Entries];

  logic vc_take;
  logic stage_take;
  logic [UsedW-1:0] buffer_used;
  logic old_mapped;
  logic new_mapped;
  logic same_block;
  logic dec_en;
  logic inc_en;
  logic [Entries-1:0] grant;
  logic pop;
  logic [Entries-1:0] pop_mask;
  logic [Entries-1:0] stay;
  logic [Entries-1:0] dec_hit;
  logic [Entries-1:0] inc_hit;
  logic [Entries-1:0] free;
  logic [Entries-1:0] dec_new;
  logic [Entries-1:0] inc_new;
  logic [Entries-1:0] free_low;
  logic [Entries-1:0] free_high;
  logic [UsedW-1:0] used;

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Count entries in use, the input stage included
  always_comb begin
    buffer_used = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      buffer_used = buffer_used + UsedW'(valid_q[entry]);
    end
  end

  assign used = buffer_used + UsedW'(stage_valid_q);

  assign used_o = used;

  // Keep room for two new superblocks, so one change never waits on a match
  assign vc_ready_o = active_q && (used <= ReadyLimit);
  assign vc_take = vc_valid_i && vc_ready_o;

  // Classify the change as it enters the stage
  assign old_mapped = vc_i.old_mapped;
  assign new_mapped = vc_i.new_mapped;
  assign same_block = (vc_i.old_sb == vc_i.new_sb);

  // Register the change before the match, which keeps the queue read out of the combining path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_dec_q   <= 1'b0;
      stage_inc_q   <= 1'b0;
      stage_old_q   <= '0;
      stage_new_q   <= '0;
    end else begin
      if (vc_take) begin
        stage_valid_q <= 1'b1;
        stage_dec_q   <= old_mapped && !(new_mapped && same_block);
        stage_inc_q   <= new_mapped && !(old_mapped && same_block);
        stage_old_q   <= vc_i.old_sb;
        stage_new_q   <= vc_i.new_sb;
      end else if (stage_take) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  // Move the staged change in while two entries are free, without counting this cycle's drain
  assign stage_take = stage_valid_q && (buffer_used <= ReadyLimit);
  assign dec_en = stage_take && stage_dec_q;
  assign inc_en = stage_take && stage_inc_q;

  // Pick the entry to drain round-robin
  mdn_rr_arb #(
      .N(Entries)
  ) u_pop_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (valid_q),
      .gnt_o    (grant),
      .advance_i(pop)
  );

  assign pop_valid_o = (valid_q != '0);
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_mask = pop ? grant : '0;

  // Match the two superblocks with every entry, the one offered to the table included
  assign free = ~valid_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_match
    assign dec_hit[entry] = valid_q[entry] && (sb_q[entry] == stage_old_q);
    assign inc_hit[entry] = valid_q[entry] && (sb_q[entry] == stage_new_q);
  end

  always_comb begin
    pop_sb_o = '0;
    pop_delta_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (grant[entry]) begin
        pop_sb_o = sb_q[entry];
        pop_delta_o = delta_q[entry];
      end
    end
  end

  // An entry drained in the cycle a change hits it stays, with the change as its new delta.
  // This keeps the table's ready out of the match.
  assign stay = (dec_en ? dec_hit : '0) | (inc_en ? inc_hit : '0);

  // Allocate the decrement low and the increment high among the free entries
  assign free_low = free & (~free + 1'b1);

  always_comb begin
    free_high = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (free[entry]) begin
        free_high = '0;
        free_high[entry] = 1'b1;
      end
    end
  end

  assign dec_new = (dec_en && (dec_hit == '0)) ? free_low : '0;
  assign inc_new = (inc_en && (inc_hit == '0)) ? free_high : '0;

  // Update the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~(pop_mask & ~stay)) | dec_new | inc_new;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (dec_new[entry]) begin
        sb_q[entry] <= stage_old_q;
        delta_q[entry] <= -DeltaW'(1);
      end else if (inc_new[entry]) begin
        sb_q[entry] <= stage_new_q;
        delta_q[entry] <= DeltaW'(1);
      end else if (dec_en && dec_hit[entry]) begin
        delta_q[entry] <= pop_mask[entry] ? -DeltaW'(1) : delta_q[entry] - DeltaW'(1);
      end else if (inc_en && inc_hit[entry]) begin
        delta_q[entry] <= pop_mask[entry] ? DeltaW'(1) : delta_q[entry] + DeltaW'(1);
      end
    end
  end

  `MDN_ASSERT_INIT(mdn_meta_vc_buf_size_check, Entries >= 2)

  `MDN_ASSERT_HANDSHAKE(mdn_meta_vc_in, vc_valid_i, vc_ready_o, vc_i)
  `MDN_ASSERT_KNOWN(mdn_meta_vc_valid_known, vc_valid_i)
  `MDN_ASSERT(mdn_meta_vc_old_range,
              vc_valid_i && old_mapped |-> {1'b0, vc_i.old_sb} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(mdn_meta_vc_new_range,
              vc_valid_i && new_mapped |-> {1'b0, vc_i.new_sb} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(mdn_meta_vc_alloc_apart, (dec_new & inc_new) == '0)
  `MDN_ASSERT(mdn_meta_vc_hit_onehot, $onehot0(dec_hit) && $onehot0(inc_hit))
  `MDN_ASSERT(mdn_meta_vc_alloc_free, ((dec_new | inc_new) & valid_q) == '0)
  `MDN_ASSERT(mdn_meta_vc_stage_free, vc_take |-> !stage_valid_q || stage_take)

endmodule
