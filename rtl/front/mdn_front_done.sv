// Front end write completions

`include "mdn_assert.svh"

module mdn_front_done
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Write units on NAND and finished flushes
    input  logic     wr_done_valid_i,
    output logic     wr_done_ready_o,
    input  wr_done_t wr_done_i,

    // One event for each tag of a page
    output logic      event_valid_o,
    input  logic      event_ready_i,
    output wr_event_t event_o,

    output logic busy_o
);

  logic done_valid_q;
  wr_done_kind_e done_kind_q;
  logic [SectorsPerPage-1:0][TagW-1:0] done_tags_q;
  logic [SectorsPerPage-1:0] done_left_q;
  logic [SectorsPerPage-1:0] done_left_next;
  logic [SectorW-1:0] done_sector;
  logic [SectorsPerPage-1:0] done_group;
  logic [PageUnitsW-1:0] done_units;
  logic [TagW-1:0] done_tag;
  logic done_fire;

  assign wr_done_ready_o = active_i && !done_valid_q;

  // Find the lowest sector not yet counted
  always_comb begin
    done_sector = '0;
    for (int s = SectorsPerPage - 1; s >= 0; s--) begin
      if (done_left_q[s]) begin
        done_sector = SectorW'(s);
      end
    end
  end

  // Count every sector of its tag in one event
  assign done_tag = done_tags_q[done_sector];

  always_comb begin
    done_units = '0;
    for (int s = 0; s < SectorsPerPage; s++) begin
      done_group[s] = done_left_q[s] && (done_tags_q[s] == done_tag);
      done_units = done_units + PageUnitsW'(done_group[s]);
    end
  end

  assign done_left_next = done_left_q & ~done_group;
  assign done_fire = done_valid_q && event_ready_i;

  assign event_valid_o = done_valid_q;
  assign event_o.flush = (done_kind_q == WD_FLUSH);
  assign event_o.tag = done_tag;
  assign event_o.unit_count = done_units;

  // A flush marker comes back with its tag in sector 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_kind_q  <= WD_UNITS;
      done_tags_q  <= '0;
      done_left_q  <= '0;
    end else begin
      if (wr_done_valid_i && wr_done_ready_o) begin
        done_kind_q <= wr_done_i.kind;
        done_tags_q <= wr_done_i.tag;
        if (wr_done_i.kind == WD_FLUSH) begin
          done_valid_q <= 1'b1;
          done_left_q  <= SectorsPerPage'(1);
        end else begin
          done_valid_q <= (wr_done_i.mask != '0);
          done_left_q  <= wr_done_i.mask;
        end
      end else if (done_fire) begin
        done_left_q <= done_left_next;
        if (done_left_next == '0) begin
          done_valid_q <= 1'b0;
        end
      end
    end
  end

  assign busy_o = done_valid_q;

  `MDN_ASSERT_HANDSHAKE(mdn_front_done_event, event_valid_o, event_ready_i, event_o)
  `MDN_ASSERT(mdn_front_done_left, done_valid_q |-> done_left_q != '0)
  `MDN_ASSERT_KNOWN(mdn_front_done_valid_known, {wr_done_ready_o, event_valid_o})
  `MDN_COVER(mdn_front_page_one_tag, done_fire && (done_units == PageUnitsW'(SectorsPerPage)))

endmodule
