// L2P table walk

`include "mdn_assert.svh"

module mdn_gc_l2p_walk
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Walk of one job
    input  logic                     start_i,
    input  reloc_job_t               job_i,
    input  logic       [JobIdxW-1:0] slot_i,
    output logic                     busy_o,

    // DRAM reads of the table; the read data is never held back
    output logic     ar_valid_o,
    input  logic     ar_ready_i,
    output axi_req_t ar_o,
    input  logic     r_valid_i,
    input  logic     r_take_i,
    input  axi_r_t   r_i,
    output logic     r_err_last_o,

    // Data pages to the lookups
    output logic     page_valid_o,
    input  logic     page_ready_i,
    output gc_page_t page_o
);

  localparam int unsigned BeatW = LbaW - 2;
  localparam int unsigned WalkBurstBeats = 16;
  localparam int unsigned BurstBeatW = $clog2(WalkBurstBeats);
  localparam int unsigned MaxBursts = 8;
  localparam int unsigned OutW = $clog2(MaxBursts + 1);
  localparam int unsigned HitDepth = 4;

  // Beat of four entries with at least one that names the job's superblock
  typedef struct packed {
    logic [BeatW-1:0]                          beat;
    logic [SectorsPerPage-1:0]                 hit;
    l2p_entry_t [SectorsPerPage-1:0]           entry;
  } hit_beat_t;

  // Job and table size
  logic busy_q;
  reloc_job_t job_q;
  logic [JobIdxW-1:0] slot_q;
  logic [BeatW-1:0] full_beats_q;
  logic [SectorsPerPage-1:0] tail_mask_q;
  logic [BeatW:0] total_q;

  // Issue
  logic [BeatW:0] issue_beat_q;
  logic [BeatW:0] left_q;
  logic left_valid_q;
  logic ar_valid_q;
  axi_req_t ar_q;
  logic [OutW-1:0] out_q;
  logic [BurstBeatW:0] room_beats;
  logic [BurstBeatW:0] burst_beats;
  logic issue;

  // Read data
  logic walk_beat;
  logic beat_err_q;
  logic [BeatW:0] recv_beat_q;
  logic s1_valid_q;
  logic [BeatW-1:0] s1_beat_q;
  l2p_entry_t [SectorsPerPage-1:0] s1_entry_q;
  logic s1_error_q;
  logic [SectorsPerPage-1:0] s1_hit;
  logic s1_keep;
  logic rewind_q;
  logic [BeatW:0] rewind_beat_q;
  logic rewind_now;
  logic burst_end;

  // Hits
  logic hit_push_ready;
  logic hit_valid;
  hit_beat_t hit_head;
  logic hit_pop;
  logic [$clog2(HitDepth+1)-1:0] hit_count;
  logic [SectorsPerPage-1:0] sent_q;
  logic [SectorsPerPage-1:0] head_left;
  logic [SectorsPerPage-1:0] page_pick;
  lba_quad_t page_lba;
  l2p_entry_t first_entry;
  logic page_take;
  logic done;
  logic unused_in;

  // ---------------------------------------------------------------------------
  // Job and table size
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      job_q <= '0;
      slot_q <= '0;
      full_beats_q <= '0;
      tail_mask_q <= '0;
      total_q <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        job_q <= job_i;
        slot_q <= slot_i;
        full_beats_q <= cfg_i.capacity[LbaW-1:2];
        tail_mask_q <= SectorsPerPage'((1 << cfg_i.capacity[1:0]) - 1);
        total_q <= {1'b0, cfg_i.capacity[LbaW-1:2]} + (BeatW + 1)'(cfg_i.capacity[1:0] != '0);
      end else if (done) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;

  // ---------------------------------------------------------------------------
  // Burst issue
  // ---------------------------------------------------------------------------

  // Bursts stay inside aligned blocks of 16 beats, so none crosses a 4 KiB boundary
  assign room_beats = (BurstBeatW + 1)'(WalkBurstBeats) -
      (BurstBeatW + 1)'(issue_beat_q[BurstBeatW-1:0]);
  assign burst_beats = (left_q < (BeatW + 1)'(room_beats)) ? (BurstBeatW + 1)'(left_q) :
      room_beats;
  assign issue = busy_q && left_valid_q && (left_q != '0) && !ar_valid_q && !rewind_q &&
      (out_q < OutW'(MaxBursts));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_beat_q <= '0;
      left_q <= '0;
      left_valid_q <= 1'b0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      // Count the beats left one cycle after each change of the issue point
      left_valid_q <= 1'b1;
      left_q <= total_q - issue_beat_q;

      if (start_i) begin
        issue_beat_q <= '0;
        left_valid_q <= 1'b0;
      end else if (rewind_q && (out_q == '0) && !ar_valid_q && !s1_valid_q) begin
        issue_beat_q <= rewind_beat_q;
        left_valid_q <= 1'b0;
      end else if (issue) begin
        issue_beat_q <= issue_beat_q + (BeatW + 1)'(burst_beats);
        left_valid_q <= 1'b0;
      end

      if (issue) begin
        ar_valid_q <= 1'b1;
        ar_q <= '{
            id: L2pWalkId,
            addr: cfg_i.l2p_base + AxiAddrW'({issue_beat_q[BeatW-1:0], 4'd0}),
            len: AxiLenW'(burst_beats - 1'b1)
        };
      end else if (ar_valid_q && ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  assign walk_beat = r_take_i && (r_i.id == L2pWalkId);
  assign burst_end = walk_beat && r_i.last;
  assign r_err_last_o = r_valid_i && (r_i.id == L2pWalkId) && r_i.last &&
      (beat_err_q || r_i.resp[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      beat_err_q <= 1'b0;
      recv_beat_q <= '0;
      s1_valid_q <= 1'b0;
      s1_beat_q <= '0;
      s1_entry_q <= '0;
      s1_error_q <= 1'b0;
    end else begin
      out_q <= out_q + OutW'(issue) - OutW'(burst_end);
      if (walk_beat) begin
        beat_err_q <= !r_i.last && (beat_err_q || r_i.resp[1]);
      end

      // Register each beat with its place in the table
      s1_valid_q <= walk_beat;
      if (walk_beat) begin
        s1_beat_q <= recv_beat_q[BeatW-1:0];
        s1_entry_q <= r_i.data;
        s1_error_q <= r_i.resp[1];
        recv_beat_q <= recv_beat_q + 1'b1;
      end
      if (start_i) begin
        recv_beat_q <= '0;
      end else if (rewind_q && (out_q == '0) && !ar_valid_q && !s1_valid_q) begin
        recv_beat_q <= rewind_beat_q;
      end
    end
  end

  // Keep the entries that name the job's superblock, within its rows and die filter
  always_comb begin
    for (int unsigned sector = 0; sector < SectorsPerPage; sector++) begin
      s1_hit[sector] = (s1_entry_q[sector] != L2pUnmapped) && (s1_entry_q[sector] != L2pLost) &&
          (s1_entry_q[sector].block == job_q.sb) && (s1_entry_q[sector].page >= job_q.row_first) &&
          (s1_entry_q[sector].page <= job_q.row_last) &&
          (!job_q.die_filter_en || (s1_entry_q[sector].die == job_q.die_filter)) &&
          ((s1_beat_q != full_beats_q) || tail_mask_q[sector]);
    end
  end

  // A beat that finds the hit queue full, or that failed, is read again with every beat after
  // it. The read data is never held back, because it shares the DRAM read channel with the map
  // cache that the lookups of the queued hits wait for.
  assign s1_keep = s1_valid_q && !rewind_q && !s1_error_q && (s1_hit != '0);
  assign rewind_now = s1_valid_q && !rewind_q && (s1_error_q || ((s1_hit != '0) &&
      !hit_push_ready));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_q <= 1'b0;
      rewind_beat_q <= '0;
    end else begin
      if (start_i) begin
        rewind_q <= 1'b0;
      end else if (rewind_now) begin
        rewind_q <= 1'b1;
        rewind_beat_q <= {1'b0, s1_beat_q};
      end else if (rewind_q && (out_q == '0) && !ar_valid_q && !s1_valid_q) begin
        rewind_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hits to data pages
  // ---------------------------------------------------------------------------

  mdn_fifo #(
      .Width        ($bits(hit_beat_t)),
      .Depth        (HitDepth),
      .CheckPushHold(1'b0)
  ) u_hits (
      .clk_i,
      .rst_ni,
      .push_valid_i(s1_keep),
      .push_ready_o(hit_push_ready),
      .push_data_i (hit_beat_t'({s1_beat_q, s1_hit, s1_entry_q})),
      .pop_valid_o (hit_valid),
      .pop_ready_i (hit_pop),
      .pop_data_o  (hit_head),
      .count_o     (hit_count)
  );

  // Gather the hits of a beat that share the first one's page, one per sector
  assign head_left = hit_head.hit & ~sent_q;

  always_comb begin
    logic [SectorsPerPage-1:0] used;
    logic found;
    first_entry = '0;
    found = 1'b0;
    used = '0;
    page_pick = '0;
    for (int unsigned index = 0; index < SectorsPerPage; index++) begin
      page_lba[index] = L2pUnmapped;
    end
    for (int unsigned index = 0; index < SectorsPerPage; index++) begin
      l2p_entry_t entry;
      entry = hit_head.entry[index];
      if (head_left[index] && !found) begin
        found = 1'b1;
        first_entry = entry;
      end
      if (head_left[index] && (entry.die == first_entry.die) &&
          (entry.page == first_entry.page) && !used[entry.sector]) begin
        used[entry.sector] = 1'b1;
        page_pick[index] = 1'b1;
        page_lba[entry.sector] = {hit_head.beat, 2'(index)};
      end
    end
  end

  assign page_valid_o = hit_valid;
  assign page_o = '{
          marker: 1'b0,
          job: slot_q,
          die: DieIdxW'(first_entry.die),
          row: first_entry.page,
          lba: page_lba
      };
  assign page_take = hit_valid && page_ready_i;
  assign hit_pop = page_take && ((head_left & ~page_pick) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (hit_pop) begin
      sent_q <= '0;
    end else if (page_take) begin
      sent_q <= sent_q | page_pick;
    end
  end

  assign done = busy_q && !start_i && left_valid_q && (left_q == '0) && !rewind_q &&
      (out_q == '0) && !ar_valid_q && !s1_valid_q && !hit_valid;

  assign unused_in = ^{cfg_i, job_q.kind, hit_count, first_entry.block, first_entry.sector};

  `MDN_ASSERT_HANDSHAKE(mdn_gc_l2p_walk_ar, ar_valid_o, ar_ready_i, ar_o)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_l2p_walk_page, page_valid_o, page_ready_i, page_o)
  `MDN_ASSERT(mdn_gc_l2p_walk_r_expected, r_valid_i && (r_i.id == L2pWalkId) |-> out_q != '0)
  `MDN_ASSERT(mdn_gc_l2p_walk_out_bound, out_q <= OutW'(MaxBursts))
  `MDN_ASSERT(mdn_gc_l2p_walk_start_idle, start_i |-> !busy_q && (out_q == '0) && !hit_valid)
  `MDN_ASSERT(mdn_gc_l2p_walk_page_mapped, page_valid_o |-> page_pick != '0)
  `MDN_ASSERT(mdn_gc_l2p_walk_in_table, ar_valid_o |-> busy_q)
  `MDN_COVER(mdn_gc_l2p_walk_cover_queue_full, rewind_now && !s1_error_q)
  `MDN_COVER(mdn_gc_l2p_walk_cover_error, rewind_now && s1_error_q)
  `MDN_COVER(mdn_gc_l2p_walk_cover_page_shared, page_take && (page_pick != '0) &&
                                                ((page_pick & (page_pick - 1'b1)) != '0))

endmodule
