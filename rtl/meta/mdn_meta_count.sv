// Valid counts from the L2P table

`include "mdn_assert.svh"

module mdn_meta_count
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [AxiAddrW-1:0] l2p_base_i,
    input logic [    LbaW-1:0] capacity_i,

    // Start of a count, and its end once every entry has been handed on
    input  logic start_i,
    output logic busy_o,

    // Reads of the L2P table
    output logic     ar_want_o,
    output axi_req_t ar_o,
    input  logic     ar_taken_i,
    output logic     r_ready_o,
    input  logic     r_valid_i,
    input  axi_r_t   r_i,

    // Entry counts of one superblock each
    output logic                     vc_valid_o,
    input  logic                     vc_ready_i,
    output logic        [BlockW-1:0] vc_sb_o,
    output logic signed [DeltaW-1:0] vc_delta_o
);

  localparam int unsigned Lanes = AxiDataW / EntryW;
  localparam int unsigned BeatIdxW = LbaW;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned MaxBursts = 16;
  localparam int unsigned BurstCountW = $clog2(MaxBursts + 1);
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned LaneCountW = $clog2(Lanes + 1);

  typedef struct packed {
    logic [Lanes-1:0]             counted;
    logic [Lanes-1:0][BlockW-1:0] sb;
  } count_beat_t;

  logic busy_q;
  logic [BeatIdxW-1:0] beats_total;
  logic [BeatIdxW-1:0] beats_left_q;
  logic [AxiAddrW-1:0] next_addr_q;
  logic [AxiLenW-1:0] burst_len;
  logic [BurstCountW-1:0] bursts_out_q;
  logic burst_end;
  logic [LbaW-1:0] entries_left_q;
  logic [LbaW:0] entries_next;
  count_beat_t r_beat;
  logic beat_room;
  logic beat_valid;
  count_beat_t beat;
  logic beat_pop;
  logic [$clog2(BurstBeats+1)-1:0] unused_beat_count;

  logic acc_valid_q;
  logic [BlockW-1:0] acc_sb_q;
  logic [ValidCountW-1:0] acc_count_q;
  logic [Lanes-1:0] done_q;
  logic [Lanes-1:0] pending;
  logic [Lanes-1:0] match;
  logic [Lanes-1:0] miss;
  logic [Lanes-1:0] miss_first;
  logic [BlockW-1:0] miss_sb;
  logic [LaneCountW-1:0] match_count;
  logic [ValidCountW-1:0] acc_sum;
  logic out_free;
  logic step;
  logic input_done;
  logic flush;
  logic out_valid_q;
  logic [BlockW-1:0] out_sb_q;
  logic [ValidCountW-1:0] out_count_q;

  // Beats of the table, rounded up to whole beats
  assign beats_total = BeatIdxW'(({1'b0, capacity_i} + (LbaW + 1)'(Lanes - 1)) >> LaneW);
  assign burst_len = (beats_left_q < BeatIdxW'(BurstBeats)) ? AxiLenW'(beats_left_q - 1'b1) :
                                                                AxiLenW'(BurstBeats - 1);

  // Keep sixteen bursts in flight, enough beats to cover a DRAM latency of 120 cycles. They
  // share one ID, so their beats return in order.
  assign ar_want_o = busy_q && (beats_left_q != '0) && (bursts_out_q != BurstCountW'(MaxBursts));
  assign ar_o = '{id: RidImage, addr: next_addr_q, len: burst_len};
  assign burst_end = r_valid_i && r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      bursts_out_q <= '0;
      beats_left_q <= '0;
      next_addr_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      bursts_out_q <= '0;
      beats_left_q <= beats_total;
      next_addr_q <= l2p_base_i;
    end else begin
      if (ar_taken_i) begin
        beats_left_q <= beats_left_q - BeatIdxW'(burst_len) - 1'b1;
        next_addr_q  <= next_addr_q + AxiAddrW'({burst_len, 4'd0}) + AxiAddrW'(16);
      end
      if (ar_taken_i && !burst_end) begin
        bursts_out_q <= bursts_out_q + 1'b1;
      end else if (!ar_taken_i && burst_end) begin
        bursts_out_q <= bursts_out_q - 1'b1;
      end
      if (busy_q && input_done && !acc_valid_q && !out_valid_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Reduce each beat to the superblocks its counted entries name. An entry is counted when it
  // is mapped, not lost and below the capacity.
  assign entries_next = {1'b0, entries_left_q} - (LbaW + 1)'(Lanes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_left_q <= '0;
    end else if (start_i) begin
      entries_left_q <= capacity_i;
    end else if (r_valid_i) begin
      entries_left_q <= entries_next[LbaW] ? '0 : entries_next[LbaW-1:0];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      l2p_entry_t entry;
      entry = l2p_entry_t'(r_i.data[lane*EntryW+:EntryW]);
      r_beat.sb[lane] = entry.block;
      r_beat.counted[lane] = (entry != L2pUnmapped) && (entry != L2pLost) &&
                             (entries_left_q > LbaW'(lane));
    end
  end

  // Hold the read data while the beat buffer is full, which only the count reads then
  assign r_ready_o = beat_room;

  mdn_fifo #(
      .Width($bits(count_beat_t)),
      .Depth(BurstBeats)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_i),
      .push_ready_o(beat_room),
      .push_data_i (r_beat),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat),
      .count_o     (unused_beat_count)
  );

  // Match the beat's remaining lanes with the superblock being added up
  assign pending = beat_valid ? (beat.counted & ~done_q) : '0;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_match
    assign match[lane] = pending[lane] && acc_valid_q && !acc_count_q[ValidCountW-1] &&
                         (beat.sb[lane] == acc_sb_q);
  end

  assign miss = pending & ~match;
  assign miss_first = miss & (~miss + 1'b1);

  always_comb begin
    miss_sb = '0;
    match_count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (miss_first[lane]) begin
        miss_sb = beat.sb[lane];
      end
      match_count = match_count + LaneCountW'(match[lane]);
    end
  end

  // Add the matches in one step. A miss hands the sum on and starts the next superblock, so a
  // table written in runs is counted at up to one beat a cycle.
  assign acc_sum = acc_count_q + ValidCountW'(match_count);
  assign out_free = !out_valid_q || vc_ready_i;
  assign step = beat_valid && ((miss == '0) || !acc_valid_q || out_free);
  assign beat_pop = step && ((miss & ~miss_first) == '0);
  assign input_done = (beats_left_q == '0) && (bursts_out_q == '0) && !beat_valid;
  assign flush = input_done && acc_valid_q && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_sb_q <= '0;
      acc_count_q <= '0;
      done_q <= '0;
    end else if (start_i) begin
      acc_valid_q <= 1'b0;
      done_q <= '0;
    end else if (step) begin
      done_q <= beat_pop ? '0 : (done_q | match | miss_first);
      if (miss != '0) begin
        acc_valid_q <= 1'b1;
        acc_sb_q <= miss_sb;
        acc_count_q <= ValidCountW'(1);
      end else begin
        acc_count_q <= acc_sum;
      end
    end else if (flush) begin
      acc_valid_q <= 1'b0;
    end
  end

  // Hand on the finished sum of one superblock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_sb_q <= '0;
      out_count_q <= '0;
    end else if ((step && (miss != '0) && acc_valid_q) || flush) begin
      out_valid_q <= 1'b1;
      out_sb_q <= acc_sb_q;
      out_count_q <= acc_sum;
    end else if (vc_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign vc_valid_o = out_valid_q;
  assign vc_sb_o = out_sb_q;
  assign vc_delta_o = DeltaW'(out_count_q);
  assign busy_o = busy_q;

  logic unused_r;
  assign unused_r = ^{unused_beat_count, r_i.id, r_i.resp};

  `MDN_ASSERT_INIT(mdn_meta_count_lanes, Lanes == 4)
  `MDN_ASSERT(mdn_meta_count_room, r_valid_i |-> (bursts_out_q != '0) && beat_room)
  `MDN_ASSERT(mdn_meta_count_bursts, bursts_out_q <= BurstCountW'(MaxBursts))
  `MDN_ASSERT(mdn_meta_count_block_range,
              vc_valid_o |-> {1'b0, vc_sb_o} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT(mdn_meta_count_positive, vc_valid_o |-> (out_count_q != '0))
  `MDN_ASSERT(mdn_meta_count_acc_range,
              acc_valid_q |-> {1'b0, acc_sb_q} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT_HANDSHAKE(mdn_meta_count_vc, vc_valid_o, vc_ready_i, {vc_sb_o, vc_delta_o})
  `MDN_COVER(mdn_meta_count_cover_full, bursts_out_q == BurstCountW'(MaxBursts))
  `MDN_COVER(mdn_meta_count_cover_four, step && (match_count == LaneCountW'(Lanes)))

endmodule
