// Relocation engine

`include "mdn_assert.svh"

module mdn_gc_reloc
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Data pages and job slots from the fetch stage
    input  logic                       page_valid_i,
    output logic                       page_ready_o,
    input  gc_page_t                   page_i,
    output logic                       job_room_o,
    output logic         [JobIdxW-1:0] job_slot_o,
    input  logic                       job_open_valid_i,
    input  gc_job_open_t               job_open_i,

    // Lookups
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Source reads and their reconstruction
    output logic    rd_valid_o,
    input  logic    rd_ready_i,
    output rd_req_t rd_o,
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,
    input  logic    recon_cpl_valid_i,
    output logic    recon_cpl_ready_o,
    input  rd_cpl_t recon_cpl_i,

    // Handle pool
    input  logic                  pop_valid_i,
    output logic                  pop_ready_o,
    input  logic [HandleIdxW-1:0] pop_i,
    output logic                  free_valid_o,
    input  logic                  free_ready_i,
    output logic [HandleIdxW-1:0] free_o,

    // GC stream of the allocator
    output logic                      gc_unit_valid_o,
    input  logic                      gc_unit_ready_i,
    output gc_unit_t                  gc_unit_o,
    output logic                      gc_pad_req_o,
    input  logic     [GcUnitSeqW-1:0] gc_committed_i,
    input  logic                      gc_pages_out_i,

    // Fetch waits for the engine to drain before an L2P walk
    input logic drain_wait_i,

    // Finished jobs
    output logic        victim_valid_o,
    input  logic        victim_ready_i,
    output gc_victim_t  victim_o,
    output logic        job_done_valid_o,
    input  logic        job_done_ready_i,
    output reloc_done_t job_done_o,

    output logic    err_valid_o,
    output gc_err_t err_o,
    input  logic    err_room_i,
    output logic    evt_reloc_o,
    output logic    drained_o,
    output logic    idle_o
);

  localparam int unsigned NumCtx = GcPagesInFlight;
  localparam int unsigned UncommittedMax = 512;
  localparam int unsigned PadDelayW = 5;
  localparam int unsigned OutCountW = CtxIdxW + 3;
  localparam int unsigned NumLbaSlots = NumCtx * SectorsPerPage;
  localparam int unsigned SlotIdxW = $clog2(NumLbaSlots);
  localparam int unsigned NumLbaBanks = 2;
  localparam int unsigned LbaBankWords = NumLbaSlots / NumLbaBanks;
  localparam int unsigned LbaBankIdxW = $clog2(LbaBankWords);

  // Page waiting for its lookups
  typedef struct packed {
    logic [CtxIdxW-1:0]        idx;
    logic [SectorsPerPage-1:0] mapped;
    lba_quad_t                 lba;
  } lookup_page_t;

  // Context arrays
  logic [HandleIdxW-1:0] ctx_handle_q[SectorsPerPage][NumCtx];
  logic [DieIdxW-1:0] ctx_die_q[NumCtx];
  logic [PageW-1:0] ctx_row_q[NumCtx];
  logic [JobIdxW-1:0] ctx_job_q[NumCtx];
  logic [2:0] ctx_pend_q[NumCtx];
  logic [SectorsPerPage-1:0] ctx_valid_q[NumCtx];
  logic [SectorsPerPage-1:0] ctx_wait_q[NumCtx];
  logic [SectorsPerPage-1:0] ctx_lost_q[NumCtx];
  logic [SectorsPerPage-1:0] ctx_done_q[NumCtx];
  logic ctx_queued_q[NumCtx];

  // Job ring
  logic job_used_q[NumJobs];
  reloc_kind_e job_kind_q[NumJobs];
  logic [BlockW-1:0] job_sb_q[NumJobs];
  logic [NumDies-1:0] job_mask_q[NumJobs];
  logic job_streamed_q[NumJobs];
  logic [JobPagesW-1:0] job_pages_q[NumJobs];
  logic job_lost_q[NumJobs];
  logic [JobIdxW-1:0] job_head_q;
  logic [JobIdxW-1:0] job_tail_q;
  logic job_end_known_q[NumJobs];
  logic job_committed_q[NumJobs];
  logic job_sent_q[NumJobs];
  logic [GcUnitSeqW-1:0] job_end_seq_q[NumJobs];
  logic victim_valid_q;
  logic [JobIdxW-1:0] victim_idx_q;

  // Context free list fill
  logic [CtxIdxW:0] ctx_fill_q;
  logic ctx_filling;
  logic ctx_push_ready;
  logic [NumJobs-1:0] job_reached;
  logic victim_found;
  logic [JobIdxW-1:0] victim_found_idx;
  logic head_retire;
  logic free_push_valid;
  logic [CtxIdxW-1:0] free_push_idx;
  logic ctx_avail;
  logic [CtxIdxW-1:0] ctx_new;
  logic ctx_take;
  logic [$clog2(NumCtx+1)-1:0] ctx_free_count;

  // Lookup issue
  logic page_take;
  logic lk_push_ready;
  lookup_page_t lk_push;
  logic lk_valid;
  lookup_page_t lk_head;
  logic lk_pop;
  logic [SectorsPerPage-1:0] lk_sent_q;
  logic [SectorsPerPage-1:0] lk_left;
  logic [1:0] lk_sector;
  logic lk_issue;
  logic lk_last;
  logic [OutCountW-1:0] lk_out_q;

  // LBA slots
  logic [SlotIdxW-1:0] slot_new;
  logic stale_release;
  logic [SlotIdxW-1:0] hv_slot;
  logic [LbaW-1:0] bank_lba[NumLbaBanks];
  logic [LbaW-1:0] unit_lba;

  // Lookup answers
  logic r1_valid_q;
  logic [CtxIdxW-1:0] r1_idx_q;
  logic [1:0] r1_sector_q;
  l2p_entry_t r1_entry_q;
  l2p_entry_t r1_expect_q;
  logic r1_error_q;
  logic r1_hit;
  logic [SectorsPerPage-1:0] r1_valid_next;
  logic rq_push;

  // Read issue
  logic rq_valid;
  logic [CtxIdxW-1:0] rq_idx;
  logic rq_pop;
  logic ri_busy_q;
  logic [CtxIdxW-1:0] ri_idx_q;
  logic [SectorsPerPage-1:0] ri_need_q;
  logic [1:0] ri_sector;
  logic ri_pop;
  logic rd_valid_q;
  rd_req_t rd_q;
  logic [OutCountW-1:0] rd_out_q;
  logic ri_empty;

  // Read results
  logic cpl_take;
  logic recon_take;
  logic [CtxIdxW-1:0] cpl_idx;
  logic [CtxIdxW-1:0] recon_idx;
  logic [SectorsPerPage-1:0] cpl_wait;
  logic [SectorsPerPage-1:0] recon_wait;
  logic hq_push;
  logic [CtxIdxW-1:0] hq_push_idx;

  // Hand-over
  logic hq_valid;
  logic [CtxIdxW-1:0] hq_idx;
  logic hq_pop;
  logic hv_busy_q;
  logic [CtxIdxW-1:0] hv_idx_q;
  logic [SectorsPerPage-1:0] hv_mask_q;
  logic [1:0] hv_sector;
  logic hv_lost;
  logic hv_load;
  logic hv_ctx_last;
  logic hv_empty_free;
  logic gu_valid_q;
  gc_unit_t gu_q;
  logic [SlotIdxW-1:0] gu_slot_q;
  logic gu_last_q;
  logic [JobIdxW-1:0] gu_job_q;
  logic gu_take;
  logic [GcUnitSeqW-1:0] hand_count_q;
  logic commit_room_q;
  logic [GcUnitSeqW-1:0] uncommitted;
  logic lost_free_valid_q;
  logic [HandleIdxW-1:0] lost_free_q;
  logic err_valid_q;

  // Pad request
  logic stall;
  logic in_flight;
  logic moving;
  logic job_end;
  logic handle_wait;
  logic recon_busy;
  logic recon_busy_q;
  logic [JobIdxW-1:0] last_job_q;
  logic [PadDelayW-1:0] stall_count_q;
  logic pad_req_q;

  logic unused_read_ready;
  logic unused_handover_ready;
  logic [1:0] unused_lookup_count;
  logic [$clog2(NumCtx+1)-1:0] unused_read_count;
  logic [$clog2(NumCtx+1)-1:0] unused_handover_count;
  logic unused_in;

  function automatic logic [1:0] low_sector(input logic [SectorsPerPage-1:0] mask);
    low_sector = 2'd0;
    for (int sector = SectorsPerPage - 1; sector >= 0; sector--) begin
      if (mask[sector]) begin
        low_sector = 2'(sector);
      end
    end
  endfunction

  function automatic logic [2:0] mask_count(input logic [SectorsPerPage-1:0] mask);
    mask_count = 3'(mask[0]) + 3'(mask[1]) + 3'(mask[2]) + 3'(mask[3]);
  endfunction

  // ---------------------------------------------------------------------------
  // Context free list and page intake
  // ---------------------------------------------------------------------------

  assign ctx_filling = (ctx_fill_q < (CtxIdxW + 1)'(NumCtx));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_fill_q <= '0;
    end else if (ctx_filling && ctx_push_ready && !free_push_valid) begin
      ctx_fill_q <= ctx_fill_q + 1'b1;
    end
  end

  mdn_fifo #(
      .Width        (CtxIdxW),
      .Depth        (NumCtx),
      .CheckPushHold(1'b0)
  ) u_ctx_free (
      .clk_i,
      .rst_ni,
      .push_valid_i(free_push_valid || ctx_filling),
      .push_ready_o(ctx_push_ready),
      .push_data_i (free_push_valid ? free_push_idx : CtxIdxW'(ctx_fill_q)),
      .pop_valid_o (ctx_avail),
      .pop_ready_i (ctx_take),
      .pop_data_o  (ctx_new),
      .count_o     (ctx_free_count)
  );

  // Take a page when a context is free and the lookup queue has room
  assign page_take = ctx_avail && !ctx_filling && lk_push_ready;
  assign page_ready_o = page_i.marker || page_take;
  assign ctx_take = page_valid_i && !page_i.marker && page_take;

  always_comb begin
    lk_push.idx = ctx_new;
    lk_push.lba = page_i.lba;
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      lk_push.mapped[sector] = (page_i.lba[sector] != L2pUnmapped);
    end
  end

  mdn_fifo #(
      .Width($bits(lookup_page_t)),
      .Depth(2)
  ) u_lookup_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(ctx_take),
      .push_ready_o(lk_push_ready),
      .push_data_i (lk_push),
      .pop_valid_o (lk_valid),
      .pop_ready_i (lk_pop),
      .pop_data_o  (lk_head),
      .count_o     (unused_lookup_count)
  );

  always_ff @(posedge clk_i) begin
    if (ctx_take) begin
      ctx_die_q[ctx_new] <= page_i.die;
      ctx_row_q[ctx_new] <= page_i.row;
      ctx_job_q[ctx_new] <= page_i.job;
    end
    if (ri_pop) begin
      ctx_handle_q[ri_sector][ri_idx_q] <= pop_i;
    end
  end

  // ---------------------------------------------------------------------------
  // LBA slots
  // ---------------------------------------------------------------------------

  // Each sector of a context has its own slot, which holds its LBA from the lookup until the
  // unit is loaded for hand-over. The LBA read for hand-over stays at the bank output while the
  // unit waits for the allocator, so the context may be taken again meanwhile.
  assign slot_new = {lk_head.idx, lk_sector};

  // Keep one bank in flops and the other in a register file, to stay inside both the flop
  // array limit and the SRAM budget
  for (genvar bank = 0; bank < NumLbaBanks; bank++) begin : gen_lba_bank
    mdn_ram_2p #(
        .Words      (LbaBankWords),
        .Width      (LbaW),
        .FlopBitsMax((bank == 0) ? LbaBankWords * LbaW : 0)
    ) u_lba (
        .clk_i,
        .wr_en_i  (lk_issue && (slot_new[SlotIdxW-1] == 1'(bank))),
        .wr_addr_i(slot_new[LbaBankIdxW-1:0]),
        .wr_data_i(lk_head.lba[lk_sector]),
        .wr_mask_i('1),
        .rd_en_i  (hv_load),
        .rd_addr_i(hv_slot[LbaBankIdxW-1:0]),
        .rd_data_o(bank_lba[bank])
    );
  end

  assign unit_lba = bank_lba[gu_slot_q[SlotIdxW-1]];

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  assign lk_left = lk_head.mapped & ~lk_sent_q;
  assign lk_sector = low_sector(lk_left);
  assign lk_last = (lk_left & ~(SectorsPerPage'(1) << lk_sector)) == '0;
  assign lk_issue = map_req_valid_o && map_req_ready_i;
  assign lk_pop = lk_issue && lk_last;
  assign map_req_valid_o = lk_valid;
  assign map_req_o = '{
          op: MAP_LOOKUP,
          src: MSRC_GC,
          ctx: MapCtxW'({lk_head.idx, lk_sector}),
          lba: lk_head.lba[lk_sector],
          new_entry: '0,
          expect_entry: '0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_sent_q <= '0;
    end else if (lk_pop) begin
      lk_sent_q <= '0;
    end else if (lk_issue) begin
      lk_sent_q[lk_sector] <= 1'b1;
    end
  end

  // Register the answer beside the address it must still hold
  assign map_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= map_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_rsp_valid_i) begin
      logic [CtxIdxW-1:0] idx;
      idx = map_rsp_i.ctx[SectorW+:CtxIdxW];
      r1_idx_q <= idx;
      r1_sector_q <= map_rsp_i.ctx[SectorW-1:0];
      r1_entry_q <= map_rsp_i.old_entry;
      r1_error_q <= map_rsp_i.error;
      r1_expect_q <= '{
          die: DieW'(ctx_die_q[idx]),
          block: job_sb_q[ctx_job_q[idx]],
          page: ctx_row_q[idx],
          sector: map_rsp_i.ctx[SectorW-1:0]
      };
    end
  end

  assign r1_hit = !r1_error_q && (r1_entry_q == r1_expect_q);
  assign r1_valid_next = ctx_valid_q[r1_idx_q] | (SectorsPerPage'(r1_hit) << r1_sector_q);
  assign rq_push = r1_valid_q && (ctx_pend_q[r1_idx_q] == 3'd1);

  // Drop a stale sector
  assign stale_release = r1_valid_q && !r1_hit;

  mdn_fifo #(
      .Width(CtxIdxW),
      .Depth(NumCtx)
  ) u_read_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(rq_push),
      .push_ready_o(unused_read_ready),
      .push_data_i (r1_idx_q),
      .pop_valid_o (rq_valid),
      .pop_ready_i (rq_pop),
      .pop_data_o  (rq_idx),
      .count_o     (unused_read_count)
  );

  // ---------------------------------------------------------------------------
  // Source reads
  // ---------------------------------------------------------------------------

  assign rq_pop = rq_valid && !ri_busy_q && !rd_valid_q;
  assign ri_sector = low_sector(ri_need_q);
  assign ri_pop = ri_busy_q && (ri_need_q != '0) && pop_valid_i;
  assign pop_ready_o = ri_busy_q && (ri_need_q != '0);
  assign ri_empty = ri_busy_q && (ctx_valid_q[ri_idx_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ri_busy_q  <= 1'b0;
      ri_idx_q   <= '0;
      ri_need_q  <= '0;
      rd_valid_q <= 1'b0;
      rd_q       <= '0;
    end else begin
      if (rq_pop) begin
        ri_busy_q <= 1'b1;
        ri_idx_q  <= rq_idx;
        ri_need_q <= ctx_valid_q[rq_idx];
      end else if (ri_empty) begin
        if (!cpl_take && !recon_take) begin
          ri_busy_q <= 1'b0;
        end
      end else if (ri_busy_q && (ri_need_q == '0)) begin
        ri_busy_q <= 1'b0;
        rd_valid_q <= 1'b1;
        rd_q.src <= RSRC_GC;
        rd_q.ctx <= RdCtxW'(ri_idx_q);
        rd_q.addr <= '{
            die: DieW'(ctx_die_q[ri_idx_q]),
            block: job_sb_q[ctx_job_q[ri_idx_q]],
            page: ctx_row_q[ri_idx_q]
        };
        rd_q.sector_mask <= ctx_valid_q[ri_idx_q];
      end
      if (ri_pop) begin
        ri_need_q[ri_sector]   <= 1'b0;
        rd_q.handle[ri_sector] <= cfg_i.gc_handle_base + HandleW'(pop_i);
      end
      if (rd_valid_q && rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_o = rd_q;

  // Take one result a cycle; reconstruction results first
  assign recon_cpl_ready_o = 1'b1;
  assign recon_take = recon_cpl_valid_i;
  assign rd_cpl_ready_o = !recon_cpl_valid_i;
  assign cpl_take = rd_cpl_valid_i && rd_cpl_ready_o;
  assign cpl_idx = rd_cpl_i.ctx[CtxIdxW-1:0];
  assign recon_idx = recon_cpl_i.ctx[CtxIdxW-1:0];
  assign cpl_wait = (rd_cpl_i.status == RD_UNCORR) ? (rd_cpl_i.uncorr_mask & ctx_valid_q[cpl_idx]) :
      '0;
  assign recon_wait = ctx_wait_q[recon_idx] & ~recon_cpl_i.uncorr_mask;

  // Queue a context for hand-over whenever sectors of it become ready, so that the sectors read
  // ok leave while the others wait for reconstruction. A context is queued at most once, and one
  // that leaves the queue in this cycle may be queued again.
  always_comb begin
    logic ready_new;
    ready_new   = 1'b0;
    hq_push_idx = ri_idx_q;
    if (recon_take) begin
      ready_new   = 1'b1;
      hq_push_idx = recon_idx;
    end else if (cpl_take) begin
      ready_new   = ((ctx_valid_q[cpl_idx] & ~cpl_wait) != '0);
      hq_push_idx = cpl_idx;
    end else if (ri_empty) begin
      ready_new = 1'b1;
    end
    hq_push = ready_new && (!ctx_queued_q[hq_push_idx] || (hq_pop && (hq_idx == hq_push_idx)));
  end

  mdn_fifo #(
      .Width(CtxIdxW),
      .Depth(NumCtx)
  ) u_handover_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(hq_push),
      .push_ready_o(unused_handover_ready),
      .push_data_i (hq_push_idx),
      .pop_valid_o (hq_valid),
      .pop_ready_i (hq_pop),
      .pop_data_o  (hq_idx),
      .count_o     (unused_handover_count)
  );

  // Context control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumCtx; idx++) begin
        ctx_pend_q[idx]   <= '0;
        ctx_valid_q[idx]  <= '0;
        ctx_wait_q[idx]   <= '0;
        ctx_lost_q[idx]   <= '0;
        ctx_done_q[idx]   <= '0;
        ctx_queued_q[idx] <= 1'b0;
      end
    end else begin
      if (ctx_take) begin
        ctx_pend_q[ctx_new]  <= mask_count(lk_push.mapped);
        ctx_valid_q[ctx_new] <= '0;
        ctx_wait_q[ctx_new]  <= '0;
        ctx_lost_q[ctx_new]  <= '0;
        ctx_done_q[ctx_new]  <= '0;
      end
      if (hq_pop) begin
        ctx_queued_q[hq_idx] <= 1'b0;
      end
      if (hq_push) begin
        ctx_queued_q[hq_push_idx] <= 1'b1;
      end
      if (hv_load) begin
        ctx_done_q[hv_idx_q][hv_sector] <= 1'b1;
      end
      if (r1_valid_q) begin
        ctx_pend_q[r1_idx_q]  <= ctx_pend_q[r1_idx_q] - 1'b1;
        ctx_valid_q[r1_idx_q] <= r1_valid_next;
      end
      if (cpl_take) begin
        ctx_wait_q[cpl_idx] <= cpl_wait;
      end
      if (recon_take) begin
        ctx_wait_q[recon_idx] <= recon_wait;
        if (recon_cpl_i.status != RD_OK) begin
          ctx_lost_q[recon_idx] <= ctx_lost_q[recon_idx] | recon_cpl_i.uncorr_mask;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-over to the GC stream
  // ---------------------------------------------------------------------------

  assign hq_pop = hq_valid && !hv_busy_q;
  assign hv_sector = low_sector(hv_mask_q);
  assign hv_slot = {hv_idx_q, hv_sector};
  assign hv_lost = ctx_lost_q[hv_idx_q][hv_sector];
  // A lost unit waits for room in the error hold slot, so that its error 10 is never dropped
  assign hv_load = hv_busy_q && (hv_mask_q != '0) && (!gu_valid_q || gu_take) && commit_room_q &&
      !lost_free_valid_q && !err_valid_q && (!hv_lost || err_room_i);
  assign hv_ctx_last = ((ctx_done_q[hv_idx_q] | (SectorsPerPage'(1) << hv_sector)) ==
                        ctx_valid_q[hv_idx_q]);
  assign hv_empty_free = hv_busy_q && (hv_mask_q == '0);
  assign gu_take = gu_valid_q && gc_unit_ready_i;
  assign free_push_valid = hv_empty_free || (hv_load && hv_ctx_last);
  assign free_push_idx = hv_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hv_busy_q <= 1'b0;
      hv_idx_q <= '0;
      hv_mask_q <= '0;
      gu_valid_q <= 1'b0;
      gu_q <= '0;
      gu_slot_q <= '0;
      gu_last_q <= 1'b0;
      gu_job_q <= '0;
      hand_count_q <= '0;
      lost_free_valid_q <= 1'b0;
      lost_free_q <= '0;
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= 1'b0;
      if (hq_pop) begin
        hv_busy_q <= 1'b1;
        hv_idx_q  <= hq_idx;
        hv_mask_q <= ctx_valid_q[hq_idx] & ~ctx_wait_q[hq_idx] & ~ctx_done_q[hq_idx];
      end else if (hv_empty_free) begin
        hv_busy_q <= 1'b0;
      end
      if (gu_take) begin
        gu_valid_q   <= 1'b0;
        hand_count_q <= hand_count_q + 1'b1;
      end
      if (hv_load) begin
        hv_mask_q[hv_sector] <= 1'b0;
        gu_valid_q <= 1'b1;
        gu_slot_q <= hv_slot;
        gu_last_q <= hv_ctx_last;
        gu_job_q <= ctx_job_q[hv_idx_q];
        gu_q <= '{
            lba: '0,
            handle:
            hv_lost
            ?
            cfg_i.pad_handle
            :
            cfg_i.gc_handle_base
            +
            HandleW
            '(
            ctx_handle_q[hv_sector][hv_idx_q]
            ),
            source: '{
                die: DieW'(ctx_die_q[hv_idx_q]),
                block: job_sb_q[ctx_job_q[hv_idx_q]],
                page: ctx_row_q[hv_idx_q],
                sector: hv_sector
            },
            lost: hv_lost
        };
        if (hv_lost) begin
          lost_free_valid_q <= 1'b1;
          lost_free_q <= ctx_handle_q[hv_sector][hv_idx_q];
          err_valid_q <= 1'b1;
        end
        if ((hv_mask_q & ~(SectorsPerPage'(1) << hv_sector)) == '0) begin
          hv_busy_q <= 1'b0;
        end
      end
      if (lost_free_valid_q && free_ready_i) begin
        lost_free_valid_q <= 1'b0;
      end
    end
  end

  // Take the LBA from the slot, read in the cycle the unit was loaded
  always_comb begin
    gc_unit_o = gu_q;
    gc_unit_o.lba = unit_lba;
  end

  assign gc_unit_valid_o = gu_valid_q;
  assign free_valid_o = lost_free_valid_q;
  assign free_o = lost_free_q;
  assign err_valid_o = err_valid_q;
  assign err_o = '{code: ERR_LOST, info: unit_lba};
  assign evt_reloc_o = gu_take;

  // ---------------------------------------------------------------------------
  // Units handed over and not yet committed
  // ---------------------------------------------------------------------------

  // Bound the units waiting for their stripes to commit, so that the modular compares of the
  // commit count stay valid. The compare is registered and leaves two units of margin, because
  // one unit may be handed over in the cycle after it.
  assign uncommitted = hand_count_q - gc_committed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_room_q <= 1'b0;
    end else begin
      commit_room_q <= (uncommitted < GcUnitSeqW'(UncommittedMax - 2));
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  assign job_room_o = !job_used_q[job_tail_q] && !ctx_filling;
  assign job_slot_o = job_tail_q;

  // A victim leaves for the erase stage as soon as its own units have committed, also past an
  // older job. A rebuild job at the head can wait for a GC superblock that only the erase of a
  // victim behind it frees. Rebuild jobs still end in order.
  always_comb begin
    victim_found = 1'b0;
    victim_found_idx = job_head_q;
    for (int unsigned age = NumJobs; age > 0; age--) begin
      logic [JobIdxW-1:0] idx;
      idx = job_head_q + JobIdxW'(age - 1);
      if (job_used_q[idx] && (job_kind_q[idx] == JOB_VICTIM) && job_committed_q[idx] &&
          !job_sent_q[idx]) begin
        victim_found = 1'b1;
        victim_found_idx = idx;
      end
    end
  end

  assign head_retire = (job_used_q[job_head_q] && (job_kind_q[job_head_q] == JOB_VICTIM) &&
                        job_sent_q[job_head_q]) || (job_done_valid_o && job_done_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_head_q <= '0;
      job_tail_q <= '0;
      victim_valid_q <= 1'b0;
      victim_idx_q <= '0;
      for (int unsigned job = 0; job < NumJobs; job++) begin
        job_used_q[job] <= 1'b0;
        job_kind_q[job] <= JOB_VICTIM;
        job_sb_q[job] <= '0;
        job_mask_q[job] <= '0;
        job_streamed_q[job] <= 1'b0;
        job_pages_q[job] <= '0;
        job_lost_q[job] <= 1'b0;
        job_end_known_q[job] <= 1'b0;
        job_committed_q[job] <= 1'b0;
        job_sent_q[job] <= 1'b0;
        job_end_seq_q[job] <= '0;
      end
    end else begin
      if (job_open_valid_i) begin
        job_used_q[job_tail_q] <= 1'b1;
        job_kind_q[job_tail_q] <= job_open_i.kind;
        job_sb_q[job_tail_q] <= job_open_i.sb;
        job_mask_q[job_tail_q] <= job_open_i.erase_mask;
        job_streamed_q[job_tail_q] <= 1'b0;
        job_lost_q[job_tail_q] <= 1'b0;
        job_end_known_q[job_tail_q] <= 1'b0;
        job_committed_q[job_tail_q] <= 1'b0;
        job_sent_q[job_tail_q] <= 1'b0;
        job_tail_q <= job_tail_q + 1'b1;
      end
      if (page_valid_i && page_ready_o && page_i.marker) begin
        job_streamed_q[page_i.job] <= 1'b1;
      end
      for (int unsigned job = 0; job < NumJobs; job++) begin
        logic up;
        logic down_unit;
        logic down_empty;
        up = ctx_take && (page_i.job == JobIdxW'(job));
        down_unit = gu_take && gu_last_q && (gu_job_q == JobIdxW'(job));
        down_empty = hv_empty_free && (ctx_job_q[hv_idx_q] == JobIdxW'(job));
        job_pages_q[job] <= job_pages_q[job] + JobPagesW'(up) - JobPagesW'(down_unit) -
            JobPagesW'(down_empty);

        // Note where each job ends, then wait for its commit
        if (job_used_q[job] && job_streamed_q[job] && (job_pages_q[job] == '0) &&
            !job_end_known_q[job]) begin
          job_end_known_q[job] <= 1'b1;
          job_end_seq_q[job]   <= hand_count_q;
        end
        if (job_end_known_q[job] && !job_committed_q[job] && job_reached[job]) begin
          job_committed_q[job] <= 1'b1;
        end
      end
      if (hv_load && hv_lost) begin
        job_lost_q[ctx_job_q[hv_idx_q]] <= 1'b1;
      end

      // Offer one committed victim at a time
      if (victim_valid_q && victim_ready_i) begin
        victim_valid_q <= 1'b0;
        job_sent_q[victim_idx_q] <= 1'b1;
      end else if (!victim_valid_q && victim_found) begin
        victim_valid_q <= 1'b1;
        victim_idx_q   <= victim_found_idx;
      end

      // Free the head once it has gone to the erase stage or been reported
      if (head_retire) begin
        job_used_q[job_head_q] <= 1'b0;
        job_head_q <= job_head_q + 1'b1;
      end
    end
  end

  // Commit count at or past each end, in modular order
  always_comb begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      logic [GcUnitSeqW-1:0] gap;
      gap = gc_committed_i - job_end_seq_q[job];
      job_reached[job] = !gap[GcUnitSeqW-1];
    end
  end

  assign victim_valid_o = victim_valid_q;
  assign victim_o = '{sb: job_sb_q[victim_idx_q], erase_mask: job_mask_q[victim_idx_q]};
  assign job_done_valid_o = job_used_q[job_head_q] && job_committed_q[job_head_q] &&
      (job_kind_q[job_head_q] != JOB_VICTIM);
  assign job_done_o = '{
          kind: job_kind_q[job_head_q],
          sb: job_sb_q[job_head_q],
          lost: job_lost_q[job_head_q]
      };

  // ---------------------------------------------------------------------------
  // Pad request: a job has ended, or the engine cannot go on without a commit
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_out_q   <= '0;
      rd_out_q   <= '0;
      last_job_q <= '0;
    end else begin
      lk_out_q <= lk_out_q + OutCountW'(map_req_valid_o && map_req_ready_i) - OutCountW'(r1_valid_q);
      rd_out_q <= rd_out_q + OutCountW'(rd_valid_q && rd_ready_i) - OutCountW'(cpl_take);
      if (gu_take) begin
        last_job_q <= gu_job_q;
      end
    end
  end

  // Note sectors that wait for reconstruction
  always_comb begin
    recon_busy = 1'b0;
    for (int unsigned idx = 0; idx < NumCtx; idx++) begin
      recon_busy = recon_busy || (ctx_wait_q[idx] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recon_busy_q <= 1'b0;
    end else begin
      recon_busy_q <= recon_busy;
    end
  end

  // Lookups and source reads in flight, and sectors on their way to hand-over
  assign in_flight = (lk_out_q != '0) || map_req_valid_o || (rd_out_q != '0) || rd_valid_q;
  assign moving = hv_busy_q || hq_valid || recon_busy_q;

  // The job of the last unit handed over has streamed its end marker and has no page left, so no
  // more of its units can come. A slow summary read, walk, source read, reconstruction or map
  // answer of the job keeps this low, because a pad there would waste GC space that the job's
  // need does not count.
  assign job_end = job_end_known_q[last_job_q];

  // Source reads wait for handles that only the open page's program returns. Handles of GC pages
  // already issued come back without a pad.
  assign handle_wait = ri_busy_q && (ri_need_q != '0) && !pop_valid_i && !gc_pages_out_i;

  // Pad only at the end of a job, or where the open page must commit for the engine to go on: the
  // fetch waits for the drain, source reads wait for handles, or the commit room is used up. The
  // last holds units in hand-over, so it does not wait for them.
  assign stall = (hand_count_q != gc_committed_i) && !gu_valid_q && !in_flight &&
      ((!moving && (job_end || handle_wait || drain_wait_i)) || !commit_room_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_count_q <= '0;
      pad_req_q <= 1'b0;
    end else begin
      if (!stall) begin
        stall_count_q <= '0;
        pad_req_q <= 1'b0;
      end else if (stall_count_q != '1) begin
        stall_count_q <= stall_count_q + 1'b1;
      end else begin
        pad_req_q <= 1'b1;
      end
    end
  end

  assign gc_pad_req_o = pad_req_q;

  assign unused_in = ^{cfg_i, map_rsp_i.src, map_rsp_i.op, map_rsp_i.applied, rd_cpl_i, recon_cpl_i,
                       unused_lookup_count, unused_read_ready, unused_handover_ready,
                       unused_read_count, unused_handover_count, gu_q.lba};

  // No page in a context and every unit handed over has committed
  assign drained_o = (ctx_free_count == ($clog2(NumCtx + 1))'(NumCtx)) && !ctx_filling &&
      (hand_count_q == gc_committed_i) && !gu_valid_q && !lost_free_valid_q;

  assign idle_o = !job_used_q[job_head_q] && (ctx_free_count == ($clog2(
      NumCtx + 1
  ))'(NumCtx)) && (hand_count_q == gc_committed_i) && !gu_valid_q && !lost_free_valid_q;

`ifdef MDN_ASSERTIONS_ON
  // Track slots written by a lookup and not yet read for hand-over or found stale
  logic [NumLbaSlots-1:0] slot_live_q;
  logic [SlotIdxW-1:0] stale_slot;

  assign stale_slot = {r1_idx_q, r1_sector_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_live_q <= '0;
    end else begin
      if (stale_release) begin
        slot_live_q[stale_slot] <= 1'b0;
      end
      if (hv_load) begin
        slot_live_q[hv_slot] <= 1'b0;
      end
      if (lk_issue) begin
        slot_live_q[slot_new] <= 1'b1;
      end
    end
  end

  `MDN_ASSERT(mdn_gc_reloc_slot_write_free, lk_issue |-> !slot_live_q[slot_new])
  `MDN_ASSERT(mdn_gc_reloc_slot_stale_live, stale_release |-> slot_live_q[stale_slot])
  `MDN_ASSERT(mdn_gc_reloc_slot_read_live, hv_load |-> slot_live_q[hv_slot])
  `MDN_ASSERT(mdn_gc_reloc_slot_one_drop, !(stale_release && hv_load && (stale_slot == hv_slot)))
`endif

  `MDN_ASSERT_INIT(mdn_gc_reloc_lba_bank_flops, LbaBankWords * LbaW <= 1024)

  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_map_req, map_req_valid_o, map_req_ready_i, map_req_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_rd, rd_valid_o, rd_ready_i, rd_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_unit, gc_unit_valid_o, gc_unit_ready_i, gc_unit_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_free, free_valid_o, free_ready_i, free_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_victim, victim_valid_o, victim_ready_i, victim_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_reloc_job_done, job_done_valid_o, job_done_ready_i, job_done_o)
  `MDN_ASSERT(mdn_gc_reloc_rsp_pending,
              map_rsp_valid_i |-> ctx_pend_q[map_rsp_i.ctx[SectorW+:CtxIdxW]] != '0)
  `MDN_ASSERT(mdn_gc_reloc_rsp_source, map_rsp_valid_i |-> map_rsp_i.src == MSRC_GC)
  `MDN_ASSERT(mdn_gc_reloc_recon_waited,
              recon_cpl_valid_i |-> (ctx_wait_q[recon_idx] & recon_cpl_i.uncorr_mask) != '0)
  `MDN_ASSERT(mdn_gc_reloc_open_room, job_open_valid_i |-> job_room_o)
  `MDN_ASSERT(mdn_gc_reloc_commit_order, uncommitted <= GcUnitSeqW'(UncommittedMax))
  `MDN_ASSERT(
      mdn_gc_reloc_pad_job_streamed,
      stall && !handle_wait && !drain_wait_i && commit_room_q |-> job_streamed_q[last_job_q] && (job_pages_q[last_job_q] == '0))
  `MDN_COVER(mdn_gc_reloc_cover_pad_job_end, pad_req_q && job_end)
  `MDN_COVER(mdn_gc_reloc_cover_pad_handles, pad_req_q && handle_wait && !job_end)
  `MDN_COVER(mdn_gc_reloc_cover_pad_drain, pad_req_q && drain_wait_i && !job_end)
  `MDN_COVER(
      mdn_gc_reloc_cover_hold_mid_job,
      stall_count_q == '0 && !job_end && !moving && !in_flight && !gu_valid_q && (hand_count_q != gc_committed_i))
  `MDN_ASSERT(mdn_gc_reloc_context_count, ctx_take |-> ctx_free_count != '0)
  `MDN_ASSERT(mdn_gc_reloc_page_mapped, ctx_take |-> lk_push.mapped != '0)
  `MDN_ASSERT(
      mdn_gc_reloc_handover_ready,
      hq_pop |-> (ctx_valid_q[hq_idx] == '0) || ((ctx_valid_q[hq_idx] & ~ctx_wait_q[hq_idx] & ~ctx_done_q[hq_idx]) != '0))
  `MDN_ASSERT(mdn_gc_reloc_empty_free,
              hv_empty_free |-> ctx_done_q[hv_idx_q] == ctx_valid_q[hv_idx_q])

endmodule
