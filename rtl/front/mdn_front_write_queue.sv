// Front end write queue

`include "mdn_assert.svh"

module mdn_front_write_queue
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Checked writes, trims and flushes from the intake
    input  logic                        push_i,
    output logic                        push_ready_o,
    input  host_cmd_t                   push_cmd_i,
    input  logic      [       LbaW-1:0] push_end_i,
    output logic      [WrCmdCountW-1:0] count_o,
    output logic      [WrCmdCountW-1:0] write_count_o,
    output logic                        overlap_o,

    // Reads and trims taken by the read splitter, and those wholly split
    input logic read_push_i,
    input logic read_done_i,

    // Units of the head command
    output logic        unit_valid_o,
    output split_unit_t unit_o,
    input  logic        unit_fire_i,

    // Range compare at the split, pick in stage S
    input logic            search_load_i,
    input logic            search_read_i,
    input logic [LbaW-1:0] search_lba_i,
    input logic            pick_load_i,

    // Stage C, youngest older command
    output logic               hit_o,
    output logic               hit_trim_o,
    output logic [HandleW-1:0] hit_base_o,

    output logic empty_o
);

  localparam int unsigned Depth = WrCmdDepth;
  localparam logic [WrCmdIdxW-1:0] LastIdx = WrCmdIdxW'(Depth - 1);
  localparam logic [WrCmdCountW-1:0] FullCount = WrCmdCountW'(Depth);
  localparam logic [ReadsAheadW-1:0] MaxReads = ReadsAheadW'(CmdQueueDepth + 1);

  logic [Depth-1:0] valid_q;
  unit_kind_e kind_q[Depth];
  logic [ReadsAheadW-1:0] ahead_q[Depth];
  logic [TagW-1:0] tag_q[Depth];
  logic [LbaW-1:0] first_q[Depth];
  logic [LbaW-1:0] end_q[Depth];
  logic [HandleW-1:0] base_q[Depth];
  logic [WrCmdIdxW-1:0] head_q;
  logic [WrCmdIdxW-1:0] tail_q;
  logic [WrCmdCountW-1:0] used_q;
  logic [WrCmdCountW-1:0] writes_q;
  logic [ReadsAheadW-1:0] reads_q;
  logic [Depth-1:0] match_q;
  logic [WrCmdIdxW-1:0] match_head_q;
  logic hit_q;
  logic hit_trim_q;
  logic [HandleW-1:0] hit_base_q;

  logic split_active;
  split_unit_t split_unit;

  logic push;
  logic pop;
  logic push_write;
  logic pop_write;
  logic split_last;
  logic load;
  logic [WrCmdIdxW-1:0] head_next;
  logic [WrCmdIdxW-1:0] tail_next;
  logic [WrCmdIdxW-1:0] load_idx;
  logic [Depth-1:0] push_vec;
  logic [Depth-1:0] pop_vec;
  logic [Depth-1:0] ranged;
  logic [Depth-1:0] searchable;
  logic [Depth-1:0] after_head;
  logic [Depth-1:0] pick_range;
  logic [Depth-1:0] youngest;
  logic pick_trim;
  logic [HandleW-1:0] pick_base;
  logic tail_matched;
  logic head_next_valid;
  logic head_valid;
  unit_kind_e head_kind;
  logic [ReadsAheadW-1:0] head_ahead;
  unit_kind_e load_kind;
  logic [TagW-1:0] load_tag;
  logic [LbaW-1:0] load_first;
  logic [CountW-1:0] load_end;
  logic [HandleW-1:0] load_base;

  assign head_next = (head_q == LastIdx) ? '0 : head_q + 1'b1;
  assign tail_next = (tail_q == LastIdx) ? '0 : tail_q + 1'b1;

  // Read the entries at the pointers by a full mux, because the ring is not a power of two
  always_comb begin
    tail_matched = 1'b0;
    head_next_valid = 1'b0;
    head_valid = 1'b0;
    head_kind = UK_WRITE;
    head_ahead = '0;
    load_kind = UK_WRITE;
    load_tag = '0;
    load_first = '0;
    load_end = '0;
    load_base = '0;
    for (int i = 0; i < Depth; i++) begin
      if (tail_q == WrCmdIdxW'(i)) begin
        tail_matched = match_q[i];
      end
      if (head_next == WrCmdIdxW'(i)) begin
        head_next_valid = valid_q[i];
      end
      if (head_q == WrCmdIdxW'(i)) begin
        head_valid = valid_q[i];
        head_kind  = kind_q[i];
        head_ahead = ahead_q[i];
      end
      if (load_idx == WrCmdIdxW'(i)) begin
        load_kind  = kind_q[i];
        load_tag   = tag_q[i];
        load_first = first_q[i];
        load_end   = end_q[i][CountW-1:0];
        load_base  = base_q[i];
      end
    end
  end

  // Keep a slot that the read in stage S matched until the read has picked
  assign push_ready_o = (used_q != FullCount) && !tail_matched;
  assign push = push_i && push_ready_o;

  assign pop = unit_fire_i && split_last;
  assign push_write = push && (push_cmd_i.op == HOST_WRITE);
  assign pop_write = pop && (head_kind == UK_WRITE);

  // Load the head, or the entry behind it as the head's last unit leaves
  assign load = split_active ? (pop && head_next_valid) : head_valid;
  assign load_idx = split_active ? head_next : head_q;

  always_comb begin
    push_vec = '0;
    pop_vec  = '0;
    if (push) begin
      push_vec[tail_q] = 1'b1;
    end
    if (pop) begin
      pop_vec[head_q] = 1'b1;
    end
  end

  // A unit leaves only once every read accepted before its command has been split
  assign unit_valid_o = split_active && (head_ahead == '0);
  assign unit_o = split_unit;

  // Pointers, counts and entry control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      used_q   <= '0;
      writes_q <= '0;
      reads_q  <= '0;
      for (int i = 0; i < Depth; i++) begin
        kind_q[i]  <= UK_WRITE;
        ahead_q[i] <= '0;
      end
    end else begin
      valid_q <= (valid_q & ~pop_vec) | push_vec;
      if (push) begin
        tail_q <= tail_next;
      end
      if (pop) begin
        head_q <= head_next;
      end
      if (push && !pop) begin
        used_q <= used_q + 1'b1;
      end else if (pop && !push) begin
        used_q <= used_q - 1'b1;
      end
      if (push_write && !pop_write) begin
        writes_q <= writes_q + 1'b1;
      end else if (pop_write && !push_write) begin
        writes_q <= writes_q - 1'b1;
      end
      if (read_push_i && !read_done_i) begin
        reads_q <= reads_q + 1'b1;
      end else if (read_done_i && !read_push_i) begin
        reads_q <= reads_q - 1'b1;
      end

      // Count down the reads still ahead of each command
      for (int i = 0; i < Depth; i++) begin
        if (push_vec[i]) begin
          kind_q[i]  <= unit_kind_e'(push_cmd_i.op[1:0]);
          ahead_q[i] <= reads_q - ReadsAheadW'(read_done_i);
        end else if (read_done_i && (ahead_q[i] != '0)) begin
          ahead_q[i] <= ahead_q[i] - 1'b1;
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push_vec[i]) begin
        tag_q[i]   <= push_cmd_i.tag;
        first_q[i] <= push_cmd_i.lba;
        end_q[i]   <= push_end_i;
        base_q[i]  <= push_cmd_i.handle - push_cmd_i.lba[HandleW-1:0];
      end
    end
  end

  // Step through the units of the head command. The unit count is the span of the command's
  // range, so the entry keeps no count of its own.
  mdn_front_splitter u_splitter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load),
      .load_kind_i  (load_kind),
      .load_tag_i   (load_tag),
      .load_lba_i   (load_first),
      .load_handle_i(load_base + load_first[HandleW-1:0]),
      .load_count_i (load_end - load_first[CountW-1:0]),
      .active_o     (split_active),
      .last_o       (split_last),
      .unit_o       (split_unit),
      .fire_i       (unit_fire_i)
  );

  // Tell whether the command offered for a push meets a write or trim in the queue
  always_comb begin
    overlap_o = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      overlap_o = overlap_o | (valid_q[i] && (kind_q[i] != UK_FLUSH) &&
                               (push_cmd_i.lba < end_q[i]) && (first_q[i] < push_end_i));
    end
  end

  // Compare the read unit with the range of every older write and trim
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      ranged[i] = (search_lba_i >= first_q[i]) && (search_lba_i < end_q[i]);
      searchable[i] = valid_q[i] && (kind_q[i] != UK_FLUSH) && (ahead_q[i] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
      match_head_q <= '0;
    end else if (search_load_i) begin
      match_q <= search_read_i ? (ranged & searchable) : '0;
      match_head_q <= head_q;
    end else if (pick_load_i) begin
      match_q <= '0;
    end
  end

  // Pick the youngest match in stage S. Entries are pushed in ring order, so the youngest is the
  // last match counted from the head at the search. That head is kept because an entry matched
  // at the search can leave the head before the pick, and its slot is not reused meanwhile.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      after_head[i] = (WrCmdIdxW'(i) >= match_head_q);
    end
  end

  assign pick_range = ((match_q & ~after_head) != '0) ? (match_q & ~after_head) : match_q;

  always_comb begin
    youngest = '0;
    for (int i = 0; i < Depth; i++) begin
      if (pick_range[i]) begin
        youngest = '0;
        youngest[i] = 1'b1;
      end
    end
  end

  always_comb begin
    pick_trim = 1'b0;
    pick_base = '0;
    for (int i = 0; i < Depth; i++) begin
      if (youngest[i]) begin
        pick_trim = pick_trim | (kind_q[i] == UK_TRIM);
        pick_base = pick_base | base_q[i];
      end
    end
  end

  // Hand the pick to stage C as a copy, so the entry may leave meanwhile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
      hit_trim_q <= 1'b0;
      hit_base_q <= '0;
    end else if (pick_load_i) begin
      hit_q <= |match_q;
      hit_trim_q <= pick_trim;
      hit_base_q <= pick_base;
    end
  end

  assign hit_o = hit_q;
  assign hit_trim_o = hit_trim_q;
  assign hit_base_o = hit_base_q;
  assign count_o = used_q;
  assign write_count_o = writes_q;
  assign empty_o = (used_q == '0) && !split_active;

  `MDN_ASSERT_HANDSHAKE(mdn_front_write_queue_unit, unit_valid_o, unit_fire_i, unit_o)
  `MDN_ASSERT(mdn_front_write_queue_push_room, push_i |-> push_ready_o)
  `MDN_ASSERT(mdn_front_write_queue_fire_valid, unit_fire_i |-> unit_valid_o)
  `MDN_ASSERT(mdn_front_write_queue_used, $countones(valid_q) == 32'(used_q))
  `MDN_ASSERT(mdn_front_write_queue_writes, writes_q <= used_q)
  `MDN_ASSERT(mdn_front_write_queue_write_room, push_write |-> writes_q < WrCmdCountW'(WrCmdWrites))
  `MDN_ASSERT(mdn_front_write_queue_head_live, split_active |-> valid_q[head_q])
  `MDN_ASSERT(
      mdn_front_write_queue_span,
      push && (push_cmd_i.op != HOST_FLUSH) |-> CountW'(push_end_i - push_cmd_i.lba) == push_cmd_i.count)
  `MDN_ASSERT(mdn_front_write_queue_reads, read_push_i && !read_done_i |-> reads_q != MaxReads)
  `MDN_ASSERT(mdn_front_write_queue_read_done, read_done_i |-> reads_q != '0)
  `MDN_ASSERT(mdn_front_write_queue_pick_onehot, $onehot0(youngest))
  `MDN_ASSERT(mdn_front_write_queue_search_one, !(search_load_i && unit_fire_i && search_read_i))
  `MDN_COVER(mdn_front_write_queue_full, used_q == FullCount)
  `MDN_COVER(mdn_front_write_queue_writes_full, writes_q == WrCmdCountW'(WrCmdWrites))
  `MDN_COVER(mdn_front_write_queue_hit, pick_load_i && (|match_q))
  `MDN_COVER(mdn_front_write_queue_hit_two, pick_load_i && !$onehot0(match_q))
  `MDN_COVER(mdn_front_write_queue_slot_kept, (used_q != FullCount) && match_q[tail_q])
  `MDN_COVER(mdn_front_write_queue_younger_skipped,
             search_load_i && search_read_i && |(ranged & valid_q & ~searchable))

endmodule
