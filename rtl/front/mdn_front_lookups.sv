// Front end lookups in flight

`include "mdn_assert.svh"

module mdn_front_lookups
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A read unit that missed the window takes an entry
    output logic               free_valid_o,
    input  logic               alloc_i,
    input  logic [   TagW-1:0] alloc_tag_i,
    input  logic [ CountW-1:0] alloc_unit_i,
    input  logic [HandleW-1:0] alloc_handle_i,

    // Answers from the map cache, always taken
    input logic     rsp_valid_i,
    input map_rsp_t rsp_i,

    // Host reads to the scheduler
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,

    // Units answered without a read
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output rd_event_t cpl_o,

    // Failed lookups for the log, held back while intake logs
    input  logic        log_busy_i,
    output logic        log_o,
    output logic [30:0] log_info_o,

    output logic empty_o
);

  localparam int unsigned CountBits = $clog2(LookupSlots + 1);
  localparam int unsigned ReqCountBits = $clog2(RdReqQueueDepth + 1);
  localparam int unsigned CplCountBits = $clog2(LookupCplDepth + 1);

  logic [LookupSlots-1:0] valid_q;
  logic [TagW-1:0] tag_q[LookupSlots];
  logic [CountW-1:0] unit_q[LookupSlots];
  logic [HandleW-1:0] handle_q[LookupSlots];

  logic [LookupSlots-1:0] alloc_vec;
  logic [LookupSlots-1:0] head_hit;
  logic [LookupIdxW-1:0] free_idx;
  logic free_found;
  logic push;
  logic push_ready;
  lookup_rsp_t push_entry;
  logic head_valid;
  lookup_rsp_t head;
  logic [HandleW-1:0] head_handle;
  logic head_mapped;
  logic head_pop;
  logic req_push;
  logic req_ready;
  rd_req_t req_entry;
  logic cpl_push;
  logic cpl_push_ready;
  rd_event_t cpl_entry;
  logic applied_unused;
  logic [CountBits-1:0] queue_count_unused;
  logic [ReqCountBits-1:0] req_count_unused;
  logic [CplCountBits-1:0] cpl_count_unused;

  // Find the lowest free entry
  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = LookupSlots - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = LookupIdxW'(i);
      end
    end
    alloc_vec = '0;
    if (alloc_i) begin
      alloc_vec[free_idx] = 1'b1;
    end
  end

  assign free_valid_o = free_found;

  // Lookups never apply anything
  assign applied_unused = rsp_i.applied;

  // Queue answers, which always have room because each lookup holds an entry
  assign push = rsp_valid_i && (rsp_i.op == MAP_LOOKUP);
  assign push_entry = '{
          tag: rsp_i.ctx[MapCtxW-1-:TagW],
          unit: rsp_i.ctx[CountW-1:0],
          entry: rsp_i.old_entry,
          error: rsp_i.error
      };

  mdn_fifo #(
      .Width($bits(lookup_rsp_t)),
      .Depth(LookupSlots)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (queue_count_unused)
  );

  // Find the handle of the answered unit
  always_comb begin
    head_handle = '0;
    for (int i = 0; i < LookupSlots; i++) begin
      head_hit[i] = valid_q[i] && (tag_q[i] == head.tag) && (unit_q[i] == head.unit);
      if (head_hit[i]) begin
        head_handle = head_handle | handle_q[i];
      end
    end
  end

  // A mapped entry becomes a read of one sector into the unit's own handle
  assign head_mapped = !head.error && (head.entry != L2pLost) && (head.entry != L2pUnmapped);

  always_comb begin
    req_entry = '0;
    req_entry.src = RSRC_HOST;
    req_entry.ctx = {head.tag, head.unit};
    req_entry.addr.die = head.entry.die;
    req_entry.addr.block = head.entry.block;
    req_entry.addr.page = head.entry.page;
    req_entry.sector_mask[head.entry.sector] = 1'b1;
    req_entry.handle[head.entry.sector] = head_handle;
  end

  always_comb begin
    cpl_entry = '0;
    cpl_entry.tag = head.tag;
    cpl_entry.unit = head.unit;
    cpl_entry.loc = (head.error || (head.entry == L2pLost)) ? LOC_UNCORR : LOC_UNMAPPED;
  end

  assign req_push = head_valid && head_mapped && req_ready;
  assign cpl_push = head_valid && !head_mapped && cpl_push_ready && !(head.error && log_busy_i);
  assign head_pop = req_push || cpl_push;

  assign log_o = cpl_push && head.error;
  assign log_info_o = {head.tag, 7'h00, head.unit};

  mdn_fifo #(
      .Width($bits(rd_req_t)),
      .Depth(RdReqQueueDepth)
  ) u_req_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_push),
      .push_ready_o(req_ready),
      .push_data_i (req_entry),
      .pop_valid_o (rd_req_valid_o),
      .pop_ready_i (rd_req_ready_i),
      .pop_data_o  (rd_req_o),
      .count_o     (req_count_unused)
  );

  mdn_fifo #(
      .Width($bits(rd_event_t)),
      .Depth(LookupCplDepth)
  ) u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cpl_push),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_entry),
      .pop_valid_o (cpl_valid_o),
      .pop_ready_i (cpl_ready_i),
      .pop_data_o  (cpl_o),
      .count_o     (cpl_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~(head_pop ? head_hit : '0)) | alloc_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LookupSlots; i++) begin
      if (alloc_vec[i]) begin
        tag_q[i] <= alloc_tag_i;
        unit_q[i] <= alloc_unit_i;
        handle_q[i] <= alloc_handle_i;
      end
    end
  end

  assign empty_o = (valid_q == '0) && !rd_req_valid_o && !cpl_valid_o;

  `MDN_ASSERT(mdn_front_lookups_alloc_free, alloc_i |-> free_found)
  `MDN_ASSERT(mdn_front_lookups_room, push |-> push_ready)
  `MDN_ASSERT(mdn_front_lookups_head_match, head_valid |-> $onehot(head_hit))
  `MDN_ASSERT(mdn_front_lookups_src, rsp_valid_i |-> rsp_i.src == MSRC_FRONT)
  `MDN_ASSERT(mdn_front_lookups_answer, push |-> valid_q != '0)
  `MDN_ASSERT_HANDSHAKE(mdn_front_lookups_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MDN_ASSERT_KNOWN(mdn_front_lookups_rsp_known, rsp_valid_i)
  `MDN_COVER(mdn_front_lookups_full, valid_q == '1)

endmodule
