// Scheduler die and channel pick

`include "mdn_assert.svh"

module mdn_sched_pick
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dies that may take a dispatch or drain operation
    input  logic [ NumDies-1:0] ready_i,
    input  logic                issue_i,
    output logic                pick_valid_o,
    output logic [ DieIdxW-1:0] pick_die_o,
    output logic [ChanIdxW-1:0] pick_chan_o,
    output logic [ WayIdxW-1:0] pick_way_o,

    // Channel completions
    input  logic      [NumChannels-1:0] cpl_valid_i,
    input  chan_cpl_t [NumChannels-1:0] cpl_i,
    input  logic                        cpl_take_i,
    output logic                        cpl_pick_valid_o,
    output logic      [   ChanIdxW-1:0] cpl_pick_chan_o,
    output chan_cpl_t                   cpl_pick_o
);

  logic      [NumChannels-1:0][WaysPerChannel-1:0] way_ready;
  logic      [NumChannels-1:0][       WaySpan-1:0] way_ready_span;
  logic      [NumChannels-1:0][WaysPerChannel-1:0] way_req;
  logic      [NumChannels-1:0][WaysPerChannel-1:0] way_gnt;
  logic      [NumChannels-1:0]                     cand_valid_q;
  logic      [NumChannels-1:0][       WayIdxW-1:0] cand_way_q;
  logic      [NumChannels-1:0]                     chan_req;
  logic      [NumChannels-1:0]                     chan_arb_req;
  logic      [NumChannels-1:0]                     chan_gnt;
  logic                                            turn_valid_q;
  logic      [   ChanIdxW-1:0]                     turn_chan_q;
  logic      [    WayIdxW-1:0]                     turn_way_q;
  logic                                            turn_hold;
  logic      [   ChanSpan-1:0]                     chan_req_span;
  logic      [NumChannels-1:0]                     way_advance;
  logic      [NumChannels-1:0]                     cpl_req;
  logic      [NumChannels-1:0]                     cpl_gnt;
  logic                                            cpl_sel_valid_q;
  logic      [   ChanIdxW-1:0]                     cpl_sel_chan_q;
  logic                                            cpl_advance;
  chan_cpl_t                                       cpl_gnt_head;
  chan_cpl_t                                       cpl_sel_head_q;
  logic      [   ChanSpan-1:0][       WayIdxW-1:0] cand_way_span;
  logic      [   ChanSpan-1:0]                     cpl_valid_span;

  // Regroup the ready dies by channel
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      for (int unsigned way = 0; way < WaysPerChannel; way++) begin
        way_ready[ch][way] = ready_i[way*NumChannels+ch];
      end
    end
  end

  // Pad the per-channel vectors to a power of two, so that no index passes their end
  always_comb begin
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      way_ready_span[ch] = WaySpan'(way_ready[ch]);
    end
  end

  assign cand_way_span  = (ChanSpan * WayIdxW)'(cand_way_q);
  assign cpl_valid_span = ChanSpan'(cpl_valid_i);

  // Pick one way per channel and register it. A registered way that is still ready stays the
  // only request of its arbiter until it issues, so that a way that loses the issue slot to a
  // completion, a bubble or a selection change keeps its turn.
  for (genvar ch = 0; ch < NumChannels; ch++) begin : gen_chan
    assign way_req[ch] = chan_req[ch] ? (WaysPerChannel'(1) << cand_way_q[ch]) : way_ready[ch];

    mdn_rr_arb #(
        .N(WaysPerChannel)
    ) u_way_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (way_req[ch]),
        .gnt_o    (way_gnt[ch]),
        .advance_i(way_advance[ch])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q[ch] <= 1'b0;
        cand_way_q[ch]   <= '0;
      end else begin
        cand_valid_q[ch] <= (way_gnt[ch] != '0) && !way_advance[ch];
        cand_way_q[ch]   <= onehot_index_way(way_gnt[ch]);
      end
    end

    // Check the registered way is still ready
    assign chan_req[ch] = cand_valid_q[ch] && way_ready_span[ch][cand_way_q[ch]];
    assign way_advance[ch] = issue_i && chan_gnt[ch];
  end

  // Keep the channel picked last when it lost the issue slot and its candidate is still ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_chan_q  <= '0;
      turn_way_q   <= '0;
    end else begin
      turn_valid_q <= pick_valid_o && !issue_i;
      turn_chan_q  <= pick_chan_o;
      turn_way_q   <= pick_way_o;
    end
  end

  assign chan_req_span = ChanSpan'(chan_req);
  assign turn_hold = turn_valid_q && chan_req_span[turn_chan_q];
  assign chan_arb_req = turn_hold ? (NumChannels'(1) << turn_chan_q) : chan_req;

  // Pick one channel among the registered candidates
  mdn_rr_arb #(
      .N(NumChannels)
  ) u_chan_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (chan_arb_req),
      .gnt_o    (chan_gnt),
      .advance_i(issue_i)
  );

  assign pick_valid_o = (chan_req != '0);
  assign pick_chan_o = onehot_index_chan(chan_gnt);
  assign pick_way_o = cand_way_span[pick_chan_o];
  assign pick_die_o = DieIdxW'(32'(pick_way_o) * NumChannels + 32'(pick_chan_o));

  // Pick a completing channel a cycle ahead, skipping the one already chosen.
  // The take only enables the update, so that it stays out of the arbiter.
  assign cpl_req = cpl_valid_i & ~(cpl_sel_valid_q ? chan_onehot(cpl_sel_chan_q) : '0);
  assign cpl_advance = (cpl_req != '0) && (!cpl_sel_valid_q || cpl_take_i);

  // Copy the chosen channel's queue head, which stays put until it is taken
  always_comb begin
    cpl_gnt_head = '0;
    for (int unsigned ch = 0; ch < NumChannels; ch++) begin
      if (cpl_gnt[ch]) begin
        cpl_gnt_head = cpl_gnt_head | cpl_i[ch];
      end
    end
  end

  mdn_rr_arb #(
      .N(NumChannels)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cpl_req),
      .gnt_o    (cpl_gnt),
      .advance_i(cpl_advance)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_sel_valid_q <= 1'b0;
      cpl_sel_chan_q  <= '0;
      cpl_sel_head_q  <= '0;
    end else if (!cpl_sel_valid_q || cpl_take_i) begin
      cpl_sel_valid_q <= (cpl_req != '0);
      cpl_sel_chan_q  <= onehot_index_chan(cpl_gnt);
      cpl_sel_head_q  <= cpl_gnt_head;
    end
  end

  assign cpl_pick_valid_o = cpl_sel_valid_q && cpl_valid_span[cpl_sel_chan_q];
  assign cpl_pick_chan_o  = cpl_sel_chan_q;
  assign cpl_pick_o       = cpl_sel_head_q;

  function automatic logic [WayIdxW-1:0] onehot_index_way(logic [WaysPerChannel-1:0] onehot);
    logic [WayIdxW-1:0] index;
    index = '0;
    for (int unsigned bit_idx = 0; bit_idx < WaysPerChannel; bit_idx++) begin
      if (onehot[bit_idx]) begin
        index = index | WayIdxW'(bit_idx);
      end
    end
    return index;
  endfunction

  function automatic logic [ChanIdxW-1:0] onehot_index_chan(logic [NumChannels-1:0] onehot);
    logic [ChanIdxW-1:0] index;
    index = '0;
    for (int unsigned bit_idx = 0; bit_idx < NumChannels; bit_idx++) begin
      if (onehot[bit_idx]) begin
        index = index | ChanIdxW'(bit_idx);
      end
    end
    return index;
  endfunction

  function automatic logic [NumChannels-1:0] chan_onehot(logic [ChanIdxW-1:0] index);
    logic [NumChannels-1:0] onehot;
    onehot = '0;
    onehot[index] = 1'b1;
    return onehot;
  endfunction

  `MDN_ASSERT(mdn_sched_pick_ready, pick_valid_o |-> ready_i[pick_die_o])
  `MDN_ASSERT(
      mdn_sched_pick_keep_chan,
      turn_valid_q && chan_req_span[turn_chan_q] |-> pick_valid_o && pick_chan_o == turn_chan_q)
  `MDN_ASSERT(
      mdn_sched_pick_keep_way,
      turn_valid_q |-> cand_valid_q[turn_chan_q] && (cand_way_span[turn_chan_q] == turn_way_q))
  `MDN_ASSERT(mdn_sched_pick_issue, issue_i |-> pick_valid_o)
  `MDN_ASSERT(mdn_sched_pick_cpl_take, cpl_take_i |-> cpl_pick_valid_o)
  `MDN_ASSERT(mdn_sched_pick_cpl_head, cpl_pick_valid_o |-> cpl_sel_head_q == cpl_i[cpl_sel_chan_q])
  `MDN_ASSERT(mdn_sched_pick_cpl_one_gnt, $onehot0(cpl_gnt))
  `MDN_ASSERT_KNOWN(mdn_sched_pick_ready_known, ready_i)

endmodule
