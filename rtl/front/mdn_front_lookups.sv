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

  localparam int unsigned ReadyCountW = $clog2(LookupSlots + 1);
  localparam int unsigned ReqCountBits = $clog2(RdReqQueueDepth + 1);
  localparam int unsigned CplCountBits = $clog2(LookupCplDepth + 1);

  logic [LookupSlots-1:0] valid_q;
  logic [LookupSlots-1:0] waiting_q;
  lookup_key_t key_q[LookupSlots];
  logic [HandleW-1:0] handle_q[LookupSlots];
  lookup_answer_t answer_q[LookupSlots];

  logic [LookupSlots-1:0] alloc_vec;
  logic [LookupIdxW-1:0] free_idx;
  logic free_found;
  lookup_key_t alloc_key;
  logic answer;
  lookup_key_t answer_key;
  lookup_answer_t answer_word;
  logic [LookupSlots-1:0] answer_hit;
  logic [LookupSlots-1:0] answer_vec;
  logic [LookupIdxW-1:0] answer_idx;
  logic ready_push_ready;
  logic [ReadyCountW-1:0] ready_count;
  logic head_valid;
  logic [LookupIdxW-1:0] head_idx;
  logic [LookupSlots-1:0] head_sel;
  logic [LookupSlots-1:0] free_vec;
  logic [LookupSlots-1:0] answered;
  lookup_key_t head_key;
  logic [HandleW-1:0] head_handle;
  lookup_answer_t head_answer;
  logic head_mapped;
  logic head_pop;
  logic req_push;
  logic req_ready;
  host_read_t req_entry;
  host_read_t req_head;
  logic cpl_push;
  logic cpl_push_ready;
  rd_event_t cpl_entry;
  logic applied_unused;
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
  assign alloc_key = '{tag: alloc_tag_i, unit: alloc_unit_i};

  // Lookups never apply anything
  assign applied_unused = rsp_i.applied;

  // Match the answer with the entry of its unit, which always waits for it
  assign answer = rsp_valid_i && (rsp_i.op == MAP_LOOKUP);
  assign answer_key = '{tag: rsp_i.ctx[MapCtxW-1-:TagW], unit: rsp_i.ctx[CountW-1:0]};
  assign answer_word = '{error: rsp_i.error, entry: rsp_i.old_entry};

  always_comb begin
    answer_idx = '0;
    for (int i = 0; i < LookupSlots; i++) begin
      answer_hit[i] = waiting_q[i] && (key_q[i] == answer_key);
      if (answer_hit[i]) begin
        answer_idx = answer_idx | LookupIdxW'(i);
      end
    end
    answer_vec = answer ? answer_hit : '0;
  end

  // Queue answered entries in arrival order
  mdn_fifo #(
      .Width(LookupIdxW),
      .Depth(LookupSlots)
  ) u_ready_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(answer),
      .push_ready_o(ready_push_ready),
      .push_data_i (answer_idx),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head_idx),
      .count_o     (ready_count)
  );

  // Entries whose answer waits in the ready queue
  assign answered = valid_q & ~waiting_q;

  // Read the head entry
  always_comb begin
    head_key = '0;
    head_handle = '0;
    head_answer = '0;
    for (int i = 0; i < LookupSlots; i++) begin
      head_sel[i] = (head_idx == LookupIdxW'(i));
      if (head_sel[i]) begin
        head_key = key_q[i];
        head_handle = handle_q[i];
        head_answer = answer_q[i];
      end
    end
  end

  // A mapped entry becomes a read of one sector into the unit's own handle
  assign head_mapped = !head_answer.error && (head_answer.entry != L2pLost) &&
      (head_answer.entry != L2pUnmapped);

  assign req_entry = '{key: head_key, entry: head_answer.entry, handle: head_handle};

  always_comb begin
    cpl_entry = '0;
    cpl_entry.tag = head_key.tag;
    cpl_entry.unit = head_key.unit;
    cpl_entry.loc = (head_answer.error || (head_answer.entry == L2pLost)) ? LOC_UNCORR :
        LOC_UNMAPPED;
  end

  assign req_push = head_valid && head_mapped && req_ready;
  assign cpl_push = head_valid && !head_mapped && cpl_push_ready &&
      !(head_answer.error && log_busy_i);
  assign head_pop = req_push || cpl_push;
  assign free_vec = head_pop ? head_sel : '0;

  assign log_o = cpl_push && head_answer.error;
  assign log_info_o = {head_key.tag, 7'h00, head_key.unit};

  // Queue only the fields that a one-sector read uses, and expand them at the port
  mdn_fifo #(
      .Width($bits(host_read_t)),
      .Depth(RdReqQueueDepth)
  ) u_req_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_push),
      .push_ready_o(req_ready),
      .push_data_i (req_entry),
      .pop_valid_o (rd_req_valid_o),
      .pop_ready_i (rd_req_ready_i),
      .pop_data_o  (req_head),
      .count_o     (req_count_unused)
  );

  always_comb begin
    rd_req_o = '0;
    rd_req_o.src = RSRC_HOST;
    rd_req_o.ctx = {req_head.key.tag, req_head.key.unit};
    rd_req_o.addr.die = req_head.entry.die;
    rd_req_o.addr.block = req_head.entry.block;
    rd_req_o.addr.page = req_head.entry.page;
    rd_req_o.sector_mask[req_head.entry.sector] = 1'b1;
    rd_req_o.handle[req_head.entry.sector] = req_head.handle;
  end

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

  // Take an entry at stage C, stop waiting at the answer, free it at the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      waiting_q <= '0;
    end else begin
      valid_q   <= (valid_q & ~free_vec) | alloc_vec;
      waiting_q <= (waiting_q & ~answer_vec) | alloc_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < LookupSlots; i++) begin
      if (alloc_vec[i]) begin
        key_q[i] <= alloc_key;
        handle_q[i] <= alloc_handle_i;
      end
      if (answer_vec[i]) begin
        answer_q[i] <= answer_word;
      end
    end
  end

  assign empty_o = (valid_q == '0) && !rd_req_valid_o && !cpl_valid_o;

  `MDN_ASSERT(mdn_front_lookups_alloc_free, alloc_i |-> free_found)
  `MDN_ASSERT(mdn_front_lookups_answer_match, answer |-> $onehot(answer_hit))
  `MDN_ASSERT(mdn_front_lookups_room, answer |-> ready_push_ready)
  `MDN_ASSERT(mdn_front_lookups_head_answered, head_valid |-> (head_sel & answered) != '0)
  `MDN_ASSERT(mdn_front_lookups_ready_count, ready_count == ReadyCountW'($countones(answered)))
  `MDN_ASSERT(mdn_front_lookups_waiting, (waiting_q & ~valid_q) == '0)
  `MDN_ASSERT(mdn_front_lookups_src, rsp_valid_i |-> rsp_i.src == MSRC_FRONT)
  `MDN_ASSERT_HANDSHAKE(mdn_front_lookups_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `MDN_ASSERT_KNOWN(mdn_front_lookups_rsp_known, rsp_valid_i)
  `MDN_COVER(mdn_front_lookups_full, valid_q == '1)
  `MDN_COVER(mdn_front_lookups_out_of_order, answer && (answer_idx != head_idx) && head_valid)

endmodule
