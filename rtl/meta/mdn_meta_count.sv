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
    input  logic     r_valid_i,
    input  axi_r_t   r_i,

    // Increments of the superblocks that the entries name
    output logic       vc_valid_o,
    input  logic       vc_ready_i,
    output vc_change_t vc_o
);

  localparam int unsigned EntriesPerBeat = AxiDataW / EntryW;
  localparam int unsigned BeatIdxW = LbaW;
  localparam int unsigned BurstBeats = 8;
  localparam int unsigned LaneW = $clog2(EntriesPerBeat);

  logic busy_q;
  logic burst_out_q;
  logic [BeatIdxW-1:0] beats_total;
  logic [BeatIdxW-1:0] beats_left_q;
  logic [AxiAddrW-1:0] next_addr_q;
  logic [AxiLenW-1:0] burst_len;
  logic [LbaW-1:0] lba_q;
  logic [LaneW-1:0] lane_q;
  logic beat_valid;
  logic [AxiDataW-1:0] beat;
  logic beat_pop;
  logic beat_room;
  logic [$clog2(BurstBeats+1)-1:0] beat_count;
  l2p_entry_t entry;
  logic entry_mapped;
  logic entry_in_range;
  logic entry_step;

  // Beats of the table, rounded up to whole beats
  assign beats_total = BeatIdxW'(({1'b0, capacity_i} + (LbaW + 1)'(EntriesPerBeat - 1)) >> LaneW);
  assign burst_len = (beats_left_q < BeatIdxW'(BurstBeats)) ? AxiLenW'(beats_left_q - 1'b1) :
                                                                AxiLenW'(BurstBeats - 1);

  // Read one burst at a time, and only into an empty buffer, so every beat has its room
  assign ar_want_o = busy_q && !burst_out_q && !beat_valid && (beats_left_q != '0);
  assign ar_o = '{id: RidImage, addr: next_addr_q, len: burst_len};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      burst_out_q <= 1'b0;
      beats_left_q <= '0;
      next_addr_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      burst_out_q <= 1'b0;
      beats_left_q <= beats_total;
      next_addr_q <= l2p_base_i;
    end else begin
      if (ar_taken_i) begin
        burst_out_q  <= 1'b1;
        beats_left_q <= beats_left_q - BeatIdxW'(burst_len) - 1'b1;
        next_addr_q  <= next_addr_q + AxiAddrW'({burst_len, 4'd0}) + AxiAddrW'(16);
      end
      if (r_valid_i && r_i.last) begin
        burst_out_q <= 1'b0;
      end
      if (busy_q && (beats_left_q == '0) && !burst_out_q && !beat_valid) begin
        busy_q <= 1'b0;
      end
    end
  end

  mdn_fifo #(
      .Width(AxiDataW),
      .Depth(BurstBeats)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_i),
      .push_ready_o(beat_room),
      .push_data_i (r_i.data),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat),
      .count_o     (beat_count)
  );

  // Hand on one entry a cycle, passing over unmapped and lost entries and those past the capacity
  always_comb begin
    entry = l2p_entry_t'(beat[EntryW-1:0]);
    for (int unsigned lane = 1; lane < EntriesPerBeat; lane++) begin
      if (lane_q == LaneW'(lane)) begin
        entry = l2p_entry_t'(beat[lane*EntryW+:EntryW]);
      end
    end
  end

  assign entry_mapped = (entry != L2pUnmapped) && (entry != L2pLost);
  assign entry_in_range = (lba_q < capacity_i);
  assign vc_valid_o = beat_valid && entry_mapped && entry_in_range;
  assign vc_o = '{old_mapped: 1'b0, old_sb: '0, new_mapped: 1'b1, new_sb: entry.block};
  assign entry_step = beat_valid && (!vc_valid_o || vc_ready_i);
  assign beat_pop = entry_step && (lane_q == LaneW'(EntriesPerBeat - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= '0;
      lba_q  <= '0;
    end else if (start_i) begin
      lane_q <= '0;
      lba_q  <= '0;
    end else if (entry_step) begin
      lane_q <= lane_q + 1'b1;
      lba_q  <= lba_q + 1'b1;
    end
  end

  assign busy_o = busy_q;

  logic unused_count;
  assign unused_count = ^{beat_count, r_i.id, r_i.resp};

  `MDN_ASSERT_INIT(mdn_meta_count_lanes, EntriesPerBeat == 4)
  `MDN_ASSERT(mdn_meta_count_room, r_valid_i |-> burst_out_q && beat_room)
  `MDN_ASSERT(mdn_meta_count_block_range,
              vc_valid_o |-> {1'b0, entry.block} < (BlockW + 1)'(NumBlocks))
  `MDN_ASSERT_HANDSHAKE(mdn_meta_count_vc, vc_valid_o, vc_ready_i, vc_o)

endmodule
