// Pending-program lookup

`include "mdn_assert.svh"

module mdn_sched_pend
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookups, answered in order two cycles after they leave the queue
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  page_addr_t req_i,
    output logic       rsp_valid_o,
    output logic       rsp_pending_o,
    output logic       rsp_program_o,

    // Programs in the intakes, which hold no record yet, compared with the address below
    input logic intake_hit_i,

    // Record read port of the die state pipeline
    input  logic                           port_free_i,
    output logic                           rd_o,
    output logic       [      DieIdxW-1:0] rd_die_o,
    output logic       [      DieIdxW-1:0] cmp_die_o,
    output page_addr_t                     cmp_addr_o,
    input  rec_addr_t                      rec_i,
    input  logic       [RecordsPerDie-1:0] rec_valid_i
);

  logic             head_valid;
  page_addr_t       head;
  logic             cmp_valid_q;
  page_addr_t       cmp_q;
  logic             cmp_program;
  logic             rsp_valid_q;
  logic             rsp_program_q;
  logic       [1:0] queue_count;

  // Queue the lookups
  mdn_fifo #(
      .Width($bits(page_addr_t)),
      .Depth(2)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_valid_i),
      .push_ready_o(req_ready_o),
      .push_data_i (req_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (rd_o),
      .pop_data_o  (head),
      .count_o     (queue_count)
  );

  // Read the die's records in a free cycle
  assign rd_o = head_valid && port_free_i;
  assign rd_die_o = DieIdxW'(head.die);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_program_q <= 1'b0;
    end else begin
      cmp_valid_q <= rd_o;
      if (rd_o) begin
        cmp_q <= head;
      end
      rsp_valid_q   <= cmp_valid_q;
      rsp_program_q <= cmp_valid_q && cmp_program;
    end
  end

  // Compare with the records and the programs in the intakes. The rewrite queue is left out,
  // because a failed page must not hold a write-back until its rewrite, which may wait for a
  // free superblock.
  assign cmp_die_o  = DieIdxW'(cmp_q.die);
  assign cmp_addr_o = cmp_q;

  always_comb begin
    cmp_program = 1'b0;
    for (int unsigned slot = 0; slot < RecordsPerDie; slot++) begin
      if (rec_valid_i[slot] && rec_i[slot] == {cmp_q.block, cmp_q.page}) begin
        cmp_program = 1'b1;
      end
    end
    if (intake_hit_i) begin
      cmp_program = 1'b1;
    end
  end

  assign rsp_valid_o   = rsp_valid_q;
  // Every pending answer comes from a record or an intake
  assign rsp_pending_o = rsp_program_q;
  assign rsp_program_o = rsp_program_q;

  logic unused_count;
  assign unused_count = ^queue_count;

  `MDN_ASSERT_HANDSHAKE(mdn_sched_pend_req, req_valid_i, req_ready_o, req_i)
  `MDN_ASSERT(mdn_sched_pend_die, req_valid_i |-> 32'(req_i.die) < NumDies)
  `MDN_ASSERT(mdn_sched_pend_port, rd_o |-> port_free_i)
  `MDN_COVER(mdn_sched_pend_cover_pending, rsp_valid_o && rsp_pending_o)
  `MDN_COVER(mdn_sched_pend_cover_free, rsp_valid_o && !rsp_pending_o)

endmodule
