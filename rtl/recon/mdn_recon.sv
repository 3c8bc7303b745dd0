// Reconstruction unit

`include "mdn_assert.svh"

module mdn_recon
  import mdn_pkg::*;
  import mdn_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Reconstruction requests and completions
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  recon_req_t req_i,
    output logic       cpl_valid_o,
    input  logic       cpl_ready_i,
    output rd_cpl_t    cpl_o,

    // Address reads
    output logic    rd_valid_o,
    input  logic    rd_ready_i,
    output rd_req_t rd_o,
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,

    // Quarter lending
    output logic     qtr_req_valid_o,
    input  logic     qtr_req_ready_i,
    input  quarter_t qtr_i,
    output logic     qtr_ret_valid_o,
    output quarter_t qtr_ret_o,

    // XOR of a handle into a quarter
    output logic            rx_valid_o,
    input  logic            rx_ready_i,
    output recon_xor_t      rx_o,
    input  logic            rx_done_valid_i,
    output logic            rx_done_ready_o,
    input  recon_xor_done_t rx_done_i,

    // Open stripes and failed dies
    input  slot_stripe_t               slot_stripe_i    [NumSlots],
    output logic         [        1:0] stripe_pad_o,
    input  logic         [NumDies-1:0] die_failed_mask_i,

    // Record writes not yet answered, which record reads wait behind
    input logic rec_write_busy_i,

    // DRAM read port
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output axi_req_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  axi_r_t   dram_r_i,

    // Status, events and error log
    output logic       idle_o,
    output logic       evt_recon_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam logic [AxiLenW-1:0] RecordLen = AxiLenW'(RecordBeats - 1);
  localparam int unsigned CtxMaskW = ReconInFlight;

  logic active_q;

  // Intake
  logic req_valid_q;
  recon_req_t req_q;
  logic [NumGroups-1:0] group_ge;
  logic [NumGroups-1:0] group_hit;
  logic [GroupIdxW-1:0] group_idx;
  logic [DieW-1:0] group_base;
  logic [CtxMaskW-1:0] ctx_free;
  logic [CtxMaskW-1:0] ctx_start;
  logic qtr_fire;

  // Context outputs
  logic [CtxMaskW-1:0] ctx_busy;
  recon_req_t ctx_req[ReconInFlight];
  quarter_t ctx_qtr[ReconInFlight];
  logic [PosW-1:0] ctx_self_pos[ReconInFlight];
  logic [SlotW-1:0] ctx_slot[ReconInFlight];
  logic [CtxMaskW-1:0] ctx_ar_want;
  logic [CtxMaskW-1:0] ctx_rd_want;
  logic [PosW-1:0] ctx_rd_pos[ReconInFlight];
  logic [DieW-1:0] ctx_rd_die[ReconInFlight];
  logic [CtxMaskW-1:0] ctx_rx_want;
  ctx_xor_t ctx_rx[ReconInFlight];
  logic [CtxMaskW-1:0] ctx_done;
  logic [CtxMaskW-1:0] ctx_ok;
  logic [1:0] ctx_pad[ReconInFlight];

  // Record reads
  logic ar_valid_q;
  axi_req_t ar_q;
  logic ar_load;
  logic [CtxMaskW-1:0] ar_gnt;
  logic [CtxIdxW-1:0] ar_pick;
  logic r_valid_q;
  axi_r_t r_q;
  logic r_error;
  logic [CtxMaskW-1:0] r_seen_error_q;
  logic [CtxMaskW-1:0][1:0] r_error_resp_q;
  logic axi_error_event;
  logic [1:0] axi_error_resp;

  // Member reads
  logic rd_valid_q;
  rd_req_t rd_q;
  logic rd_load;
  logic [CtxMaskW-1:0] rd_gnt;
  logic [CtxIdxW-1:0] rd_pick;
  logic rd_cpl_valid_q;
  logic [CtxIdxW-1:0] rd_cpl_ctx_q;
  logic [PosW-1:0] rd_cpl_pos_q;
  logic rd_cpl_ok_q;

  // XORs
  logic rx_valid_q;
  recon_xor_t rx_q;
  logic rx_load;
  logic [CtxMaskW-1:0] rx_gnt;
  logic [CtxIdxW-1:0] rx_pick;
  ctx_xor_t rx_pick_xor;
  logic [HandleW-1:0] rx_base;
  logic [HandleW-1:0] rx_offset;
  logic [HandleW-1:0] rx_handle;
  logic rx_done_valid_q;
  recon_xor_done_t rx_done_q;
  logic [CtxMaskW-1:0] rx_done_hit;

  // Completions and errors
  logic cpl_valid_q;
  rd_cpl_t cpl_q;
  logic cpl_load;
  logic [CtxMaskW-1:0] cpl_req;
  logic [CtxMaskW-1:0] cpl_gnt;
  logic [CtxIdxW-1:0] cpl_pick;
  logic err_space;
  logic err_valid_q;
  err_entry_t err_q;
  logic err_lost_q;
  logic uncorr_event;
  logic qtr_ret_valid_q;
  quarter_t qtr_ret_q;

  logic unused_cfg;
  logic unused_rd_cpl;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.quiesce, cfg_i.capacity, cfg_i.l2p_base,
                        cfg_i.staging_base, cfg_i.table_base, cfg_i.buffer_base, cfg_i.pad_handle,
                        cfg_i.summary_handle_base, cfg_i.gc_handle_base, cfg_i.gc_handle_count,
                        cfg_i.pad_idle, cfg_i.read_burst, cfg_i.fail_threshold,
                        cfg_i.gc_threshold, cfg_i.wl_threshold, cfg_i.gc_start, cfg_i.wl_ratio};
  assign unused_rd_cpl = ^{rd_cpl_i.src, rd_cpl_i.ctx[RdCtxW-1:CtxIdxW+PosW], rd_cpl_i.uncorr_mask,
                           rd_cpl_i.fwd_handle, rd_cpl_i.fwd_gc};

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  assign req_ready_o = active_q && !req_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (req_valid_i && req_ready_o) begin
      req_valid_q <= 1'b1;
      req_q <= req_i;
    end else if (qtr_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  // Find the group by comparing the die against the constant group bases
  assign group_ge[0] = 1'b1;

  for (genvar g = 1; g < NumGroups; g++) begin : gen_group
    localparam logic [DieW-1:0] Base = DieW'(g * GroupWidth);
    assign group_ge[g] = (req_q.addr.die >= Base);
  end

  always_comb begin
    group_idx  = '0;
    group_base = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_hit[g] = group_ge[g] && ((g == NumGroups - 1) || !group_ge[(g+1)%NumGroups]);
      group_idx = group_idx | (group_hit[g] ? GroupIdxW'(g) : '0);
      group_base = group_base | (group_hit[g] ? DieW'(g * GroupWidth) : '0);
    end
  end

  // Borrow a quarter for the held request, then start the lowest free context
  for (genvar c = 0; c < ReconInFlight; c++) begin : gen_free
    assign ctx_free[c] = !ctx_busy[c];
  end

  assign ctx_start = qtr_fire ? (ctx_free & (~ctx_free + 1'b1)) : '0;
  assign qtr_req_valid_o = req_valid_q && (ctx_free != '0);
  assign qtr_fire = qtr_req_valid_o && qtr_req_ready_i;

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < ReconInFlight; c++) begin : gen_ctx
    mdn_recon_ctx u_ctx (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (ctx_start[c]),
        .start_req_i      (req_q),
        .start_qtr_i      (qtr_i),
        .start_group_i    (group_idx),
        .start_base_i     (group_base),
        .busy_o           (ctx_busy[c]),
        .req_o            (ctx_req[c]),
        .qtr_o            (ctx_qtr[c]),
        .self_pos_o       (ctx_self_pos[c]),
        .slot_o           (ctx_slot[c]),
        .rec_ar_want_o    (ctx_ar_want[c]),
        .rec_ar_gnt_i     (ar_gnt[c]),
        .rec_beat_valid_i (r_valid_q && (r_q.id == AxiUidW'(c))),
        .rec_beat_i       (r_q.data),
        .rec_beat_error_i (r_error),
        .rec_beat_last_i  (r_q.last),
        .slot_stripe_i    (slot_stripe_i),
        .die_failed_mask_i(die_failed_mask_i),
        .stripe_pad_o     (ctx_pad[c]),
        .rd_want_o        (ctx_rd_want[c]),
        .rd_pos_o         (ctx_rd_pos[c]),
        .rd_die_o         (ctx_rd_die[c]),
        .rd_gnt_i         (rd_gnt[c]),
        .rd_cpl_valid_i   (rd_cpl_valid_q && (rd_cpl_ctx_q == CtxIdxW'(c))),
        .rd_cpl_pos_i     (rd_cpl_pos_q),
        .rd_cpl_ok_i      (rd_cpl_ok_q),
        .rx_want_o        (ctx_rx_want[c]),
        .rx_o             (ctx_rx[c]),
        .rx_gnt_i         (rx_gnt[c]),
        .rx_done_valid_i  (rx_done_hit[c]),
        .rx_done_error_i  (rx_done_q.error),
        .done_o           (ctx_done[c]),
        .ok_o             (ctx_ok[c]),
        .cpl_gnt_i        (cpl_gnt[c])
    );
  end

  always_comb begin
    stripe_pad_o = '0;
    for (int c = 0; c < ReconInFlight; c++) begin
      stripe_pad_o = stripe_pad_o | ctx_pad[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Record reads
  // ---------------------------------------------------------------------------

  assign ar_load = (!ar_valid_q || dram_ar_ready_i) && (ctx_ar_want != '0) && !rec_write_busy_i;

  mdn_rr_arb #(
      .N(ReconInFlight)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_ar_want & {CtxMaskW{ar_load}}),
      .gnt_o    (ar_gnt),
      .advance_i(ar_load)
  );

  always_comb begin
    ar_pick = '0;
    for (int c = 0; c < ReconInFlight; c++) begin
      ar_pick = ar_pick | (ar_gnt[c] ? CtxIdxW'(c) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
      ar_q.id <= AxiUidW'(ar_pick);
      ar_q.addr <= cfg_i.record_base + AxiAddrW'({ctx_req[ar_pick].addr.block, SbRecordShift'(0)});
      ar_q.len <= RecordLen;
    end else if (dram_ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign dram_ar_valid_o = ar_valid_q;
  assign dram_ar_o = ar_q;

  // Register every beat, then hand it to its context
  assign dram_r_ready_o = active_q;
  assign r_error = r_q.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_q <= '0;
      r_seen_error_q <= '0;
      r_error_resp_q <= '0;
    end else begin
      r_valid_q <= dram_r_valid_i && dram_r_ready_o;
      if (dram_r_valid_i && dram_r_ready_o) begin
        r_q <= dram_r_i;
      end
      if (r_valid_q) begin
        for (int c = 0; c < ReconInFlight; c++) begin
          if (r_q.id == AxiUidW'(c)) begin
            r_seen_error_q[c] <= !r_q.last && (r_seen_error_q[c] || r_error);
            if (r_error && !r_seen_error_q[c]) begin
              r_error_resp_q[c] <= r_q.resp;
            end
          end
        end
      end
    end
  end

  // Log one AXI error per failed burst, with the response of its first failing beat
  always_comb begin
    axi_error_event = 1'b0;
    axi_error_resp  = r_q.resp;
    for (int c = 0; c < ReconInFlight; c++) begin
      if (r_valid_q && r_q.last && (r_q.id == AxiUidW'(c)) && (r_seen_error_q[c] || r_error)) begin
        axi_error_event = 1'b1;
        if (r_seen_error_q[c]) begin
          axi_error_resp = r_error_resp_q[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Member reads
  // ---------------------------------------------------------------------------

  assign rd_load = (!rd_valid_q || rd_ready_i) && (ctx_rd_want != '0);

  mdn_rr_arb #(
      .N(ReconInFlight)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_rd_want & {CtxMaskW{rd_load}}),
      .gnt_o    (rd_gnt),
      .advance_i(rd_load)
  );

  always_comb begin
    rd_pick = '0;
    for (int c = 0; c < ReconInFlight; c++) begin
      rd_pick = rd_pick | (rd_gnt[c] ? CtxIdxW'(c) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_q <= '0;
    end else if (rd_load) begin
      rd_valid_q <= 1'b1;
      rd_q.src <= RSRC_RECON;
      rd_q.ctx <= RdCtxW'({rd_pick, ctx_rd_pos[rd_pick]});
      rd_q.addr.die <= ctx_rd_die[rd_pick];
      rd_q.addr.block <= ctx_req[rd_pick].addr.block;
      rd_q.addr.page <= ctx_req[rd_pick].addr.page;
      rd_q.sector_mask <= SectorsPerPage'(1) << ctx_req[rd_pick].addr.sector;
      rd_q.handle <= {SectorsPerPage{cfg_i.recon_handle_base +
                                     HandleW'({rd_pick, ctx_rd_pos[rd_pick]})}};
    end else if (rd_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_o = rd_q;

  // Register each completion, then hand it to its context
  assign rd_cpl_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cpl_valid_q <= 1'b0;
      rd_cpl_ctx_q <= '0;
      rd_cpl_pos_q <= '0;
      rd_cpl_ok_q <= 1'b0;
    end else begin
      rd_cpl_valid_q <= rd_cpl_valid_i && rd_cpl_ready_o;
      if (rd_cpl_valid_i && rd_cpl_ready_o) begin
        rd_cpl_ctx_q <= rd_cpl_i.ctx[PosW+:CtxIdxW];
        rd_cpl_pos_q <= rd_cpl_i.ctx[PosW-1:0];
        rd_cpl_ok_q  <= (rd_cpl_i.status == RD_OK);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // XORs
  // ---------------------------------------------------------------------------

  assign rx_load = (!rx_valid_q || rx_ready_i) && (ctx_rx_want != '0);

  mdn_rr_arb #(
      .N(ReconInFlight)
  ) u_rx_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ctx_rx_want & {CtxMaskW{rx_load}}),
      .gnt_o    (rx_gnt),
      .advance_i(rx_load)
  );

  always_comb begin
    rx_pick = '0;
    for (int c = 0; c < ReconInFlight; c++) begin
      rx_pick = rx_pick | (rx_gnt[c] ? CtxIdxW'(c) : '0);
    end
  end

  // Source handle: the slot's parity handle, a member handle or the scratch handle
  assign rx_pick_xor = ctx_rx[rx_pick];

  always_comb begin
    if (rx_pick_xor.slot_source) begin
      rx_base   = cfg_i.parity_handle_base;
      rx_offset = HandleW'({ctx_slot[rx_pick], ctx_req[rx_pick].addr.sector});
    end else begin
      rx_base = cfg_i.recon_handle_base;
      rx_offset = HandleW'({
        rx_pick, rx_pick_xor.scratch ? ctx_self_pos[rx_pick] : rx_pick_xor.pos
      });
    end
  end

  assign rx_handle = rx_base + rx_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_q <= '0;
    end else if (rx_load) begin
      rx_valid_q <= 1'b1;
      rx_q.qtr <= ctx_qtr[rx_pick];
      rx_q.handle <= rx_handle;
      rx_q.first <= rx_pick_xor.first;
      rx_q.last <= rx_pick_xor.last;
      rx_q.dest_handle <= rx_pick_xor.scratch ? rx_handle : ctx_req[rx_pick].handle;
    end else if (rx_ready_i) begin
      rx_valid_q <= 1'b0;
    end
  end

  assign rx_valid_o = rx_valid_q;
  assign rx_o = rx_q;

  // Route each done to the context that holds its quarter
  assign rx_done_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_done_valid_q <= 1'b0;
      rx_done_q <= '0;
    end else begin
      rx_done_valid_q <= rx_done_valid_i && rx_done_ready_o;
      if (rx_done_valid_i && rx_done_ready_o) begin
        rx_done_q <= rx_done_i;
      end
    end
  end

  for (genvar c = 0; c < ReconInFlight; c++) begin : gen_done
    assign rx_done_hit[c] = rx_done_valid_q && ctx_busy[c] && (ctx_qtr[c] == rx_done_q.qtr);
  end

  // ---------------------------------------------------------------------------
  // Completions, quarter returns and errors
  // ---------------------------------------------------------------------------

  // An uncorrectable result needs room for its log entry, and an AXI error goes first
  assign err_space = (!err_valid_q || err_ready_i) && !axi_error_event;
  assign cpl_req   = ctx_done & (ctx_ok | {CtxMaskW{err_space}});
  assign cpl_load  = (!cpl_valid_q || cpl_ready_i) && (cpl_req != '0);

  mdn_rr_arb #(
      .N(ReconInFlight)
  ) u_cpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cpl_req & {CtxMaskW{cpl_load}}),
      .gnt_o    (cpl_gnt),
      .advance_i(cpl_load)
  );

  always_comb begin
    cpl_pick = '0;
    for (int c = 0; c < ReconInFlight; c++) begin
      cpl_pick = cpl_pick | (cpl_gnt[c] ? CtxIdxW'(c) : '0);
    end
  end

  assign uncorr_event = cpl_load && !ctx_ok[cpl_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
      qtr_ret_valid_q <= 1'b0;
      qtr_ret_q <= '0;
    end else begin
      qtr_ret_valid_q <= cpl_load;
      if (cpl_load) begin
        cpl_valid_q <= 1'b1;
        cpl_q.src <= ctx_req[cpl_pick].src;
        cpl_q.ctx <= ctx_req[cpl_pick].ctx;
        cpl_q.status <= ctx_ok[cpl_pick] ? RD_OK : RD_UNCORR;
        cpl_q.uncorr_mask <= SectorsPerPage'(1) << ctx_req[cpl_pick].addr.sector;
        cpl_q.fwd_handle <= '0;
        cpl_q.fwd_gc <= 1'b0;
        qtr_ret_q <= ctx_qtr[cpl_pick];
      end else if (cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;
  assign qtr_ret_valid_o = qtr_ret_valid_q;
  assign qtr_ret_o = qtr_ret_q;
  assign evt_recon_o = qtr_ret_valid_q;

  // Keep one entry, and flag in bit 30 of the next one an AXI error dropped behind a busy log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_lost_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (axi_error_event) begin
        if (!err_valid_q || err_ready_i) begin
          err_valid_q <= 1'b1;
          err_q.src   <= ERR_SRC_RECON;
          err_q.code  <= ERR_AXI;
          err_q.info  <= {1'b0, err_lost_q, 22'd0, r_q.id, 2'b00, axi_error_resp};
          err_lost_q  <= 1'b0;
        end else begin
          err_lost_q <= 1'b1;
        end
      end else if (uncorr_event) begin
        err_valid_q <= 1'b1;
        err_q.src <= ERR_SRC_RECON;
        err_q.code <= ERR_UNCORR;
        err_q.info <= {
          1'b0,
          err_lost_q,
          ctx_req[cpl_pick].addr.die,
          ctx_req[cpl_pick].addr.block,
          ctx_req[cpl_pick].addr.page
        };
        err_lost_q <= 1'b0;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = !req_valid_q && (ctx_busy == '0) && !ar_valid_q && !rd_valid_q &&
                  !rx_valid_q && !cpl_valid_q && !err_valid_q && !qtr_ret_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_recon_ctx_fits, CtxIdxW + PosW <= RdCtxW)
  `MDN_ASSERT_INIT(mdn_recon_ids_fit, ReconInFlight <= (1 << AxiUidW))

  `MDN_ASSERT_HANDSHAKE(mdn_recon_cpl, cpl_valid_o, cpl_ready_i, cpl_o)
  `MDN_ASSERT_HANDSHAKE(mdn_recon_rd, rd_valid_o, rd_ready_i, rd_o)
  `MDN_ASSERT_HANDSHAKE(mdn_recon_qtr_req, qtr_req_valid_o, qtr_req_ready_i, req_q)
  `MDN_ASSERT_HANDSHAKE(mdn_recon_rx, rx_valid_o, rx_ready_i, rx_o)
  `MDN_ASSERT_HANDSHAKE(mdn_recon_dram_ar, dram_ar_valid_o, dram_ar_ready_i, dram_ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_recon_err, err_valid_o, err_ready_i, err_o)

  `MDN_ASSERT(mdn_recon_req_die, req_valid_i |-> (32'(req_i.addr.die) < NumDies))
  `MDN_ASSERT(mdn_recon_group_onehot, req_valid_q |-> $onehot(group_hit))
  `MDN_ASSERT(mdn_recon_r_id, dram_r_valid_i |-> (32'(dram_r_i.id) < ReconInFlight))
  `MDN_ASSERT(mdn_recon_r_owner, r_valid_q |-> ctx_busy[r_q.id[CtxIdxW-1:0]])
  `MDN_ASSERT(mdn_recon_rd_cpl_src, rd_cpl_valid_i |-> (rd_cpl_i.src == RSRC_RECON))
  `MDN_ASSERT(mdn_recon_rd_cpl_owner, rd_cpl_valid_q |-> ctx_busy[rd_cpl_ctx_q])
  `MDN_ASSERT(mdn_recon_rx_done_owner, rx_done_valid_q |-> $onehot(rx_done_hit))
  `MDN_ASSERT_KNOWN(mdn_recon_req_ready_known, req_ready_o)
  `MDN_ASSERT_KNOWN(mdn_recon_cpl_valid_known, cpl_valid_o)
  `MDN_ASSERT_KNOWN(mdn_recon_rd_valid_known, rd_valid_o)
  `MDN_ASSERT_KNOWN(mdn_recon_rx_valid_known, rx_valid_o)
  `MDN_ASSERT_KNOWN(mdn_recon_qtr_req_known, qtr_req_valid_o)
  `MDN_ASSERT_KNOWN(mdn_recon_pad_known, stripe_pad_o)

  // Quarters held by busy contexts are distinct
  for (genvar a = 0; a < ReconInFlight; a++) begin : gen_qtr_a
    for (genvar b = a + 1; b < ReconInFlight; b++) begin : gen_qtr_b
      `MDN_ASSERT(mdn_recon_qtr_distinct,
                  (ctx_busy[a] && ctx_busy[b]) |-> (ctx_qtr[a] != ctx_qtr[b]))
    end
  end

endmodule
