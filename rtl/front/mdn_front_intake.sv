// Front end command intake

`include "mdn_assert.svh"

module mdn_front_intake
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            enable_i,
    input logic [LbaW-1:0] capacity_i,

    // Host writes that wait while GC has no victim that gains space
    input logic no_space_i,

    // Host command port
    input  logic      host_cmd_valid_i,
    output logic      host_cmd_ready_o,
    input  host_cmd_t host_cmd_i,

    // Checked reads toward the read splitter
    output logic      cmd_valid_o,
    input  logic      cmd_pop_i,
    output host_cmd_t cmd_o,

    // Checked writes, flushes and trims behind a queued write toward the write queue
    output logic                        write_cmd_push_o,
    input  logic                        write_cmd_ready_i,
    output host_cmd_t                   write_cmd_o,
    output logic      [       LbaW-1:0] write_cmd_end_o,
    input  logic      [WrCmdCountW-1:0] write_cmd_count_i,
    input  logic      [WrCmdCountW-1:0] queued_writes_i,
    input  logic                        write_overlap_i,

    // Unit counter of a multi-unit command
    input  logic [SlotCountW-1:0] slot_free_count_i,
    output logic                  slot_alloc_o,
    output logic [    CountW-1:0] slot_count_o,

    // Tag table word of a read or a write
    input  logic                table_busy_i,
    output logic                table_hold_o,
    output logic                table_we_o,
    output logic [    TagW-1:0] table_tag_o,
    output logic [TagWordW-1:0] table_wdata_o,

    // Rejected commands
    output logic             err_push_o,
    input  logic             err_ready_i,
    output err_cpl_t         err_cpl_o,
    output err_code_e        err_code_o,
    output logic      [31:0] err_info_o,

    // Command completions taken by the host
    input logic                 tag_free_i,
    input logic [     TagW-1:0] tag_free_tag_i,
    input logic                 stamp_free_i,
    input logic [StampIdxW-1:0] stamp_free_idx_i,

    // Read stamps
    output logic [StampW-1:0] stamp_next_o,
    output logic [StampW-1:0] stamp_oldest_o,
    output logic [StampW-1:0] fence_stamp_o,
    output logic              read_accept_o,
    output logic              read_path_o,

    output logic empty_o
);

  localparam int unsigned SumW = LbaW + 1;
  localparam int unsigned InflightW = $clog2(NumTags + 1);
  localparam int unsigned CmdCountW = $clog2(CmdQueueDepth + 1);
  localparam logic [2:0] LastOp = 3'(HOST_FLUSH);
  localparam int unsigned NoSpaceHold = 64;
  localparam int unsigned NoSpaceHoldW = $clog2(NoSpaceHold);

  logic active_q;
  logic no_space_q;
  logic [NoSpaceHoldW-1:0] no_space_hold_q;
  logic a_valid_q;
  logic a_no_space_q;
  host_cmd_t a_cmd_q;
  logic b_valid_q;
  logic b_no_space_q;
  host_cmd_t b_cmd_q;
  logic [SumW-1:0] b_sum_q;
  logic [NumTags-1:0] inflight_q;
  logic [InflightW-1:0] inflight_count_q;

  logic cmd_accept;
  logic a_move;
  logic b_fire;
  logic b_accept;
  logic b_error;
  tag_word_t read_word;
  tag_left_t write_word;
  logic b_read;
  logic b_write;
  logic b_table;
  logic b_units;
  logic b_need_slot;
  logic offer_need_slot;
  logic slot_room;
  host_status_e b_status;
  logic cmdq_ready;
  logic dest_ready;
  logic b_wpath;
  logic b_rpath;
  logic b_queued;
  logic queue_room;
  logic write_room;
  logic offer_queued;
  logic offer_fits;
  logic offer_reject;
  logic span_full;
  logic settled;
  logic [StampIdxW-1:0] stamp_take;
  logic [CmdCountW-1:0] cmdq_count_unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Take the want of space only once it has held for NoSpaceHold cycles in a row. GC can flag
  // it in the cycle before an erase raises the free count, and a write rejected then would
  // have found room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_space_q <= 1'b0;
      no_space_hold_q <= '0;
    end else if (!no_space_i) begin
      no_space_q <= 1'b0;
      no_space_hold_q <= '0;
    end else if (no_space_hold_q == NoSpaceHoldW'(NoSpaceHold - 1)) begin
      no_space_q <= 1'b1;
    end else begin
      no_space_hold_q <= no_space_hold_q + 1'b1;
    end
  end

  // Hold a command at the port that would find no free counter in stage B.
  // The command in B may still take a counter, so it counts against the free ones.
  assign offer_need_slot = needs_counter(host_cmd_i.op, host_cmd_i.count);
  assign slot_room = slot_free_count_i > SlotCountW'(b_valid_q && b_need_slot);

  // Hold a write or flush at the port while the write queue has no entry for it, counting a
  // command in B that may be on its way there, so that neither waits in B in front of a read.
  // Reads and trims are taken whatever the queue holds. A trim that must join a full queue
  // waits in B, which the entries kept from writes make rare.
  assign queue_room = (32'(write_cmd_count_i) + 32'(b_valid_q && b_queued && !b_no_space_q)) <
      WrCmdDepth;
  assign write_room = (32'(queued_writes_i) + 32'(b_valid_q && b_write && !b_no_space_q)) <
      WrCmdWrites;
  assign offer_queued = (host_cmd_i.op == HOST_WRITE) || (host_cmd_i.op == HOST_FLUSH);
  assign offer_fits = (!offer_queued || queue_room) && ((host_cmd_i.op != HOST_WRITE) || write_room);

  // Take a write or flush that finds no room while host writes wait for space that GC cannot
  // make, and reject it in B. Holding it would also hold the trims behind it that make space.
  assign offer_reject = offer_queued && !offer_fits;

  // Take at most one command every second cycle
  assign host_cmd_ready_o = active_q && enable_i && !a_valid_q && (!offer_need_slot || slot_room) &&
      (offer_fits || no_space_q);
  assign cmd_accept = host_cmd_valid_i && host_cmd_ready_o;
  assign a_move = a_valid_q && (!b_valid_q || b_fire);

  // Add the count in A, check in B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q    <= 1'b0;
      a_no_space_q <= 1'b0;
      a_cmd_q      <= '0;
      b_valid_q    <= 1'b0;
      b_no_space_q <= 1'b0;
      b_cmd_q      <= '0;
      b_sum_q      <= '0;
    end else begin
      if (cmd_accept) begin
        a_valid_q    <= 1'b1;
        a_no_space_q <= offer_reject;
        a_cmd_q      <= host_cmd_i;
      end else if (a_move) begin
        a_valid_q <= 1'b0;
      end
      if (a_move) begin
        b_valid_q    <= 1'b1;
        b_no_space_q <= a_no_space_q;
        b_cmd_q      <= a_cmd_q;
        b_sum_q      <= SumW'(a_cmd_q.lba) + SumW'(a_cmd_q.count);
      end else if (b_fire) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Check in priority order: op, tag, count, range, space
  assign b_units = (b_cmd_q.op == HOST_READ) || (b_cmd_q.op == HOST_WRITE) ||
      (b_cmd_q.op == HOST_TRIM);
  assign b_read = (b_cmd_q.op == HOST_READ);
  assign b_write = (b_cmd_q.op == HOST_WRITE);
  assign b_table = b_read || b_write;
  assign b_queued = b_write || (b_cmd_q.op == HOST_TRIM) || (b_cmd_q.op == HOST_FLUSH);

  // A trim follows a write or trim of its LBAs that is still queued, and otherwise goes with
  // the reads, so that it never waits behind a write of other LBAs
  assign b_wpath = b_write || (b_cmd_q.op == HOST_FLUSH) ||
      ((b_cmd_q.op == HOST_TRIM) && write_overlap_i);
  assign b_rpath = b_read || ((b_cmd_q.op == HOST_TRIM) && !write_overlap_i);
  assign b_need_slot = needs_counter(b_cmd_q.op, b_cmd_q.count);

  always_comb begin
    if (3'(b_cmd_q.op) > LastOp) begin
      b_status = HST_BAD_OP;
    end else if (inflight_q[b_cmd_q.tag]) begin
      b_status = HST_TAG_BUSY;
    end else if (b_units && (b_cmd_q.count == '0)) begin
      b_status = HST_ZERO_COUNT;
    end else if (b_units && (b_sum_q > SumW'(capacity_i))) begin
      b_status = HST_RANGE;
    end else if (b_no_space_q) begin
      b_status = HST_NO_SPACE;
    end else begin
      b_status = HST_OK;
    end
  end

  // Every read takes a stamp, also a rejected one, and holds it until its completion.
  // A read or write waits while the tag pipeline writes a count back to the table.
  assign b_error = (b_status != HST_OK);
  assign dest_ready = b_rpath ? cmdq_ready : write_cmd_ready_i;
  assign b_fire = b_valid_q && (!b_read || !span_full) && !(b_table && table_busy_i) &&
      (b_error ? err_ready_i : dest_ready);
  assign b_accept = b_fire && !b_error;

  assign slot_alloc_o = b_accept && b_need_slot;
  assign read_accept_o = b_accept && b_read;
  assign read_path_o = b_accept && b_rpath;
  assign slot_count_o = b_cmd_q.count;

  // Hold the table port for a read or write in B that has room to go, before its checks
  // settle. A read that cannot go must not hold it, or it would wait on the completions
  // behind it.
  assign table_hold_o = b_valid_q && b_table && (!b_read || !span_full) && dest_ready;
  assign table_we_o = b_accept && b_table;
  assign table_tag_o = b_cmd_q.tag;

  // Store the first handle and stamp of a read, the unit count of a write
  always_comb begin
    read_word = '0;
    read_word.stamp = stamp_take;
    read_word.handle = b_cmd_q.handle;
    write_word = '0;
    write_word.left = b_cmd_q.count;
    table_wdata_o = b_read ? read_word : write_word;
  end

  assign err_push_o = b_fire && b_error;
  assign err_cpl_o  = '{tag: b_cmd_q.tag, status: b_status, read: b_read, stamp: stamp_take};

  always_comb begin
    case (b_status)
      HST_RANGE: err_code_o = ERR_HOST_RANGE;
      HST_ZERO_COUNT: err_code_o = ERR_HOST_COUNT;
      HST_TAG_BUSY: err_code_o = ERR_HOST_TAG;
      HST_NO_SPACE: err_code_o = ERR_HOST_NO_SPACE;
      default: err_code_o = ERR_HOST_OP;
    endcase
  end

  assign err_info_o = {5'h00, 3'(b_cmd_q.op), b_cmd_q.tag, b_cmd_q.count};

  mdn_fifo #(
      .Width($bits(host_cmd_t)),
      .Depth(CmdQueueDepth)
  ) u_cmd_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b_accept && b_rpath),
      .push_ready_o(cmdq_ready),
      .push_data_i (b_cmd_q),
      .pop_valid_o (cmd_valid_o),
      .pop_ready_i (cmd_pop_i),
      .pop_data_o  (cmd_o),
      .count_o     (cmdq_count_unused)
  );

  assign write_cmd_push_o = b_accept && b_wpath;
  assign write_cmd_o = b_cmd_q;
  assign write_cmd_end_o = b_sum_q[LbaW-1:0];

  // Tags in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      inflight_count_q <= '0;
    end else begin
      for (int i = 0; i < NumTags; i++) begin
        if (b_accept && (b_cmd_q.tag == TagW'(i))) begin
          inflight_q[i] <= 1'b1;
        end else if (tag_free_i && (tag_free_tag_i == TagW'(i))) begin
          inflight_q[i] <= 1'b0;
        end
      end
      if (b_accept && !tag_free_i) begin
        inflight_count_q <= inflight_count_q + 1'b1;
      end else if (!b_accept && tag_free_i) begin
        inflight_count_q <= inflight_count_q - 1'b1;
      end
    end
  end

  mdn_front_stamps u_stamps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (b_fire && b_read),
      .stamp_o       (stamp_take),
      .span_full_o   (span_full),
      .clear_i       (stamp_free_i),
      .clear_idx_i   (stamp_free_idx_i),
      .stamp_next_o  (stamp_next_o),
      .stamp_oldest_o(stamp_oldest_o),
      .settled_o     (settled)
  );

  // Reads already accepted but not yet stamped take the next stamps
  assign fence_stamp_o = stamp_next_o + StampW'(a_valid_q && (a_cmd_q.op == HOST_READ)) +
      StampW'(b_valid_q && b_read);

  assign empty_o = !cmd_accept && !a_valid_q && !b_valid_q && !cmd_valid_o &&
      (inflight_count_q == '0) && settled;

  `MDN_ASSERT_HANDSHAKE(mdn_front_intake_cmd, host_cmd_valid_i, host_cmd_ready_o, host_cmd_i)
  `MDN_ASSERT_KNOWN(mdn_front_intake_valid_known, host_cmd_valid_i)
  `MDN_ASSERT(mdn_front_intake_rate, cmd_accept |=> !host_cmd_ready_o)
  `MDN_ASSERT(mdn_front_intake_tag_free, tag_free_i |-> inflight_q[tag_free_tag_i])
  `MDN_ASSERT(mdn_front_intake_count, inflight_count_q <= InflightW'(NumTags))
  `MDN_ASSERT(mdn_front_intake_free_other, tag_free_i && b_accept |-> tag_free_tag_i != b_cmd_q.tag)
  `MDN_ASSERT(mdn_front_intake_slot_ready, b_valid_q && b_need_slot |-> slot_free_count_i != '0)
  `MDN_ASSERT(mdn_front_intake_table_free, table_we_o |-> !table_busy_i)
  `MDN_ASSERT(mdn_front_intake_write_push, write_cmd_push_o |-> write_cmd_ready_i)
  `MDN_ASSERT(mdn_front_intake_no_space_taken, cmd_accept && offer_reject |-> no_space_q)
  `MDN_ASSERT(mdn_front_intake_no_space_held,
              no_space_q |-> $past(no_space_i)
              && (no_space_hold_q == NoSpaceHoldW'(NoSpaceHold - 1)))
  `MDN_ASSERT(
      mdn_front_intake_no_space_kind,
      b_valid_q && b_no_space_q |-> (b_cmd_q.op == HOST_WRITE) || (b_cmd_q.op == HOST_FLUSH))
  `MDN_ASSERT(mdn_front_intake_no_space_rejected, b_fire && b_no_space_q |-> b_error)
  `MDN_COVER(mdn_front_intake_write_full, host_cmd_valid_i && !a_valid_q && !queue_room)
  `MDN_COVER(mdn_front_intake_writes_held,
             host_cmd_valid_i && !a_valid_q && queue_room && !write_room)
  `MDN_COVER(mdn_front_intake_trim_past_full,
             cmd_accept && (host_cmd_i.op == HOST_TRIM) && !queue_room)
  `MDN_COVER(mdn_front_intake_slot_held, host_cmd_valid_i && offer_need_slot && !slot_room)
  `MDN_COVER(mdn_front_intake_slot_bypass,
             cmd_accept && !offer_need_slot && (slot_free_count_i == '0))
  `MDN_COVER(mdn_front_intake_span_full, b_valid_q && b_read && span_full)
  `MDN_COVER(mdn_front_intake_reject, err_push_o)
  `MDN_COVER(mdn_front_intake_no_space_write,
             cmd_accept && offer_reject && (host_cmd_i.op == HOST_WRITE))
  `MDN_COVER(mdn_front_intake_no_space_flush,
             cmd_accept && offer_reject && (host_cmd_i.op == HOST_FLUSH))
  `MDN_COVER(mdn_front_intake_table_busy, b_valid_q && b_table && table_busy_i)

endmodule
