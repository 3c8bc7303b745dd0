// Command splitter

`include "mdn_assert.svh"

module mdn_front_splitter
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command loaded at its first unit
    input logic                     load_i,
    input unit_kind_e               load_kind_i,
    input logic       [   TagW-1:0] load_tag_i,
    input logic       [   LbaW-1:0] load_lba_i,
    input logic       [HandleW-1:0] load_handle_i,
    input logic       [ CountW-1:0] load_count_i,

    // Unit in front, stepped on each fire
    output logic        active_o,
    output logic        last_o,
    output split_unit_t unit_o,
    input  logic        fire_i
);

  logic active_q;
  unit_kind_e kind_q;
  logic [TagW-1:0] tag_q;
  logic [LbaW-1:0] lba_q;
  logic [HandleW-1:0] handle_q;
  logic [CountW-1:0] unit_q;
  logic [CountW-1:0] left_q;

  // A flush is one marker whatever its count
  assign last_o   = (kind_q == UK_FLUSH) || (left_q == CountW'(1));
  assign active_o = active_q;

  always_comb begin
    unit_o = '0;
    unit_o.kind = kind_q;
    unit_o.tag = tag_q;
    unit_o.unit = unit_q;
    unit_o.lba = lba_q;
    unit_o.handle = handle_q;
  end

  // Step through the units
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      kind_q <= UK_READ;
      tag_q <= '0;
      lba_q <= '0;
      handle_q <= '0;
      unit_q <= '0;
      left_q <= '0;
    end else begin
      if (load_i) begin
        active_q <= 1'b1;
        kind_q <= load_kind_i;
        tag_q <= load_tag_i;
        lba_q <= load_lba_i;
        handle_q <= load_handle_i;
        unit_q <= '0;
        left_q <= load_count_i;
      end else if (fire_i) begin
        if (last_o) begin
          active_q <= 1'b0;
        end
        lba_q <= lba_q + 1'b1;
        handle_q <= handle_q + 1'b1;
        unit_q <= unit_q + 1'b1;
        left_q <= left_q - 1'b1;
      end
    end
  end

  `MDN_ASSERT(mdn_front_splitter_fire_active, fire_i |-> active_q)
  `MDN_ASSERT(mdn_front_splitter_load_free, load_i |-> !active_q || (fire_i && last_o))
  `MDN_ASSERT(mdn_front_splitter_left, active_q && (kind_q != UK_FLUSH) |-> left_q != '0)
  `MDN_ASSERT_KNOWN(mdn_front_splitter_fire_known, fire_i)

endmodule
