// Front end routing of searched units

`include "mdn_assert.svh"

module mdn_front_route
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Units in stages S and C
    input  logic        s_valid_i,
    input  unit_kind_e  s_kind_i,
    input  logic        c_valid_i,
    input  split_unit_t c_i,
    output logic        c_fire_o,

    // Window and write queue search results
    input logic               win_hit_i,
    input logic               win_hit_trim_i,
    input logic [HandleW-1:0] win_hit_handle_i,
    input logic               win_blocked_i,
    input logic               write_queue_hit_i,
    input logic               write_queue_hit_trim_i,
    input logic [HandleW-1:0] write_queue_hit_base_i,

    // Trims released by the window
    input  logic               park_valid_i,
    input  logic [WinIdxW-1:0] park_idx_i,
    input  logic [   LbaW-1:0] park_lba_i,
    input  logic [   TagW-1:0] park_tag_i,
    output logic               park_take_o,

    // Stamps of reads accepted but not yet through stage C
    input  logic              read_accept_i,
    input  logic [StampW-1:0] stamp_next_i,
    output logic [StampW-1:0] stamp_lookup_o,

    // Read hits to the tag pipeline
    output logic      hit_queue_valid_o,
    input  logic      hit_queue_pop_i,
    output rd_event_t hit_queue_head_o,

    // Lookups in flight
    input  logic lookup_free_i,
    output logic lookup_alloc_o,

    // Lookups and trims to the map cache
    output logic                   map_req_valid_o,
    input  logic                   map_req_ready_i,
    output map_req_t               map_req_o,
    input  logic                   trim_cpl_ready_i,
    output logic                   trim_accept_o,
    output logic     [WinIdxW-1:0] trim_accept_idx_o,
    output logic     [   TagW-1:0] trim_tag_o,
    output logic                   map_queue_valid_o,

    // Write units and flush markers to the allocator
    output logic                   wr_unit_valid_o,
    input  logic                   wr_unit_ready_i,
    output wr_unit_t               wr_unit_o,
    input  logic                   win_wait_i,
    output logic     [WinIdxW-1:0] wait_idx_o,
    output logic                   wr_queue_valid_o,
    output logic                   wr_credit_o
);

  localparam int unsigned MapCountW = $clog2(MapQueueDepth + 1);
  localparam int unsigned LookupStampDepth = 8;
  localparam int unsigned WrCountW = $clog2(WrQueueDepth + 1);
  localparam int unsigned HitCountW = $clog2(HitQueueDepth + 1);

  logic c_fire;
  logic lookup_stamp_ready;
  logic lookup_stamp_valid;
  logic [StampW-1:0] lookup_stamp_head;
  logic [$clog2(LookupStampDepth+1)-1:0] lookup_stamp_count_unused;
  logic first_read_fire;
  logic [StampW-1:0] stamp_lookup_q;
  logic [HitCountW-1:0] hit_queue_count_unused;
  wr_unit_t wr_queue_head;

  logic hit_queue_push;
  logic hit_queue_ready;
  rd_event_t hit_event;
  logic map_queue_push;
  logic map_queue_ready;
  map_entry_t map_queue_entry;
  logic c_map_ok;
  map_entry_t c_map_entry;
  logic wr_queue_push;
  logic wr_queue_ready;
  wr_unit_t wr_queue_entry;
  logic c_wants_hit;
  logic c_wants_map;
  logic c_wants_wr;
  logic c_lookup;
  logic c_room;
  logic c_hit;
  logic [HandleW-1:0] write_queue_hit_handle;
  logic map_queue_valid;
  map_entry_t map_queue_head;
  logic [MapCountW-1:0] map_queue_count_unused;
  logic map_accept;
  logic trim_accept;
  logic [WinIdxW-1:0] trim_accept_idx;
  logic park_take;
  logic wr_queue_valid;
  logic wr_credit;

  // A hit in the write queue is younger than any hit in the window
  assign c_hit = win_hit_i || write_queue_hit_i;
  assign c_wants_hit = (c_i.kind == UK_READ) && c_hit;
  assign c_lookup = (c_i.kind == UK_READ) && !c_hit;
  assign c_wants_map = c_lookup || ((c_i.kind == UK_TRIM) && !win_blocked_i);
  assign c_wants_wr = (c_i.kind == UK_WRITE) || (c_i.kind == UK_FLUSH);

  // Released trims take the map queue ahead of the search stage
  assign park_take = park_valid_i && map_queue_ready;
  assign c_map_ok = map_queue_ready && !park_valid_i;

  // Decide on the unit kind alone, so the window pick stays off the stall path
  always_comb begin
    case (c_i.kind)
      UK_READ: c_room = hit_queue_ready && c_map_ok && lookup_free_i;
      UK_TRIM: c_room = c_map_ok;
      default: c_room = wr_queue_ready;
    endcase
  end

  assign c_fire = c_valid_i && c_room;

  // Stamps of reads accepted but not yet through stage C
  // The erase fence waits only for reads that may have looked up an address, so a read held in
  // stage C behind a write that waits for the allocator cannot hold an erase that frees space.
  assign first_read_fire = c_fire && (c_i.kind == UK_READ) && (c_i.unit == '0);

  mdn_fifo #(
      .Width(StampW),
      .Depth(LookupStampDepth)
  ) u_lookup_stamps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_accept_i),
      .push_ready_o(lookup_stamp_ready),
      .push_data_i (stamp_next_i),
      .pop_valid_o (lookup_stamp_valid),
      .pop_ready_i (first_read_fire),
      .pop_data_o  (lookup_stamp_head),
      .count_o     (lookup_stamp_count_unused)
  );

  // Publish the oldest read not yet looked up, or the next stamp when every read has been
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_lookup_q <= '0;
    end else begin
      stamp_lookup_q <= lookup_stamp_valid ? lookup_stamp_head : stamp_next_i;
    end
  end

  assign stamp_lookup_o = stamp_lookup_q;

  // Form the handle of a queued write from its first handle less its first LBA
  assign write_queue_hit_handle = write_queue_hit_base_i + c_i.lba[HandleW-1:0];

  always_comb begin
    hit_event = '0;
    hit_event.tag = c_i.tag;
    hit_event.unit = c_i.unit;
    if (write_queue_hit_i) begin
      hit_event.loc = write_queue_hit_trim_i ? LOC_UNMAPPED : LOC_WRITE;
      hit_event.handle = write_queue_hit_trim_i ? '0 : write_queue_hit_handle;
    end else begin
      hit_event.loc = win_hit_trim_i ? LOC_UNMAPPED : LOC_WRITE;
      hit_event.handle = win_hit_trim_i ? '0 : win_hit_handle_i;
    end
  end

  always_comb begin
    c_map_entry.trim = (c_i.kind == UK_TRIM);
    c_map_entry.lba  = c_i.lba;
    if (c_i.kind == UK_TRIM) begin
      c_map_entry.ctx = {c_i.tag, TrimCtxPadW'(0), c_i.win};
    end else begin
      c_map_entry.ctx = {c_i.tag, c_i.unit};
    end
  end

  always_comb begin
    map_queue_entry = c_map_entry;
    if (park_take) begin
      map_queue_entry.trim = 1'b1;
      map_queue_entry.lba  = park_lba_i;
      map_queue_entry.ctx  = {park_tag_i, TrimCtxPadW'(0), park_idx_i};
    end
  end

  assign map_queue_push = park_take || (c_fire && c_wants_map);
  assign hit_queue_push = c_fire && c_wants_hit;

  always_comb begin
    wr_queue_entry = '0;
    wr_queue_entry.tag = c_i.tag;
    if (c_i.kind == UK_FLUSH) begin
      wr_queue_entry.kind = WU_FLUSH;
    end else begin
      wr_queue_entry.kind = WU_DATA;
      wr_queue_entry.lba = c_i.lba;
      wr_queue_entry.handle = c_i.handle;
      wr_queue_entry.win = c_i.win;
    end
  end

  assign wr_queue_push = c_fire && c_wants_wr;

  mdn_fifo #(
      .Width($bits(map_entry_t)),
      .Depth(MapQueueDepth)
  ) u_map_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(map_queue_push),
      .push_ready_o(map_queue_ready),
      .push_data_i (map_queue_entry),
      .pop_valid_o (map_queue_valid),
      .pop_ready_i (map_accept),
      .pop_data_o  (map_queue_head),
      .count_o     (map_queue_count_unused)
  );

  // A trim is offered only while its completion has room
  assign map_req_valid_o = map_queue_valid && (!map_queue_head.trim || trim_cpl_ready_i);

  always_comb begin
    map_req_o = '0;
    map_req_o.op = map_queue_head.trim ? MAP_UPDATE : MAP_LOOKUP;
    map_req_o.src = MSRC_FRONT;
    map_req_o.ctx = map_queue_head.ctx;
    map_req_o.lba = map_queue_head.lba;
    map_req_o.new_entry = map_queue_head.trim ? L2pUnmapped : '0;
  end
  assign map_accept = map_req_valid_o && map_req_ready_i;

  // A trim unit leaves the window when its update is accepted
  assign trim_accept = map_accept && map_queue_head.trim;
  assign trim_accept_idx = map_queue_head.ctx[WinIdxW-1:0];

  mdn_fifo #(
      .Width($bits(rd_event_t)),
      .Depth(HitQueueDepth)
  ) u_hit_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hit_queue_push),
      .push_ready_o(hit_queue_ready),
      .push_data_i (hit_event),
      .pop_valid_o (hit_queue_valid_o),
      .pop_ready_i (hit_queue_pop_i),
      .pop_data_o  (hit_queue_head_o),
      .count_o     (hit_queue_count_unused)
  );

  logic [WrCountW-1:0] wr_queue_count;
  logic [1:0] wr_units_ahead;

  // Count write units and flush markers in stages S and C
  assign wr_units_ahead = 2'(s_valid_i && ((s_kind_i == UK_WRITE) || (s_kind_i == UK_FLUSH))) +
      2'(c_valid_i && c_wants_wr);
  assign wr_credit = (32'(wr_queue_count) + 32'(wr_units_ahead)) < WrQueueDepth;

  mdn_fifo #(
      .Width($bits(wr_unit_t)),
      .Depth(WrQueueDepth)
  ) u_wr_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_queue_push),
      .push_ready_o(wr_queue_ready),
      .push_data_i (wr_queue_entry),
      .pop_valid_o (wr_queue_valid),
      .pop_ready_i (wr_unit_valid_o && wr_unit_ready_i),
      .pop_data_o  (wr_queue_head),
      .count_o     (wr_queue_count)
  );

  // A write that follows an older trim of its LBA waits for the trim to leave
  assign wr_unit_valid_o = wr_queue_valid && ((wr_queue_head.kind == WU_FLUSH) || !win_wait_i);
  assign wr_unit_o = wr_queue_head;

  assign c_fire_o = c_fire;
  assign park_take_o = park_take;
  assign lookup_alloc_o = c_fire && c_lookup;
  assign trim_accept_o = trim_accept;
  assign trim_accept_idx_o = trim_accept_idx;
  assign trim_tag_o = map_queue_head.ctx[MapCtxW-1-:TagW];
  assign map_queue_valid_o = map_queue_valid;
  assign wait_idx_o = wr_queue_head.win;
  assign wr_queue_valid_o = wr_queue_valid;
  assign wr_credit_o = wr_credit;

  `MDN_ASSERT_HANDSHAKE(mdn_front_map_req, map_req_valid_o, map_req_ready_i, map_req_o)
  `MDN_ASSERT_HANDSHAKE(mdn_front_wr_unit, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o)
  `MDN_ASSERT(mdn_front_lookup_stamp_room, read_accept_i |-> lookup_stamp_ready)
  `MDN_ASSERT(mdn_front_lookup_stamp_known, first_read_fire |-> lookup_stamp_valid)
  `MDN_ASSERT(mdn_front_wr_credit, c_valid_i && c_wants_wr |-> wr_queue_ready)
  `MDN_ASSERT(mdn_front_route_hit_room, hit_queue_push |-> hit_queue_ready)
  `MDN_ASSERT(mdn_front_route_map_room, map_queue_push |-> map_queue_ready)
  `MDN_COVER(mdn_front_queue_hit_write,
             c_fire && c_wants_hit && write_queue_hit_i && !write_queue_hit_trim_i)
  `MDN_COVER(mdn_front_queue_hit_trim,
             c_fire && c_wants_hit && write_queue_hit_i && write_queue_hit_trim_i)
  `MDN_COVER(mdn_front_trim_parked, park_take)

endmodule
