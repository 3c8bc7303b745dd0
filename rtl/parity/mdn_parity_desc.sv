// Parity descriptors and error log

`include "mdn_assert.svh"

module mdn_parity_desc
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Parity descriptors from the allocator
    input  logic       par_desc_valid_i,
    output logic       par_desc_ready_o,
    input  prog_desc_t par_desc_i,

    // Parity programs to the scheduler
    output logic       prog_valid_o,
    input  logic       prog_ready_i,
    output prog_desc_t prog_o,

    // Stripes whose parity could not be made, ahead of their parity programs
    output logic             unprot_valid_o,
    input  logic             unprot_ready_i,
    output logic [SlotW-1:0] unprot_slot_o,

    // Slot events and write-through responses
    input logic                      take_i,
    input logic       [   SlotW-1:0] take_slot_i,
    input logic       [NumSlots-1:0] taken_i,
    input logic                      slot_free_valid_i,
    input slot_free_t                slot_free_i,
    input logic                      wt_done_i,
    input logic       [   SlotW-1:0] wt_slot_i,

    // Errors of the buffer port
    input logic               b_error_i,
    input logic [HandleW-1:0] b_handle_i,
    input logic                rerr_valid_i,
    input logic                rerr_final_i,
    input logic                rerr_recon_i,
    input logic [   SlotW-1:0] rerr_slot_i,
    input logic [HandleW-1:0]  rerr_handle_i,
    input logic                wt_unprot_i,

    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o,

    output logic idle_o
);

  localparam int unsigned WtCountW = 3;

  // Write-through completion and descriptors
  logic [WtCountW-1:0] wt_count_q[NumSlots];
  logic [NumSlots-1:0] desc_valid_q;
  prog_desc_t desc_q[NumSlots];
  logic [NumSlots-1:0] slot_ready;
  prog_desc_t send_desc;
  logic send_found;
  logic [SlotW-1:0] send_slot;
  logic [NumStreams-1:0] order_valid;
  logic [NumStreams-1:0] order_pop;
  logic [NumStreams-1:0] order_push_ready;
  logic [SlotW-1:0] order_slot[NumStreams];
  logic [NumStreams-1:0] order_ready;
  logic send_stream;
  logic prog_valid_q;
  prog_desc_t prog_q;
  logic prog_load;

  // Unprotected stripes
  logic [NumSlots-1:0] unprot_q;
  logic [NumSlots-1:0] noticed_q;
  logic [NumSlots-1:0] notice_due;
  logic notice_found;
  logic [SlotW-1:0] notice_slot;
  logic notice_valid_q;
  logic [SlotW-1:0] notice_slot_q;

  // Error log
  logic err_valid_q;
  err_entry_t err_q;
  logic err_dropped_q;
  logic err_event;
  logic err_second;
  logic [31:0] err_info;

  assign par_desc_ready_o = order_push_ready[par_desc_i.stream];

  // Send a slot once its four write-throughs are answered and its descriptor is here
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      notice_due[s] = desc_valid_q[s] && (wt_count_q[s] == WtCountW'(QuartersPerSlot))
                      && unprot_q[s] && !noticed_q[s];
      slot_ready[s] = desc_valid_q[s] && (wt_count_q[s] == WtCountW'(QuartersPerSlot))
                      && (!unprot_q[s] || noticed_q[s]);
    end
  end

  // Report an unprotected stripe before its parity program, lowest slot first
  always_comb begin
    notice_found = 1'b0;
    notice_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (notice_due[s]) begin
        notice_found = 1'b1;
        notice_slot = SlotW'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_slot_q  <= '0;
    end else if (!notice_valid_q) begin
      notice_valid_q <= notice_found;
      notice_slot_q  <= notice_slot;
    end else if (unprot_ready_i) begin
      notice_valid_q <= 1'b0;
    end
  end

  assign unprot_valid_o = notice_valid_q;
  assign unprot_slot_o = notice_slot_q;

  // Mark a slot whose reads or write-throughs were given up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unprot_q  <= '0;
      noticed_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if ((take_i && take_slot_i == SlotW'(s)) || (prog_load && send_slot == SlotW'(s))) begin
          unprot_q[s]  <= 1'b0;
          noticed_q[s] <= 1'b0;
        end else begin
          if ((rerr_valid_i && rerr_final_i && !rerr_recon_i && rerr_slot_i == SlotW'(s))
              || (wt_unprot_i && wt_slot_i == SlotW'(s))) begin
            unprot_q[s] <= 1'b1;
          end
          if (unprot_valid_o && unprot_ready_i && notice_slot_q == SlotW'(s)) begin
            noticed_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep each stream's parity programs in the order of its descriptors
  for (genvar i = 0; i < NumStreams; i++) begin : gen_order
    logic [$clog2(NumSlots+1)-1:0] count;

    mdn_fifo #(
        .Width(SlotW),
        .Depth(NumSlots)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(par_desc_valid_i && par_desc_i.stream == stream_e'(i)),
        .push_ready_o(order_push_ready[i]),
        .push_data_i (par_desc_i.slot),
        .pop_valid_o (order_valid[i]),
        .pop_ready_i (order_pop[i]),
        .pop_data_o  (order_slot[i]),
        .count_o     (count)
    );

    logic unused_count;
    assign unused_count = ^count;

    always_comb begin
      order_ready[i] = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (order_valid[i] && order_slot[i] == SlotW'(s) && slot_ready[s]) begin
          order_ready[i] = 1'b1;
        end
      end
    end
    assign order_pop[i] = prog_load && (send_stream == 1'(i));
  end

  // Take the host stream first when both are ready
  assign send_found  = (order_ready != '0);
  assign send_stream = !order_ready[0];
  assign send_slot   = order_slot[send_stream];

  always_comb begin
    send_desc = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (send_slot == SlotW'(s)) begin
        send_desc = desc_q[s];
      end
    end
  end

  assign prog_load = send_found && (!prog_valid_q || prog_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        wt_count_q[s] <= '0;
      end
      desc_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if ((take_i && take_slot_i == SlotW'(s)) || (prog_load && send_slot == SlotW'(s))) begin
          wt_count_q[s]   <= '0;
          desc_valid_q[s] <= 1'b0;
        end else begin
          if (wt_done_i && wt_slot_i == SlotW'(s)) begin
            wt_count_q[s] <= wt_count_q[s] + 1'b1;
          end
          if (par_desc_valid_i && par_desc_ready_o && par_desc_i.slot == SlotW'(s)) begin
            desc_valid_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_desc_valid_i && par_desc_ready_o) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (par_desc_i.slot == SlotW'(s)) begin
          desc_q[s] <= par_desc_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
      prog_q <= '0;
    end else if (prog_load) begin
      prog_valid_q <= 1'b1;
      prog_q <= send_desc;
      prog_q.kind <= PK_PARITY;
      prog_q.slot <= send_slot;
      for (int q = 0; q < QuartersPerSlot; q++) begin
        prog_q.handle[q] <= cfg_i.parity_handle_base + HandleW'({send_slot, QuarterW'(q)});
      end
    end else if (prog_ready_i) begin
      prog_valid_q <= 1'b0;
    end
  end

  assign prog_valid_o = prog_valid_q;
  assign prog_o = prog_q;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  // Keep one entry and flag in the next one that an entry was lost
  assign err_event = b_error_i || rerr_valid_i;
  assign err_second = b_error_i && rerr_valid_i;
  assign err_info = b_error_i ? {1'b1, (31 - HandleW)'(0), b_handle_i}
                              : {1'b0, (31 - HandleW)'(0), rerr_handle_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_dropped_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (err_event && (!err_valid_q || err_ready_i)) begin
        err_valid_q <= 1'b1;
        err_q.src <= ERR_SRC_PARITY;
        err_q.code <= ERR_AXI;
        err_q.info <= err_info;
        err_q.info[30] <= err_dropped_q || err_second;
        err_dropped_q <= 1'b0;
      end else if (err_event) begin
        err_dropped_q <= 1'b1;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  assign idle_o = !prog_valid_q && (desc_valid_q == '0) && !notice_valid_q;

  // Fields this module does not read
  logic unused_fields;
  assign unused_fields = ^{cfg_i, slot_free_i.hold};

  `MDN_ASSERT_HANDSHAKE(mdn_parity_prog, prog_valid_o, prog_ready_i, prog_o)
  `MDN_ASSERT_HANDSHAKE(mdn_parity_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT(mdn_parity_desc_slot_taken,
              par_desc_valid_i |-> taken_i[par_desc_i.slot] && !desc_valid_q[par_desc_i.slot])
  `MDN_ASSERT(mdn_parity_four_write_throughs,
              wt_done_i |-> wt_count_q[wt_slot_i] < WtCountW'(QuartersPerSlot))
  `MDN_ASSERT(
      mdn_parity_free_after_send,
      slot_free_valid_i |-> !desc_valid_q[slot_free_i.slot] && wt_count_q[slot_free_i.slot] == '0)
  `MDN_ASSERT_KNOWN(mdn_parity_desc_valid_known, par_desc_valid_i)
  `MDN_ASSERT_KNOWN(mdn_parity_prog_ready_known, prog_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_err_ready_known, err_ready_i)
  `MDN_COVER(mdn_parity_cover_dropped_error, err_event && err_valid_q && !err_ready_i)
  `MDN_ASSERT_KNOWN(mdn_parity_unprot_ready_known, unprot_ready_i)
  `MDN_ASSERT_HANDSHAKE(mdn_parity_unprot, unprot_valid_o, unprot_ready_i, unprot_slot_o)
  `MDN_ASSERT(mdn_parity_unprot_taken_slot, unprot_valid_o |-> taken_i[unprot_slot_o])
  `MDN_COVER(mdn_parity_cover_unprotected, unprot_valid_o && unprot_ready_i)

endmodule
