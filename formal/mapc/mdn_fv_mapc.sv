// Map cache proof harness

module mdn_fv_mapc
  import mdn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic     [         1:0] port_load_i,
    input map_req_t [         1:0] port_req_i,
    input logic     [         1:0] port_rsp_ready_i,
    input logic                    vc_ready_i,
    input logic                    clean_i,
    input logic                    clean_pass_req_i,
    input logic                    err_ready_i,
    input logic                    ar_ready_i,
    input logic                    r_valid_i,
    input logic                    r_pick_i,
    input logic     [AxiDataW-1:0] r_data_i,
    input logic     [         1:0] r_resp_i,
    input logic                    aw_ready_i,
    input logic                    w_ready_i,
    input logic                    b_valid_i,
    input logic     [         1:0] b_resp_i
);

  localparam int unsigned ProofLbas = 32;
  localparam int unsigned CodeW = 10;
  localparam int unsigned SeqW = 3;
  localparam int unsigned LineW = 2;
  localparam int unsigned CountW = 8;
  localparam int unsigned CtxMarkBit = 23;
  localparam int unsigned CtxSeqLsb = 20;
  localparam int unsigned CtxNewLsb = 10;
  localparam int unsigned CtxExpectLsb = 0;
  localparam int unsigned ReadSlots = 2;
  localparam logic [CodeW-1:0] CodeUnmapped = '1;
  localparam int unsigned ProofMshrs = 2;

  // Decode an entry from its ten-bit code
  function automatic l2p_entry_t decode(logic [CodeW-1:0] code);
    l2p_entry_t entry;
    if (code == CodeUnmapped) begin
      entry = l2p_entry_t'(L2pUnmapped);
    end else begin
      entry = '0;
      entry.die = DieW'(code[9:8]);
      entry.block = BlockW'(code[7:5]);
      entry.page = PageW'(code[4:2]);
      entry.sector = code[1:0];
    end
    return entry;
  endfunction

  // Reduce an answer to the valid-count change it sends
  function automatic vc_change_t change_of(l2p_entry_t old_entry, l2p_entry_t new_entry);
    vc_change_t change;
    change.old_mapped = (old_entry != L2pUnmapped) && (old_entry != L2pLost);
    change.old_sb = old_entry.block;
    change.new_mapped = (new_entry != L2pUnmapped) && (new_entry != L2pLost);
    change.new_sb = new_entry.block;
    return change;
  endfunction

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked LBA and the tracked change number once
  logic [4:0] watch_lba_q;
  logic [CountW-1:0] watch_change_q;
  l2p_entry_t dram_entry_q;

  always_ff @(posedge clk_i) begin
    watch_lba_q <= watch_lba_q;
    watch_change_q <= watch_change_q;
  end

  // ---------------------------------------------------------------------------
  // Requesters: front end and allocator ports, held until taken
  // ---------------------------------------------------------------------------

  logic src_req_valid[NumMapSrcs];
  logic src_req_ready[NumMapSrcs];
  map_req_t src_req[NumMapSrcs];
  logic src_rsp_valid[NumMapSrcs];
  logic src_rsp_ready[NumMapSrcs];
  map_rsp_t src_rsp[NumMapSrcs];
  logic [1:0] port_valid_q;
  map_req_t [1:0] port_req_q;

  for (genvar port = 0; port < 2; port++) begin : gen_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_valid_q[port] <= 1'b0;
        port_req_q[port]   <= '0;
      end else if (!port_valid_q[port] || src_req_ready[port]) begin
        port_valid_q[port] <= port_load_i[port];
        port_req_q[port]   <= port_req_i[port];
      end
    end

    // Keep requests to the proof's LBAs and coded entries
    always_comb begin
      assume (port_req_i[port].lba < ProofLbas);
      assume (port_req_i[port].op != 2'd3);
      assume (port_req_i[port].new_entry == decode(port_req_i[port].ctx[CtxNewLsb+:CodeW]));
      assume (port_req_i[port].expect_entry == decode(port_req_i[port].ctx[CtxExpectLsb+:CodeW]));
    end

    assign src_req_valid[port] = port_valid_q[port];
    assign src_req[port] = port_req_q[port];
    assign src_rsp_ready[port] = port_rsp_ready_i[port];
  end

  // Garbage collection and rebuild ports stay idle
  for (genvar port = 2; port < NumMapSrcs; port++) begin : gen_idle_port
    assign src_req_valid[port] = 1'b0;
    assign src_req[port] = '0;
    assign src_rsp_ready[port] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Arbiter and map cache
  // ---------------------------------------------------------------------------

  logic arb_req_valid;
  logic cache_req_ready;
  map_req_t arb_req;
  map_req_t cache_req;
  logic cache_rsp_valid;
  logic arb_rsp_ready;
  map_rsp_t cache_rsp;
  logic vc_valid;
  vc_change_t vc;
  logic clean_busy;
  logic clean_pass_start;
  logic clean_pass_end;
  logic ar_valid;
  axi_req_t ar;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic aw_valid;
  logic aw_ready;
  axi_req_t aw;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic evt_lookup;
  logic evt_miss;
  logic err_valid;
  err_entry_t err;
  logic [SeqW-1:0] accept_seq_q;
  logic [SeqW-1:0] answer_seq_q;
  logic ar_room;
  logic ar_fire;
  logic r_fire;
  logic [ReadSlots-1:0] slot_valid_q;
  logic [ReadSlots-1:0][AxiUidW-1:0] slot_id_q;
  logic [ReadSlots-1:0][LineW-1:0] slot_line_q;
  logic [ReadSlots-1:0] slot_beat_q;
  logic slot_free_pick;
  logic burst_busy_q;
  logic burst_slot_q;
  logic burst_slot;
  logic [LineW-1:0] watch_line;
  logic aw_busy_q;
  logic [LineW-1:0] aw_line_q;
  logic w_beat_q;
  logic b_pending_q;
  l2p_entry_t written_entry_q;
  logic watch_write;

  mdn_mapc_pkg::map_copy_t copy;
  mdn_mapc_pkg::map_ask_t ask;

  mdn_map_arb u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .src_req_valid_i(src_req_valid),
      .src_req_ready_o(src_req_ready),
      .src_req_i      (src_req),
      .src_rsp_valid_o(src_rsp_valid),
      .src_rsp_ready_i(src_rsp_ready),
      .src_rsp_o      (src_rsp),
      .req_valid_o    (arb_req_valid),
      .req_ready_i    (cache_req_ready),
      .req_o          (arb_req),
      .rsp_valid_i    (cache_rsp_valid),
      .rsp_ready_o    (arb_rsp_ready),
      .rsp_i          (cache_rsp),
      .copy_i         (copy),
      .ask_o          (ask)
  );

  // Mark requests of the tracked LBA with their acceptance number
  always_comb begin
    cache_req = arb_req;
    cache_req.ctx[CtxMarkBit] = (arb_req.lba == LbaW'(watch_lba_q));
    cache_req.ctx[CtxSeqLsb+:SeqW] = accept_seq_q;
  end

  // Build the cache with two MSHRs, which the four lines of the proof's LBAs can fill
  // Pending-program lookups: every page has reported
  logic pend_req_valid;
  logic pend_rsp_valid;

  always_ff @(posedge clk_i) begin
    pend_rsp_valid <= rst_ni && pend_req_valid;
  end

  mdn_mapc #(
      .Mshrs(ProofMshrs)
  ) u_mapc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       ('0),
      .req_valid_i (arb_req_valid),
      .req_ready_o (cache_req_ready),
      .req_i       (cache_req),
      .copy_o      (copy),
      .ask_i       (ask),
      .rsp_valid_o (cache_rsp_valid),
      .rsp_ready_i (arb_rsp_ready),
      .rsp_o       (cache_rsp),
      .vc_valid_o  (vc_valid),
      .vc_ready_i  (vc_ready_i),
      .vc_o        (vc),
      .clean_i     (clean_i),
      .clean_busy_o(clean_busy),
      .clean_pass_req_i(clean_pass_req_i),
      .clean_pass_start_o(clean_pass_start),
      .clean_pass_end_o(clean_pass_end),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (ar_ready_i && ar_room),
      .ar_o        (ar),
      .r_valid_i   (r_valid),
      .r_ready_o   (r_ready),
      .r_i         (r),
      .aw_valid_o  (aw_valid),
      .aw_ready_i  (aw_ready),
      .aw_o        (aw),
      .w_valid_o   (w_valid),
      .w_ready_i   (w_ready),
      .w_o         (w),
      .b_valid_i   (b_valid),
      .b_ready_o   (b_ready),
      .b_i         (b),
      .pend_req_valid_o(pend_req_valid),
      .pend_req_ready_i(1'b1),
      .pend_req_o(),
      .pend_rsp_valid_i(pend_rsp_valid),
      .pend_rsp_pending_i(1'b0),
      .pend_rsp_program_i(1'b0),
      .evt_lookup_o(evt_lookup),
      .evt_miss_o  (evt_miss),
      .err_valid_o (err_valid),
      .err_ready_i (err_ready_i),
      .err_o       (err)
  );

  // ---------------------------------------------------------------------------
  // DRAM: two reads outstanding, answered in either order, one write burst
  // ---------------------------------------------------------------------------


  assign watch_line = watch_lba_q[4:3];
  assign ar_room = (slot_valid_q != '1);
  assign ar_fire = ar_valid && ar_ready_i && ar_room;
  assign slot_free_pick = slot_valid_q[0];

  // Read data: the tracked entry comes from the DRAM model
  assign burst_slot = burst_busy_q ? burst_slot_q : (r_pick_i ? slot_valid_q[1] : !slot_valid_q[0]);
  assign r_valid = r_valid_i && slot_valid_q[burst_slot];
  assign r_fire = r_valid && r_ready;

  always_comb begin
    r = '0;
    r.id = slot_id_q[burst_slot];
    r.data = r_data_i;
    r.resp = r_resp_i;
    r.last = slot_beat_q[burst_slot];
    for (int unsigned index = 0; index < 4; index++) begin
      if (slot_line_q[burst_slot] == watch_line && slot_beat_q[burst_slot] == watch_lba_q[2]
          && watch_lba_q[1:0] == 2'(index)) begin
        r.data[32*index+:32] = dram_entry_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_id_q <= '0;
      slot_line_q <= '0;
      slot_beat_q <= '0;
      burst_busy_q <= 1'b0;
      burst_slot_q <= 1'b0;
    end else begin
      if (r_fire) begin
        burst_busy_q <= !r.last;
        burst_slot_q <= burst_slot;
        slot_beat_q[burst_slot] <= !slot_beat_q[burst_slot];
        if (r.last) begin
          slot_valid_q[burst_slot] <= 1'b0;
        end
      end
      if (ar_fire) begin
        slot_valid_q[slot_free_pick] <= 1'b1;
        slot_id_q[slot_free_pick] <= ar.id;
        slot_line_q[slot_free_pick] <= ar.addr[5+:LineW];
        slot_beat_q[slot_free_pick] <= 1'b0;
      end
    end
  end

  // Write bursts: the tracked entry changes on a good response
  assign aw_ready = aw_ready_i && !aw_busy_q;
  assign w_ready = w_ready_i && aw_busy_q && !b_pending_q;
  assign b_valid = b_valid_i && b_pending_q;
  assign b = '{id: '0, resp: b_resp_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_busy_q <= 1'b0;
      aw_line_q <= '0;
      w_beat_q <= 1'b0;
      b_pending_q <= 1'b0;
      written_entry_q <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_busy_q <= 1'b1;
        aw_line_q <= aw.addr[5+:LineW];
        w_beat_q  <= 1'b0;
      end
      if (w_valid && w_ready) begin
        w_beat_q <= !w_beat_q;
        if (w_beat_q == watch_lba_q[2]) begin
          written_entry_q <= w.data[32*watch_lba_q[1:0]+:32];
        end
        if (w.last) begin
          b_pending_q <= 1'b1;
        end
      end
      if (b_valid && b_ready) begin
        aw_busy_q   <= 1'b0;
        b_pending_q <= 1'b0;
      end
    end
  end

  // The DRAM entry starts at any value and survives reset
  always_ff @(posedge clk_i) begin
    if (b_valid && b_ready && b.resp == AxiRespOkay && aw_line_q == watch_line) begin
      dram_entry_q <= written_entry_q;
    end
  end

  assign watch_write = aw_busy_q && (aw_line_q == watch_line);

  // ---------------------------------------------------------------------------
  // Reference: the tracked entry in acceptance order
  // ---------------------------------------------------------------------------

  logic rsp_fire;
  logic rsp_watch;
  logic [CodeW-1:0] rsp_new_code;
  logic [CodeW-1:0] rsp_expect_code;
  logic rsp_change;
  l2p_entry_t shadow_q;
  logic shadow_set_q;
  logic [CountW-1:0] change_count_q;
  logic [CountW-1:0] vc_count_q;
  logic change_seen_q;
  logic vc_seen_q;
  vc_change_t change_q;
  vc_change_t vc_q;

  assign rsp_fire = cache_rsp_valid && arb_rsp_ready;
  assign rsp_watch = cache_rsp.ctx[CtxMarkBit];
  assign rsp_new_code = cache_rsp.ctx[CtxNewLsb+:CodeW];
  assign rsp_expect_code = cache_rsp.ctx[CtxExpectLsb+:CodeW];
  assign rsp_change = (cache_rsp.op == MAP_UPDATE || (cache_rsp.op == MAP_COND_UPDATE
      && cache_rsp.applied)) && (cache_rsp.old_entry != decode(
      rsp_new_code
  ));

  // Count accepted and answered requests of the tracked LBA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_seq_q <= '0;
      answer_seq_q <= '0;
    end else begin
      if (arb_req_valid && cache_req_ready && cache_req.ctx[CtxMarkBit]) begin
        accept_seq_q <= accept_seq_q + 1'b1;
      end
      if (rsp_fire && rsp_watch) begin
        answer_seq_q <= answer_seq_q + 1'b1;
      end
    end
  end

  // Apply each answered request of the tracked LBA to the reference entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_set_q <= 1'b0;
      shadow_q <= '0;
    end else if (rsp_fire && rsp_watch) begin
      shadow_set_q <= 1'b1;
      if (cache_rsp.op == MAP_UPDATE || (cache_rsp.op == MAP_COND_UPDATE && cache_rsp.applied)) begin
        shadow_q <= decode(rsp_new_code);
      end else begin
        shadow_q <= cache_rsp.old_entry;
      end
    end
  end

  // Capture the chosen change from both the responses and the change port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_count_q <= '0;
      vc_count_q <= '0;
      change_seen_q <= 1'b0;
      vc_seen_q <= 1'b0;
      change_q <= '0;
      vc_q <= '0;
    end else begin
      if (rsp_fire && rsp_change) begin
        change_count_q <= change_count_q + 1'b1;
        if (change_count_q == watch_change_q) begin
          change_seen_q <= 1'b1;
          change_q <= change_of(cache_rsp.old_entry, decode(rsp_new_code));
        end
      end
      if (vc_valid && vc_ready_i) begin
        vc_count_q <= vc_count_q + 1'b1;
        if (vc_count_q == watch_change_q) begin
          vc_seen_q <= 1'b1;
          vc_q <= vc;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Reach the first answer of the tracked LBA
  always_comb begin
    if (!first_q) begin
      cover (rsp_fire && rsp_watch);
    end
  end

  always_comb begin
    if (!first_q) begin
      // The tracked LBA is answered in acceptance order
      if (rsp_fire && rsp_watch) begin
        assert (cache_rsp.ctx[CtxSeqLsb+:SeqW] == answer_seq_q);
      end

      // Each answer holds the entry left by the previous request, and the
      // first one holds the DRAM entry
      if (rsp_fire && rsp_watch && shadow_set_q) begin
        assert (cache_rsp.old_entry == shadow_q);
      end
      if (rsp_fire && rsp_watch && !shadow_set_q) begin
        assert (cache_rsp.old_entry == dram_entry_q);
      end

      // A conditional update applies exactly when the entry matches
      if (rsp_fire && rsp_watch && cache_rsp.op == MAP_COND_UPDATE) begin
        assert (cache_rsp.applied == (cache_rsp.old_entry == decode(rsp_expect_code)));
      end

      // No request is answered with an error
      if (rsp_fire) begin
        assert (!cache_rsp.error);
      end

      // The chosen valid-count change matches the chosen changing answer
      if (change_seen_q && vc_seen_q) begin
        assert (change_q == vc_q);
      end

      // A line is never read while its write is outstanding
      if (ar_fire && watch_write) begin
        assert (ar.addr[5+:LineW] != watch_line);
      end
    end
  end

endmodule
