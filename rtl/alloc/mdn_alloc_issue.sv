// Shared page issue stage

`include "mdn_assert.svh"

module mdn_alloc_issue
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Dies whose next program the scheduler can take at once
    input logic [NumDies-1:0] die_room_i,

    // Placed pages from the two streams
    input  logic        [1:0] page_valid_i,
    output logic        [1:0] page_ready_o,
    input  alloc_page_t [1:0] page_i,

    // Descriptors, XOR requests and P2L beats
    output logic                          prog_valid_o,
    input  logic                          prog_ready_i,
    output prog_desc_t                    prog_o,
    output logic                          xor_valid_o,
    input  logic                          xor_ready_i,
    output xor_req_t                      xor_o,
    output logic       [1:0][XorSeqW-1:0] xor_end_o,
    output logic                          par_desc_valid_o,
    input  logic                          par_desc_ready_i,
    output prog_desc_t                    par_desc_o,
    output logic                          p2l_valid_o,
    input  logic                          p2l_ready_i,
    output p2l_beat_t                     p2l_o,

    // Map updates, window retires and cleared failures
    output logic                     map_req_valid_o,
    input  logic                     map_req_ready_i,
    output map_req_t                 map_req_o,
    output logic                     win_retire_valid_o,
    output logic       [WinIdxW-1:0] win_retire_idx_o,
    output logic                     fail_clear_valid_o,
    input  logic                     fail_clear_ready_i,
    output page_addr_t               fail_clear_o,

    // Commit entry of the descriptor's stripe and the GC map updates the descriptor owes
    input  logic [CommitTagW-1:0] gc_tag_i,
    output logic [           2:0] gc_map_owed_o,

    // Cleared failures and map updates still owed
    output logic                   clear_acc_o,
    output stream_e                clear_stream_o,
    output logic    [  BlockW-1:0] clear_sb_o,
    output logic    [MapPendW-1:0] map_pending_o,
    output logic                   map_acc_o,
    output logic                   p2l_pending_o,
    output logic                   busy_o,
    output logic                   evt_stripe_close_o,

    // Rewrite left unmapped for want of its LBAs
    output logic                   lost_valid_o,
    input  logic                   lost_ready_i,
    output logic    [        31:0] lost_info_o
);

  alloc_page_t page_q;
  logic busy_q;
  logic desc_done_q;
  logic p2l_done_q;
  logic [2:0] map_count_q;
  logic [CommitTagW-1:0] gc_tag_q;
  logic last_pick_q;
  logic clear_valid_q;
  page_addr_t clear_addr_q;
  stream_e clear_stream_q;
  logic [MapPendW-1:0] map_pending_q;
  logic [1:0][XorSeqW-1:0] xor_seq_q;
  logic [1:0][XorSeqW-1:0] xor_end_q;
  logic [1:0] xq_valid_q;
  alloc_xor_page_t [1:0] xq_q;
  logic [1:0][2:0] xq_count_q;
  logic [1:0] xq_desc_q;
  stream_e xor_turn_q;
  logic par_lock_q;
  stream_e par_lock_stream_q;

  logic [$clog2(MapQueueDepth+1)-1:0] unused_map_count;
  logic [1:0] page_ok;
  logic [1:0] page_room;
  logic [DieSpan-1:0] die_room_span;
  logic pick_gc;
  logic load;
  logic [1:0][SectorsPerPage-1:0] load_pad;
  logic [1:0] xq_open;
  logic [1:0] xq_part;
  logic [1:0] xq_par;
  stream_e xor_pick;
  logic xor_take;
  logic [1:0] xor_taken;
  stream_e par_pick;
  logic par_fire;
  logic done;
  logic [SectorW-1:0] xor_sector;
  logic [SectorW-1:0] map_sector;
  logic map_unit_real;
  logic map_push_valid;
  logic map_push_ready;
  alloc_map_entry_t map_push;
  logic map_pop_valid;
  logic map_pop_ready;
  alloc_map_entry_t map_pop;
  logic map_accept;
  logic map_taken;
  logic map_push_go;
  logic [2:0] real_count;
  l2p_entry_t new_entry;

  // Take a stream's page only once its XOR register is empty, and alternate between streams.
  // The page's XOR requests and parity descriptor wait there, so a final page that the parity
  // unit holds at its port keeps only its own stream waiting. A page whose die has no free
  // record waits in its stream too, before its units are summed, so that it holds neither the
  // other stream nor the parity program of a stripe whose units are all summed.
  assign die_room_span = DieSpan'(die_room_i);
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      page_room[t] = die_room_span[DieIdxW'(page_i[t].addr.die)];
    end
  end
  assign page_ok = page_valid_i & ~xq_valid_q & page_room;

  always_comb begin
    if (page_ok == 2'b11) begin
      pick_gc = !last_pick_q;
    end else begin
      pick_gc = page_ok[STREAM_GC];
    end
  end

  assign done = busy_q && desc_done_q && (p2l_done_q || !page_q.p2l_en) && (map_count_q == 3'd4);
  assign load = (page_ok != 2'b00) && (!busy_q || done);
  assign page_ready_o[STREAM_HOST] = load && !pick_gc;
  assign page_ready_o[STREAM_GC] = load && pick_gc;

  always_comb begin
    real_count = '0;
    for (int s = 0; s < SectorsPerPage; s++) begin
      real_count = real_count + 3'(page_q.unit_mask[s] && !page_q.unmapped);
    end
  end

  // Hold one page while its work goes out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q <= '0;
      busy_q <= 1'b0;
      desc_done_q <= 1'b0;
      p2l_done_q <= 1'b0;
      map_count_q <= '0;
      gc_tag_q <= '0;
      last_pick_q <= 1'b0;
    end else begin
      if (load) begin
        page_q <= page_i[pick_gc];
        busy_q <= 1'b1;
        desc_done_q <= 1'b0;
        p2l_done_q <= 1'b0;
        map_count_q <= '0;
        last_pick_q <= pick_gc;
      end else begin
        if (done) begin
          busy_q <= 1'b0;
        end
        if (prog_valid_o && prog_ready_i) begin
          desc_done_q <= 1'b1;
          gc_tag_q <= gc_tag_i;
        end
        if (p2l_valid_o && p2l_ready_i) begin
          p2l_done_q <= 1'b1;
        end
        if (busy_q && desc_done_q && map_count_q != 3'd4 && (!map_unit_real || map_push_go)) begin
          map_count_q <= map_count_q + 1'b1;
        end
      end
    end
  end

  // Program descriptor
  assign prog_valid_o = busy_q && !desc_done_q;
  always_comb begin
    prog_o = '0;
    prog_o.kind = page_q.kind;
    prog_o.stream = page_q.stream;
    prog_o.addr = page_q.addr;
    prog_o.handle = page_q.handle;
    prog_o.unit_mask = page_q.unit_mask;
    prog_o.tag = page_q.tag;
    prog_o.slot = page_q.slot;
    prog_o.page_seq = page_q.page_seq;
    prog_o.rewrite = page_q.rewrite;
    prog_o.pool_idx = page_q.pool_idx;
  end

  // Pad sectors of each offered page
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int sec = 0; sec < SectorsPerPage; sec++) begin
        load_pad[t][sec] = (page_i[t].kind == PK_PAD) ||
                           (page_i[t].kind == PK_DATA && !page_i[t].unit_mask[sec]);
      end
    end
  end

  // Keep each page's XOR requests and parity descriptor in its stream's register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xq_valid_q <= '0;
      xq_q <= '0;
      xq_count_q <= '0;
      xq_desc_q <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (load && pick_gc == t[0]) begin
          xq_valid_q[t] <= page_i[t].xor_en || page_i[t].final_page;
          xq_q[t] <= '{
              addr: page_i[t].addr,
              slot: page_i[t].slot,
              first: page_i[t].first,
              final_page: page_i[t].final_page,
              xor_final: page_i[t].xor_final,
              parity_die: page_i[t].parity_die,
              pad: load_pad[t],
              handle: page_i[t].handle
          };
          xq_count_q[t] <= page_i[t].xor_en ? 3'd0 : 3'd4;
          xq_desc_q[t] <= 1'b0;
        end
        if (prog_valid_o && prog_ready_i && page_q.stream == stream_e'(t)) begin
          xq_desc_q[t] <= 1'b1;
        end
        if (xor_taken[t]) begin
          xq_count_q[t] <= xq_count_q[t] + 3'd1;
          if (xq_count_q[t] == 3'd3 && !xq_q[t].final_page) begin
            xq_valid_q[t] <= 1'b0;
          end
        end
        if (par_fire && par_pick == stream_e'(t)) begin
          xq_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  // Offer the streams' requests in turn. The parity unit may refuse one stream's request and
  // take the other's, so a refused request gives way to the other stream in the next cycle. Each
  // stream's request stays as it is until taken. Once a final page has a unit taken, its stream
  // keeps the port, so the parity unit sees a final page's four units together.
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      xq_open[t] = xq_valid_q[t] && (xq_count_q[t] != 3'd4);
      xq_part[t] = xq_open[t] && xq_q[t].xor_final && (xq_count_q[t] != 3'd0);
      xq_par[t]  = xq_valid_q[t] && xq_q[t].final_page && (xq_count_q[t] == 3'd4) && xq_desc_q[t];
    end
    if (xq_part[STREAM_HOST]) begin
      xor_pick = STREAM_HOST;
    end else if (xq_part[STREAM_GC]) begin
      xor_pick = STREAM_GC;
    end else if (xq_open[xor_turn_q] || !xq_open[!xor_turn_q]) begin
      xor_pick = xor_turn_q;
    end else begin
      xor_pick = stream_e'(!xor_turn_q);
    end
  end

  assign xor_sector = xq_count_q[xor_pick][SectorW-1:0];
  assign xor_valid_o = xq_open[xor_pick];
  assign xor_take = xor_valid_o && xor_ready_i;
  assign xor_taken[STREAM_HOST] = xor_take && (xor_pick == STREAM_HOST);
  assign xor_taken[STREAM_GC] = xor_take && (xor_pick == STREAM_GC);
  assign xor_o.handle = xq_q[xor_pick].handle[xor_sector];
  assign xor_o.slot = xq_q[xor_pick].slot;
  assign xor_o.sector = xor_sector;
  assign xor_o.first = xq_q[xor_pick].first;
  assign xor_o.final_member = xq_q[xor_pick].xor_final;
  assign xor_o.pad = xq_q[xor_pick].pad[xor_sector];
  assign xor_o.stream = xor_pick;
  assign xor_o.seq = xor_seq_q[xor_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_turn_q <= STREAM_HOST;
    end else if (xor_valid_o) begin
      xor_turn_q <= stream_e'(!xor_pick);
    end
  end

  // Number XOR requests per stream, and count those owed by every page taken so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_seq_q <= '0;
      xor_end_q <= '0;
    end else begin
      if (xor_take) begin
        xor_seq_q[xor_pick] <= xor_seq_q[xor_pick] + 1'b1;
      end
      if (load && page_i[pick_gc].xor_en) begin
        xor_end_q[pick_gc] <= xor_end_q[pick_gc] + XorSeqW'(SectorsPerPage);
      end
    end
  end

  assign xor_end_o = xor_end_q;

  // Parity descriptor after the final page's descriptor and XOR requests, host first, and held
  // on its stream until taken
  always_comb begin
    if (par_lock_q) begin
      par_pick = par_lock_stream_q;
    end else if (xq_par[STREAM_HOST]) begin
      par_pick = STREAM_HOST;
    end else begin
      par_pick = STREAM_GC;
    end
  end

  assign par_desc_valid_o = xq_par[par_pick];
  assign par_fire = par_desc_valid_o && par_desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_lock_q <= 1'b0;
      par_lock_stream_q <= STREAM_HOST;
    end else begin
      par_lock_q <= par_desc_valid_o && !par_desc_ready_i;
      par_lock_stream_q <= par_pick;
    end
  end

  always_comb begin
    par_desc_o = '0;
    par_desc_o.kind = PK_PARITY;
    par_desc_o.stream = par_pick;
    par_desc_o.addr.die = xq_q[par_pick].parity_die;
    par_desc_o.addr.block = xq_q[par_pick].addr.block;
    par_desc_o.addr.page = xq_q[par_pick].addr.page;
    par_desc_o.slot = xq_q[par_pick].slot;
  end

  // P2L beat, with all ones for pad sectors
  assign p2l_valid_o = busy_q && page_q.p2l_en && !p2l_done_q;
  always_comb begin
    p2l_o.stream = page_q.stream;
    p2l_o.sb = page_q.addr.block;
    p2l_o.page_seq = page_q.page_seq;
    for (int s = 0; s < SectorsPerPage; s++) begin
      p2l_o.lba[s] = (page_q.unit_mask[s] && !page_q.lost[s] && !page_q.unmapped) ?
          page_q.lba[s] : '1;
    end
  end

  // Map updates, one per real unit, after the descriptor. A rewrite whose LBAs are unknown
  // queues one entry that only clears the failure, and it waits for the error log to take its
  // entry, so the loss is never dropped from the log.
  assign map_sector = map_count_q[SectorW-1:0];
  assign map_unit_real = page_q.unmapped ? (map_sector == '0) : page_q.unit_mask[map_sector];
  assign map_push_go = map_push_ready && (!page_q.unmapped || lost_ready_i);
  assign map_push_valid = busy_q && desc_done_q && (map_count_q != 3'd4) && map_unit_real &&
                          (!page_q.unmapped || lost_ready_i);
  assign lost_valid_o = busy_q && desc_done_q && (map_count_q != 3'd4) && map_unit_real &&
                        page_q.unmapped && map_push_ready;
  assign lost_info_o = 32'(page_q.fail_addr);
  assign new_entry = {page_q.addr.die, page_q.addr.block, page_q.addr.page, map_sector};

  always_comb begin
    map_push = '0;
    map_push.req.lba = page_q.lba[map_sector];
    map_push.req.src = MSRC_ALLOC;
    map_push.stream = page_q.stream;
    map_push.req.new_entry = page_q.lost[map_sector] ? l2p_entry_t'(L2pLost) : new_entry;
    if (page_q.rewrite) begin
      map_push.req.op = MAP_COND_UPDATE;
      map_push.req.expect_entry = {
        page_q.fail_addr.die, page_q.fail_addr.block, page_q.fail_addr.page, map_sector
      };
      map_push.clear = page_q.unmapped || ((page_q.unit_mask >> (3'(map_sector) + 3'd1)) == '0);
      map_push.skip = page_q.unmapped;
    end else if (page_q.stream == STREAM_GC) begin
      map_push.req.op = MAP_COND_UPDATE;
      map_push.req.expect_entry = page_q.aux[map_sector];
    end else begin
      map_push.req.op  = MAP_UPDATE;
      map_push.req.ctx = MapCtxW'(page_q.aux[map_sector][WinIdxW-1:0]);
      map_push.retire  = 1'b1;
    end
    if (page_q.stream == STREAM_GC) begin
      map_push.req.ctx = MapCtxW'(gc_tag_q);
      map_push.req.ctx[MapCtxGcBit] = 1'b1;
    end
  end

  mdn_fifo #(
      .Width($bits(alloc_map_entry_t)),
      .Depth(MapQueueDepth)
  ) u_map_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(map_push_valid),
      .push_ready_o(map_push_ready),
      .push_data_i (map_push),
      .pop_valid_o (map_pop_valid),
      .pop_ready_i (map_pop_ready),
      .pop_data_o  (map_pop),
      .count_o     (unused_map_count)
  );

  // Hold a cleared failure until the scheduler takes it
  assign map_req_valid_o = map_pop_valid && !map_pop.skip && !(map_pop.clear && clear_valid_q);
  assign map_req_o = map_pop.req;
  assign map_pop_ready = (map_req_ready_i || (map_pop_valid && map_pop.skip)) &&
                         !(map_pop.clear && clear_valid_q);
  assign map_accept = map_req_valid_o && map_req_ready_i;
  assign map_taken = map_pop_valid && map_pop_ready;
  assign win_retire_valid_o = map_accept && map_pop.retire;
  assign win_retire_idx_o = map_pop.req.ctx[WinIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_valid_q  <= 1'b0;
      clear_addr_q   <= '0;
      clear_stream_q <= STREAM_HOST;
    end else begin
      if (fail_clear_valid_o && fail_clear_ready_i) begin
        clear_valid_q <= 1'b0;
      end
      if (map_taken && map_pop.clear) begin
        clear_valid_q  <= 1'b1;
        clear_addr_q   <= map_pop.req.expect_entry[EntryW-1:SectorW];
        clear_stream_q <= map_pop.stream;
      end
    end
  end

  assign fail_clear_valid_o = clear_valid_q;
  assign fail_clear_o = clear_addr_q;

  // Count map updates owed by accepted descriptors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_pending_q <= '0;
    end else begin
      map_pending_q <= map_pending_q
                       + ((prog_valid_o && prog_ready_i) ? MapPendW'(real_count) : '0)
                       - MapPendW'(map_accept);
    end
  end

  assign map_pending_o = map_pending_q;
  assign gc_map_owed_o = (page_q.stream == STREAM_GC) ? real_count : '0;
  assign map_acc_o = map_accept;
  assign p2l_pending_o = p2l_valid_o;
  assign busy_o = busy_q || (xq_valid_q != '0);

  // Report cleared failures
  assign clear_acc_o = fail_clear_valid_o && fail_clear_ready_i;
  assign clear_stream_o = clear_stream_q;
  assign clear_sb_o = clear_addr_q.block;
  assign evt_stripe_close_o = par_fire;

  logic unused_in;
  assign unused_in = ^{
    unused_map_count,
    page_q.xor_en,
    page_q.xor_final,
    page_q.first,
    page_q.final_page,
    page_q.parity_die,
    xq_q[STREAM_HOST].addr.die,
    xq_q[STREAM_GC].addr.die
  };

  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_prog, prog_valid_o, prog_ready_i, prog_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_xor_host, xq_open[STREAM_HOST], xor_taken[STREAM_HOST],
                        {xq_q[STREAM_HOST], xq_count_q[STREAM_HOST]})
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_xor_gc, xq_open[STREAM_GC], xor_taken[STREAM_GC],
                        {xq_q[STREAM_GC], xq_count_q[STREAM_GC]})
  `MDN_ASSERT(mdn_alloc_issue_final_together, xq_part != 2'b11)
  `MDN_ASSERT(mdn_alloc_issue_load_empty, load |-> !xq_valid_q[pick_gc])
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_par, par_desc_valid_o, par_desc_ready_i, par_desc_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_p2l, p2l_valid_o, p2l_ready_i, p2l_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_map, map_req_valid_o, map_req_ready_i, map_req_o)
  `MDN_ASSERT_HANDSHAKE(mdn_alloc_issue_clear, fail_clear_valid_o, fail_clear_ready_i, fail_clear_o)
  `MDN_ASSERT(mdn_alloc_issue_map_after_desc, map_push_valid |-> desc_done_q)
  `MDN_ASSERT(mdn_alloc_issue_par_after_xor, par_desc_valid_o |-> xq_count_q[par_pick] == 3'd4)
  `MDN_ASSERT(mdn_alloc_issue_par_after_desc, par_desc_valid_o |-> xq_desc_q[par_pick])
  `MDN_ASSERT(mdn_alloc_issue_pending_range,
              map_pending_q <= MapPendW'(MapQueueDepth * SectorsPerPage))
  `MDN_ASSERT(mdn_alloc_issue_xor_end_host,
              XorSeqW'(xor_end_q[STREAM_HOST] - xor_seq_q[STREAM_HOST]) <= XorSeqW'(SectorsPerPage))
  `MDN_ASSERT(mdn_alloc_issue_xor_end_gc,
              XorSeqW'(xor_end_q[STREAM_GC] - xor_seq_q[STREAM_GC]) <= XorSeqW'(SectorsPerPage))
  `MDN_ASSERT(mdn_alloc_issue_xor_owed, xor_valid_o |-> xor_o.seq != xor_end_q[xor_pick])
  `MDN_ASSERT(mdn_alloc_issue_skip_clears, map_pop_valid && map_pop.skip |-> map_pop.clear)
  `MDN_ASSERT(mdn_alloc_issue_unmapped_rewrite, busy_q && page_q.unmapped |-> page_q.rewrite)
  `MDN_ASSERT(mdn_alloc_issue_load_stream, load |-> page_i[pick_gc].stream == stream_e'(pick_gc))

endmodule
