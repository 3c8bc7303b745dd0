// Map request arbiter

`include "mdn_assert.svh"

module mdn_map_arb
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Requesters, indexed by map_src_e
    input  logic     src_req_valid_i[NumMapSrcs],
    output logic     src_req_ready_o[NumMapSrcs],
    input  map_req_t src_req_i      [NumMapSrcs],
    output logic     src_rsp_valid_o[NumMapSrcs],
    input  logic     src_rsp_ready_i[NumMapSrcs],
    output map_rsp_t src_rsp_o      [NumMapSrcs],

    // Map cache side
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output map_req_t req_o,
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  map_rsp_t rsp_i,

    // Write-back entries for copies during a clean pass
    input  map_copy_t copy_i,
    output map_ask_t  ask_o
);

  localparam int unsigned ReqW = $bits(map_req_t);
  localparam int unsigned QueueW = ReqW + 3;
  localparam int unsigned QueueDepth = 2;

  logic [NumMapSrcs-1:0] req_vec;
  logic [NumMapSrcs-1:0] gnt_vec;
  logic [NumMapSrcs-1:0] need_vec;
  logic push_ready;
  logic accept;
  logic take;
  logic copy_wait_q;
  map_req_t winner;
  logic [QueueW-1:0] push_data;
  logic [QueueW-1:0] pop_data;
  logic [$clog2(QueueDepth + 1)-1:0] count;

  // A modifying request to a set that may need a copy waits for the map cache's offer of an
  // entry, so that it never waits in the queue with other requests behind it
  for (genvar src = 0; src < NumMapSrcs; src++) begin : gen_req
    assign need_vec[src] = src_req_valid_i[src] && (src_req_i[src].op != MAP_LOOKUP) &&
        copy_i.walking && copy_i.sets[src_req_i[src].lba[SetIdxW+EntryIdxW-1:EntryIdxW]];
    assign req_vec[src] = src_req_valid_i[src] && (!need_vec[src] || copy_i.offer);
    assign src_req_ready_o[src] = gnt_vec[src] && push_ready;
  end

  mdn_rr_arb #(
      .N(NumMapSrcs)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_vec),
      .gnt_o    (gnt_vec),
      .advance_i(accept)
  );

  assign accept = (gnt_vec != '0) && push_ready;
  assign take   = accept && ((gnt_vec & need_vec) != '0);

  // Tell the map cache that a request waits for an offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_wait_q <= 1'b0;
    end else begin
      copy_wait_q <= (need_vec & ~(accept ? gnt_vec : '0)) != '0;
    end
  end

  // Stamp the winner with its port index
  always_comb begin
    winner = '0;
    for (int src = 0; src < NumMapSrcs; src++) begin
      if (gnt_vec[src]) begin
        winner = src_req_i[src];
        winner.src = map_src_e'(src);
      end
    end
  end

  // Queue in acceptance order, each request with its entry, the walk that was on then and its
  // generation
  assign push_data = {take, copy_i.walking, copy_i.gen, winner};

  mdn_fifo #(
      .Width(QueueW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (req_valid_o),
      .pop_ready_i (req_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign req_o = map_req_t'(pop_data[ReqW-1:0]);
  assign ask_o.grant = accept && (winner.op != MAP_LOOKUP);
  assign ask_o.take = take;
  assign ask_o.waiting = copy_wait_q;
  assign ask_o.resv = pop_data[ReqW+2];
  assign ask_o.in_pass = pop_data[ReqW+1];
  assign ask_o.gen = pop_data[ReqW];

  // Route each response to its source
  for (genvar src = 0; src < NumMapSrcs; src++) begin : gen_rsp
    assign src_rsp_valid_o[src] = rsp_valid_i && (rsp_i.src == map_src_e'(src));
    assign src_rsp_o[src] = rsp_i;
  end

  assign rsp_ready_o = rsp_valid_i && src_rsp_ready_i[rsp_i.src];

`ifdef MDN_ASSERTIONS_ON
  // Requesters hold a request and its payload until it is taken
  logic [NumMapSrcs-1:0] valid_vec;
  logic [NumMapSrcs-1:0] ready_vec;
  logic [NumMapSrcs-1:0] waiting_q;
  logic [NumMapSrcs-1:0] changed;
  map_req_t held_q[NumMapSrcs];

  for (genvar src = 0; src < NumMapSrcs; src++) begin : gen_check
    assign valid_vec[src] = src_req_valid_i[src];
    assign ready_vec[src] = src_req_ready_o[src];
    assign changed[src]   = (src_req_i[src] != held_q[src]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= valid_vec & ~ready_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= src_req_i;
  end

  `MDN_ASSERT(mdn_map_arb_src_hold, (waiting_q & ~valid_vec) == '0)
  `MDN_ASSERT(mdn_map_arb_src_stable, (waiting_q & changed) == '0)
`endif

  `MDN_ASSERT_HANDSHAKE(mdn_map_arb_req, req_valid_o, req_ready_i, req_o)
  `MDN_ASSERT_HANDSHAKE(mdn_map_arb_rsp, rsp_valid_i, rsp_ready_o, rsp_i)
  `MDN_ASSERT(mdn_map_arb_count_range, 32'(count) <= QueueDepth)
  `MDN_ASSERT(mdn_map_arb_one_grant, $onehot0(gnt_vec))
  `MDN_ASSERT(mdn_map_arb_copy_offered, take |-> copy_i.offer && copy_i.walking)
  `MDN_ASSERT(mdn_map_arb_resv_in_pass, req_valid_o && ask_o.resv |-> ask_o.in_pass)
  `MDN_COVER(mdn_map_arb_cover_copy_wait, (need_vec != '0) && !copy_i.offer)
  `MDN_ASSERT_KNOWN(mdn_map_arb_valid_known, {req_valid_o, rsp_ready_o})

endmodule
