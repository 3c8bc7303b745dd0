// Front end unit counters of multi-unit reads and trims

`include "mdn_assert.svh"

module mdn_front_slots
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Counter allocation at intake
    output logic [SlotCountW-1:0] free_count_o,
    input  logic                  alloc_i,
    input  logic [      TagW-1:0] alloc_tag_i,
    input  logic [    CountW-1:0] alloc_count_i,

    // Unit done ports, looked up by tag
    input  logic [NumSlotPorts-1:0]           done_i,
    input  logic [NumSlotPorts-1:0][TagW-1:0] done_tag_i,
    input  logic [NumSlotPorts-1:0]           done_uncorr_i,
    output logic [NumSlotPorts-1:0]           found_o,
    output logic [NumSlotPorts-1:0]           last_o,
    output logic [NumSlotPorts-1:0]           uncorr_o,

    output logic empty_o
);

  logic [CmdSlots-1:0] valid_q;
  logic [SlotCountW-1:0] free_count_q;
  logic [CmdSlots-1:0] uncorr_q;
  logic [CmdSlots-1:0] one_left_q;
  logic [TagW-1:0] tag_q[CmdSlots];
  logic [CountW-1:0] left_q[CmdSlots];

  logic alloc_q;
  logic [TagW-1:0] alloc_tag_q;
  logic [CountW-1:0] alloc_count_q;
  logic [CmdSlots-1:0] alloc_vec;
  logic [NumSlotPorts-1:0][CmdSlots-1:0] hit;
  logic [CmdSlots-1:0] dec_vec;
  logic [CmdSlots-1:0] dec_uncorr;
  logic [SlotIdxW-1:0] free_idx;
  logic free_found;
  logic [NumSlotPorts-1:0] release_vec;
  logic [SlotCountW-1:0] release_count;

  // Take the counter a cycle after the check, which keeps the checks of stage B off the
  // counter registers. The free count drops at once, and no unit of the command can finish
  // before the counter is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_tag_q <= '0;
      alloc_count_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      if (alloc_i) begin
        alloc_tag_q   <= alloc_tag_i;
        alloc_count_q <= alloc_count_i;
      end
    end
  end

  // Find the lowest free counter
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = CmdSlots - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = SlotIdxW'(i);
      end
    end
    alloc_vec = '0;
    if (alloc_q) begin
      alloc_vec[free_idx] = 1'b1;
    end
  end

  // Look up each port's tag
  always_comb begin
    dec_vec = '0;
    dec_uncorr = '0;
    for (int p = 0; p < NumSlotPorts; p++) begin
      for (int i = 0; i < CmdSlots; i++) begin
        hit[p][i] = valid_q[i] && (tag_q[i] == done_tag_i[p]);
      end
      found_o[p]  = |hit[p];
      last_o[p]   = |(hit[p] & one_left_q);
      uncorr_o[p] = |(hit[p] & uncorr_q);
      if (done_i[p]) begin
        dec_vec = dec_vec | hit[p];
        if (done_uncorr_i[p]) begin
          dec_uncorr = dec_uncorr | hit[p];
        end
      end
    end
  end

  // Count down, free at the last unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      uncorr_q <= '0;
      one_left_q <= '0;
      for (int i = 0; i < CmdSlots; i++) begin
        tag_q[i]  <= '0;
        left_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < CmdSlots; i++) begin
        if (alloc_vec[i]) begin
          valid_q[i] <= 1'b1;
          uncorr_q[i] <= 1'b0;
          tag_q[i] <= alloc_tag_q;
          left_q[i] <= alloc_count_q;
          one_left_q[i] <= (alloc_count_q == CountW'(1));
        end else if (dec_vec[i]) begin
          left_q[i] <= left_q[i] - 1'b1;
          one_left_q[i] <= (left_q[i] == CountW'(2));
          uncorr_q[i] <= uncorr_q[i] | dec_uncorr[i];
          if (one_left_q[i]) begin
            valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Count the free counters
  always_comb begin
    release_count = '0;
    for (int p = 0; p < NumSlotPorts; p++) begin
      release_vec[p] = done_i[p] && last_o[p];
      release_count  = release_count + SlotCountW'(release_vec[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= SlotCountW'(CmdSlots);
    end else begin
      free_count_q <= free_count_q + release_count - SlotCountW'(alloc_i);
    end
  end

  assign free_count_o = free_count_q;
  assign empty_o = (valid_q == '0) && !alloc_q;

  `MDN_ASSERT(mdn_front_slots_alloc_free, alloc_q |-> free_found)
  `MDN_ASSERT(mdn_front_slots_alloc_many, alloc_i |-> alloc_count_i > CountW'(1))
  `MDN_ASSERT(mdn_front_slots_taken_first_0, alloc_q && done_i[0] |-> done_tag_i[0] != alloc_tag_q)
  `MDN_ASSERT(mdn_front_slots_taken_first_1, alloc_q && done_i[1] |-> done_tag_i[1] != alloc_tag_q)
  `MDN_ASSERT(mdn_front_slots_onehot_0, $onehot0(hit[0]))
  `MDN_ASSERT(mdn_front_slots_onehot_1, $onehot0(hit[1]))
  `MDN_ASSERT(mdn_front_slots_ports_01,
              done_i[0] && done_i[1] && found_o[0] && found_o[1] |-> done_tag_i[0] != done_tag_i[1])
  `MDN_ASSERT(mdn_front_slots_free_count, $countones({valid_q, alloc_q})
              == CmdSlots - 32'(free_count_q))
  `MDN_COVER(mdn_front_slots_full, valid_q == '1)

endmodule
