// Page issue proof harness

module mdn_fv_alloc_issue
  import mdn_pkg::*;
  import mdn_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Solver choices, new in every cycle
    input logic        [1:0] page_load_i,
    input alloc_page_t [1:0] page_i,
    input logic              prog_ready_i,
    input logic              xor_ready_i,
    input logic              par_desc_ready_i,
    input logic              p2l_ready_i,
    input logic              map_req_ready_i,
    input logic              fail_clear_ready_i,
    input logic              lost_ready_i
);

  localparam int unsigned NumStreams = 2;
  localparam int unsigned HitW = 2;

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Pick the tracked page address once
  page_addr_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_q;
  end

  always_comb begin
    assume (watch_q.die < NumDies);
    assume (watch_q.block < NumBlocks);
    assume (watch_q.page < PagesPerBlock);
  end

  // Name a unit's handle and LBA by its page address and sector, and a data page's sequence
  // number by its address, so that each identifies the page. Fields that the properties do not
  // read are held at zero to keep the state small.
  function automatic logic [HandleW-1:0] handle_of(page_addr_t addr, int unsigned sector);
    return HandleW'({addr.die[1:0], addr.block[2:0], addr.page[2:0], 2'(sector)});
  endfunction

  function automatic logic [LbaW-1:0] lba_of(page_addr_t addr, int unsigned sector);
    return LbaW'({addr.die[1:0], addr.block[2:0], addr.page[2:0], 2'(sector)});
  endfunction

  function automatic logic [PageSeqW-1:0] seq_of(page_addr_t addr);
    return PageSeqW'({addr.page[2:0], addr.die[1:0]});
  endfunction

  // A page as the streams build it, in the proof geometry
  function automatic logic page_shaped(alloc_page_t page);
    logic shaped;
    shaped = (page.kind != PK_PARITY) && (page.addr.die < NumDies)
        && (page.addr.block < NumBlocks) && (page.addr.page < PagesPerBlock)
        && (page.slot < NumSlots) && (page.page_seq == seq_of(page.addr)) &&
        (page.fail_addr == '0) && (page.parity_die == '0) && (page.pool_idx == '0) &&
        (page.kind == PK_DATA || page.unit_mask == '0) && (!page.unmapped || page.rewrite) &&
        (page.xor_en || page.kind == PK_PAD);
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      shaped = shaped && (page.handle[sector] == handle_of(page.addr, sector)) &&
          (page.lba[sector] == lba_of(page.addr, sector)) && (page.tag[sector] == '0) &&
          (page.aux[sector] == '0);
    end
    return shaped;
  endfunction

  // ---------------------------------------------------------------------------
  // Streams: pages held until taken, stripes opened and closed in order
  // ---------------------------------------------------------------------------

  logic [NumStreams-1:0] page_ready;
  logic [NumStreams-1:0] page_valid_q;
  alloc_page_t [NumStreams-1:0] page_q;
  logic [NumStreams-1:0] load;
  logic [NumStreams-1:0] stripe_open_q;
  logic [NumStreams-1:0][SlotW-1:0] stripe_slot_q;
  logic [(1<<SlotW)-1:0] slot_busy_q;
  logic watch_seen_q;
  logic par_fire;
  logic prog_valid;
  prog_desc_t prog;
  logic xor_valid;
  xor_req_t xor_req;
  logic [1:0][XorSeqW-1:0] xor_end;
  logic par_desc_valid;
  prog_desc_t par_desc;
  logic p2l_valid;
  p2l_beat_t p2l;
  logic map_req_valid;
  map_req_t map_req;
  logic win_retire_valid;
  logic [WinIdxW-1:0] win_retire_idx;
  logic fail_clear_valid;
  page_addr_t fail_clear;
  logic clear_acc;
  stream_e clear_stream;
  logic [BlockW-1:0] clear_sb;
  logic [MapPendW-1:0] map_pending;
  logic map_acc;
  logic p2l_pending;
  logic busy;
  logic evt_stripe_close;
  logic lost_valid;
  logic [31:0] lost_info;

  assign load = page_valid_q & page_ready;

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_stream
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        page_valid_q[stream] <= 1'b0;
        page_q[stream] <= '0;
      end else if (!page_valid_q[stream] || page_ready[stream]) begin
        page_valid_q[stream] <= page_load_i[stream];
        page_q[stream] <= page_i[stream];
      end
    end

    // Keep to the proof geometry and the streams' placement rules
    always_comb begin
      if (page_valid_q[stream]) begin
        assume (page_q[stream].stream == stream_e'(stream));
        assume (page_shaped(page_q[stream]));
      end
    end

    // A stripe starts with a first page on a free slot and ends with its final page
    always_comb begin
      if (page_valid_q[stream]) begin
        if (stripe_open_q[stream]) begin
          assume (!page_q[stream].first);
          assume (page_q[stream].slot == stripe_slot_q[stream]);
        end else begin
          assume (page_q[stream].first);
          assume (!slot_busy_q[page_q[stream].slot]);
          assume (!(load[1-stream] && page_q[1-stream].first
              && page_q[1-stream].slot == page_q[stream].slot));
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stripe_open_q[stream] <= 1'b0;
        stripe_slot_q[stream] <= '0;
      end else if (load[stream]) begin
        stripe_open_q[stream] <= !page_q[stream].final_page;
        stripe_slot_q[stream] <= page_q[stream].slot;
      end
    end

    // Every address is placed at most once
    always_comb begin
      if (load[stream] && watch_seen_q) begin
        assume (page_q[stream].addr != watch_q);
      end
    end
  end

  always_comb begin
    assume (!(load == 2'b11 && page_q[0].addr == page_q[1].addr));
  end

  // A slot is busy from its stripe's first page until the parity descriptor leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < (1 << SlotW); slot++) begin
        if (par_fire && par_desc.slot == SlotW'(slot)) begin
          slot_busy_q[slot] <= 1'b0;
        end
        for (int unsigned stream = 0; stream < NumStreams; stream++) begin
          if (load[stream] && page_q[stream].first && page_q[stream].slot == SlotW'(slot)) begin
            slot_busy_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------


  mdn_alloc_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .die_room_i        ('1),
      .page_valid_i      (page_valid_q),
      .page_ready_o      (page_ready),
      .page_i            (page_q),
      .prog_valid_o      (prog_valid),
      .prog_ready_i      (prog_ready_i),
      .prog_o            (prog),
      .xor_valid_o       (xor_valid),
      .xor_ready_i       (xor_ready_i),
      .xor_o             (xor_req),
      .xor_end_o         (xor_end),
      .par_desc_valid_o  (par_desc_valid),
      .par_desc_ready_i  (par_desc_ready_i),
      .par_desc_o        (par_desc),
      .p2l_valid_o       (p2l_valid),
      .p2l_ready_i       (p2l_ready_i),
      .p2l_o             (p2l),
      .map_req_valid_o   (map_req_valid),
      .map_req_ready_i   (map_req_ready_i),
      .map_req_o         (map_req),
      .win_retire_valid_o(win_retire_valid),
      .win_retire_idx_o  (win_retire_idx),
      .fail_clear_valid_o(fail_clear_valid),
      .fail_clear_ready_i(fail_clear_ready_i),
      .fail_clear_o      (fail_clear),
      .gc_tag_i          ('0),
      .gc_map_owed_o     (),
      .clear_acc_o       (clear_acc),
      .clear_stream_o    (clear_stream),
      .clear_sb_o        (clear_sb),
      .map_pending_o     (map_pending),
      .map_acc_o         (map_acc),
      .p2l_pending_o     (p2l_pending),
      .busy_o            (busy),
      .evt_stripe_close_o(evt_stripe_close),
      .lost_valid_o      (lost_valid),
      .lost_ready_i      (lost_ready_i),
      .lost_info_o       (lost_info)
  );

  // ---------------------------------------------------------------------------
  // Tracked page: its XOR requests, P2L beat and map updates
  // ---------------------------------------------------------------------------

  typedef struct packed {
    prog_kind_e                kind;
    stream_e                   stream;
    logic [SlotW-1:0]          slot;
    logic                      first;
    logic                      final_page;
    logic                      xor_en;
    logic                      xor_final;
    logic                      unmapped;
    logic                      p2l_en;
    logic [SectorsPerPage-1:0] unit_mask;
    logic [SectorsPerPage-1:0] lost;
  } watch_page_t;

  watch_page_t watch_page_q;
  logic [SectorsPerPage-1:0] watch_real;
  logic watch_par_q;
  logic [SectorsPerPage-1:0][HitW-1:0] xor_hits_q;
  logic [SectorsPerPage-1:0][HitW-1:0] map_hits_q;
  logic [HitW-1:0] p2l_hits_q;
  logic xor_fire;
  logic map_fire;
  logic p2l_fire;
  logic [SectorsPerPage-1:0] xor_hit;
  logic [SectorsPerPage-1:0] map_hit;
  logic p2l_hit;
  logic par_hit;

  assign xor_fire = xor_valid && xor_ready_i;
  assign map_fire = map_req_valid && map_req_ready_i;
  assign p2l_fire = p2l_valid && p2l_ready_i;
  assign par_fire = par_desc_valid && par_desc_ready_i;

  for (genvar sector = 0; sector < SectorsPerPage; sector++) begin : gen_hit
    assign xor_hit[sector] = xor_fire && xor_req.handle == handle_of(watch_q, sector);
    assign map_hit[sector] = map_fire && map_req.new_entry == {watch_q, 2'(sector)};
  end

  assign p2l_hit = p2l_fire && p2l.sb == watch_q.block && p2l.page_seq == seq_of(
      watch_q
  ) && p2l.stream == watch_page_q.stream;
  assign par_hit = par_fire && watch_seen_q && !watch_par_q && par_desc.slot == watch_page_q.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_seen_q <= 1'b0;
      watch_page_q <= '0;
      watch_par_q  <= 1'b0;
      xor_hits_q   <= '0;
      map_hits_q   <= '0;
      p2l_hits_q   <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (load[stream] && page_q[stream].addr == watch_q) begin
          watch_seen_q <= 1'b1;
          watch_page_q <= '{
              kind: page_q[stream].kind,
              stream: page_q[stream].stream,
              slot: page_q[stream].slot,
              first: page_q[stream].first,
              final_page: page_q[stream].final_page,
              xor_en: page_q[stream].xor_en,
              xor_final: page_q[stream].xor_final,
              unmapped: page_q[stream].unmapped,
              p2l_en: page_q[stream].p2l_en,
              unit_mask: page_q[stream].unit_mask,
              lost: page_q[stream].lost
          };
        end
      end
      if (par_hit) begin
        watch_par_q <= 1'b1;
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        if (xor_hit[sector] && xor_hits_q[sector] != '1) begin
          xor_hits_q[sector] <= xor_hits_q[sector] + 1'b1;
        end
        if (map_hit[sector] && map_hits_q[sector] != '1) begin
          map_hits_q[sector] <= map_hits_q[sector] + 1'b1;
        end
      end
      if (p2l_hit && p2l_hits_q != '1) begin
        p2l_hits_q <= p2l_hits_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        // Each unit enters its slot once, in its own quarter, after its page is taken
        assert (xor_hits_q[sector] <= 2'd1);
        if (xor_hit[sector]) begin
          assert (watch_seen_q && !watch_par_q);
          assert (xor_req.slot == watch_page_q.slot);
          assert (xor_req.sector == SectorW'(sector));
          assert (xor_req.first == watch_page_q.first);
          assert (xor_req.final_member == watch_page_q.xor_final);
          assert (xor_req.stream == watch_page_q.stream);
          assert (xor_req.pad == (watch_page_q.kind == PK_PAD
              || (watch_page_q.kind == PK_DATA && !watch_page_q.unit_mask[sector])));
        end

        // Every unit of the page is in the slot before the parity descriptor
        if (par_hit) begin
          assert (xor_hits_q[sector] == HitW'(watch_page_q.xor_en));
        end

        // A real unit is mapped once to its own address and LBA
        assert (map_hits_q[sector] <= 2'd1);
        if (map_hit[sector]) begin
          assert (watch_seen_q && watch_real[sector]);
          assert (map_req.lba == lba_of(watch_q, sector));
        end
      end

      // The P2L beat names the LBA of every real unit and all ones elsewhere
      assert (p2l_hits_q <= 2'd1);
      if (p2l_hit) begin
        assert (watch_seen_q && watch_page_q.p2l_en);
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          if (watch_real[sector]) begin
            assert (p2l.lba[sector] == lba_of(watch_q, sector));
          end else begin
            assert (p2l.lba[sector] == '1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Supporting invariants, which make the properties inductive
  // ---------------------------------------------------------------------------

  localparam int unsigned MapQueueIdxW = $clog2(MapQueueDepth);

  logic in_stage;
  logic [NumStreams-1:0] in_xor;
  logic [2:0] watch_xor_count;
  logic [2:0] stage_map_count;
  logic [SectorsPerPage-1:0][3:0] queued;
  logic queue_shaped;

  assign in_stage = u_issue.busy_q && (u_issue.page_q.addr == watch_q);
  assign stage_map_count = u_issue.map_count_q;

  // The tracked page in a stream's XOR register, and its requests sent so far
  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_in_xor
    assign in_xor[stream] = u_issue.xq_valid_q[stream] && (u_issue.xq_q[stream].addr == watch_q);
  end

  assign watch_xor_count = in_xor[STREAM_GC] ? u_issue.xq_count_q[STREAM_GC] :
      u_issue.xq_count_q[STREAM_HOST];

  // An XOR register holds a page as the streams build it
  function automatic logic xor_shaped(alloc_xor_page_t entry);
    logic shaped;
    shaped = (entry.addr.die < NumDies) && (entry.addr.block < NumBlocks) &&
        (entry.addr.page < PagesPerBlock) && (entry.slot < NumSlots) && (entry.parity_die == '0);
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      shaped = shaped && (entry.handle[sector] == handle_of(entry.addr, sector));
    end
    return shaped;
  endfunction

  for (genvar sector = 0; sector < SectorsPerPage; sector++) begin : gen_real
    assign watch_real[sector] = watch_page_q.unit_mask[sector] && !watch_page_q.lost[sector] &&
        !watch_page_q.unmapped;
  end

  // Count the queued map updates of the tracked page, and check the LBA of every queued update
  always_comb begin
    queued = '0;
    queue_shaped = 1'b1;
    for (int unsigned entry = 0; entry < MapQueueDepth; entry++) begin
      automatic
      alloc_map_entry_t
      queue_entry = alloc_map_entry_t'(u_issue.u_map_queue.storage_q[entry]);
      automatic
      logic [MapQueueIdxW-1:0]
      age = MapQueueIdxW'(MapQueueIdxW'(entry) - u_issue.u_map_queue.rd_ptr_q);
      if (4'(age) < u_issue.u_map_queue.count_q) begin
        if (!queue_entry.skip && queue_entry.req.new_entry != l2p_entry_t'(L2pLost)) begin
          queue_shaped = queue_shaped && (queue_entry.req.lba == lba_of(
            page_addr_t'(queue_entry.req.new_entry[EntryW-1:SectorW]),
            queue_entry.req.new_entry.sector
          ));
        end
        for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
          if (!queue_entry.skip && queue_entry.req.new_entry == {watch_q, 2'(sector)}) begin
            queued[sector] = queued[sector] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (!first_q) begin
      assert (stage_map_count <= 3'd4);
      assert (u_issue.u_map_queue.count_q <= 4'(MapQueueDepth));
      assert (queue_shaped);
      assert (!watch_par_q || watch_seen_q);
      assert (u_issue.u_map_queue.wr_ptr_q == MapQueueIdxW'(u_issue.u_map_queue.rd_ptr_q
          + MapQueueIdxW'(u_issue.u_map_queue.count_q)));
      if (u_issue.busy_q) begin
        assert (page_shaped(u_issue.page_q));
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (u_issue.xq_valid_q[stream]) begin
          assert (xor_shaped(u_issue.xq_q[stream]));
          assert (u_issue.xq_count_q[stream] <= 3'd4);
          assert (slot_busy_q[u_issue.xq_q[stream].slot]);
          assert (u_issue.xq_count_q[stream] != 3'd4 || u_issue.xq_q[stream].final_page);
        end
        if (in_xor[stream]) begin
          assert (watch_seen_q);
          assert (!watch_par_q);
          assert (watch_page_q.stream == stream_e'(stream));
          assert (watch_page_q.slot == u_issue.xq_q[stream].slot);
          assert (watch_page_q.first == u_issue.xq_q[stream].first);
          assert (watch_page_q.final_page == u_issue.xq_q[stream].final_page);
          assert (watch_page_q.xor_final == u_issue.xq_q[stream].xor_final);
          assert (watch_page_q.xor_en || watch_page_q.final_page);
          if (!watch_page_q.xor_en) begin
            assert (u_issue.xq_count_q[stream] == 3'd4);
          end
          for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
            assert (u_issue.xq_q[stream].pad[sector] == (watch_page_q.kind == PK_PAD
                || (watch_page_q.kind == PK_DATA && !watch_page_q.unit_mask[sector])));
          end
        end
      end
      // Each slot serves one stripe, so a parity descriptor names no other page's slot
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (stripe_open_q[stream]) begin
          assert (slot_busy_q[stripe_slot_q[stream]]);
          if (stripe_open_q[1-stream]) begin
            assert (stripe_slot_q[stream] != stripe_slot_q[1-stream]);
          end
        end
        if (u_issue.xq_valid_q[stream]) begin
          if (u_issue.xq_q[stream].final_page) begin
            assert (!stripe_open_q[stream]);
            if (stripe_open_q[1-stream]) begin
              assert (u_issue.xq_q[stream].slot != stripe_slot_q[1-stream]);
            end
          end else begin
            assert (stripe_open_q[stream]);
            assert (u_issue.xq_q[stream].slot == stripe_slot_q[stream]);
          end
        end
      end
      if (u_issue.xq_valid_q == 2'b11) begin
        assert (u_issue.xq_q[STREAM_HOST].slot != u_issue.xq_q[STREAM_GC].slot);
      end
      if (in_stage) begin
        assert (watch_seen_q);
        assert (watch_page_q.kind == u_issue.page_q.kind);
        assert (watch_page_q.stream == u_issue.page_q.stream);
        assert (watch_page_q.slot == u_issue.page_q.slot);
        assert (watch_page_q.first == u_issue.page_q.first);
        assert (watch_page_q.final_page == u_issue.page_q.final_page);
        assert (watch_page_q.xor_en == u_issue.page_q.xor_en);
        assert (watch_page_q.xor_final == u_issue.page_q.xor_final);
        assert (watch_page_q.unmapped == u_issue.page_q.unmapped);
        assert (watch_page_q.p2l_en == u_issue.page_q.p2l_en);
        assert (watch_page_q.unit_mask == u_issue.page_q.unit_mask);
        assert (watch_page_q.lost == u_issue.page_q.lost);
        if (!u_issue.desc_done_q) begin
          assert (stage_map_count == 3'd0);
        end
      end
      for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
        assert (xor_hits_q[sector] == HitW'(watch_seen_q && watch_page_q.xor_en && !((in_xor != '0)
            && watch_xor_count <= 3'(sector))));
        assert (4'(map_hits_q[sector]) + queued[sector] == 4'(watch_seen_q && watch_real[sector]
            && !(in_stage && stage_map_count <= 3'(sector))));
      end
      assert (p2l_hits_q == HitW'(watch_seen_q && watch_page_q.p2l_en && !(in_stage
          && !u_issue.p2l_done_q)));
    end
  end

endmodule
