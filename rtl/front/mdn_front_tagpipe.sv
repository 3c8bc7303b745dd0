// Front end tag table and read unit completions

`include "mdn_assert.svh"

module mdn_front_tagpipe
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tag table write at intake
    input  logic                table_hold_i,
    input  logic                table_we_i,
    input  logic [    TagW-1:0] table_tag_i,
    input  logic [TagWordW-1:0] table_wdata_i,
    output logic                table_busy_o,

    // Units answered from the window
    input  logic      hit_valid_i,
    output logic      hit_ready_o,
    input  rd_event_t hit_i,

    // Units answered by their lookup
    input  logic      lookup_valid_i,
    output logic      lookup_ready_o,
    input  rd_event_t lookup_i,

    // Scheduler and reconstruction answers
    input  logic    rd_cpl_valid_i,
    output logic    rd_cpl_ready_o,
    input  rd_cpl_t rd_cpl_i,
    input  logic    recon_cpl_valid_i,
    output logic    recon_cpl_ready_o,
    input  rd_cpl_t recon_cpl_i,

    // Write units on NAND and flush markers
    input  logic      wr_valid_i,
    output logic      wr_ready_o,
    input  wr_event_t wr_i,

    // Writes and flushes whose last unit was counted
    output logic            fence_push_o,
    output logic            fence_flush_o,
    output logic [TagW-1:0] fence_tag_o,

    // Read unit completions toward the port
    output logic          cpl_valid_o,
    input  logic          cpl_pop_i,
    output rd_cpl_entry_t cpl_o,

    // Unit counter of multi-unit reads
    output logic            slot_done_o,
    output logic [TagW-1:0] slot_tag_o,
    output logic            slot_uncorr_o,
    input  logic            slot_found_i,
    input  logic            slot_last_i,
    input  logic            slot_uncorr_i,

    output logic empty_o
);

  localparam int unsigned NumSources = 5;
  localparam int unsigned SrcHit = 0;
  localparam int unsigned SrcLookup = 1;
  localparam int unsigned SrcRdCpl = 2;
  localparam int unsigned SrcRecon = 3;
  localparam int unsigned SrcWrite = 4;
  localparam int unsigned CplCountW = $clog2(RdCplQueueDepth + 1);

  logic active_q;
  logic t1_valid_q;
  logic t1_write_q;
  rd_event_t t1_q;
  wr_event_t t1_wr_q;
  logic t2_valid_q;
  logic t2_write_q;
  rd_event_t t2_q;
  wr_event_t t2_wr_q;
  logic [TagWordW-1:0] t2_word_q;

  rd_event_t rd_cpl_event;
  rd_event_t recon_event;
  rd_event_t issue_event;
  logic [NumSources-1:0] src_req;
  logic [NumSources-1:0] src_gnt;
  logic issue;
  logic issue_write;
  logic issue_ok;
  logic write_ok;
  logic write_hazard;
  logic [CplCountW-1:0] cpl_count;
  logic [2:0] cpl_pending;
  logic [TagWordW-1:0] table_rdata;
  logic [TagWordW-1:0] table_wdata;
  logic [TagW-1:0] table_addr;
  tag_word_t t2_word;
  tag_left_t t2_left_word;
  logic [CountW-1:0] left_next;
  logic write_back;
  logic t2_read;
  logic [TagWordSpareW-1:0] table_spare_unused;
  logic [TagLeftSpareW-1:0] left_spare_unused;
  logic answer_mask_unused;
  logic [HandleW-1:0] own_handle;
  rd_cpl_entry_t cpl_entry;
  logic cpl_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Map scheduler and reconstruction answers to a unit location
  function automatic rd_event_t read_answer(logic [RdCtxW-1:0] ctx, rd_status_e status,
                                            logic [HandleW-1:0] fwd_handle, logic fwd_gc);
    rd_event_t event_out;
    event_out = '0;
    event_out.tag = ctx[RdCtxW-1-:TagW];
    event_out.unit = ctx[CountW-1:0];
    case (status)
      RD_OK:   event_out.loc = LOC_OWN;
      RD_FORWARD: begin
        event_out.loc = fwd_gc ? LOC_GC : LOC_WRITE;
        event_out.handle = fwd_handle;
      end
      default: event_out.loc = LOC_UNCORR;
    endcase
    return event_out;
  endfunction

  assign rd_cpl_event = read_answer(
      rd_cpl_i.ctx, rd_cpl_i.status, rd_cpl_i.fwd_handle, rd_cpl_i.fwd_gc
  );
  assign recon_event = read_answer(
      recon_cpl_i.ctx, recon_cpl_i.status, recon_cpl_i.fwd_handle, recon_cpl_i.fwd_gc
  );

  // Sector masks of a one-sector read repeat the status
  assign answer_mask_unused = ^{rd_cpl_i.uncorr_mask, recon_cpl_i.uncorr_mask};

  // Reserve room in the completion queue for every read unit in the pipeline
  assign cpl_pending = 3'(cpl_count) + 3'(t1_valid_q && !t1_write_q) +
      3'(t2_valid_q && !t2_write_q);

  // A count read in the cycle after its tag was read would miss the write-back, so a
  // write event for the tag in T1 holds the next one back for a cycle
  assign write_hazard = t1_valid_q && t1_write_q && !t1_wr_q.flush && !wr_i.flush &&
      (t1_wr_q.tag == wr_i.tag);

  // Intake writes and count write-backs own the table port in their cycle
  assign issue_ok = active_q && !table_hold_i && !write_back && (cpl_pending < 3'(RdCplQueueDepth));
  // The fence keeps a flag for every tag, so a write event never waits for it
  assign write_ok = active_q && !table_hold_i && !write_back && !write_hazard;

  assign src_req[SrcHit] = issue_ok && hit_valid_i;
  assign src_req[SrcLookup] = issue_ok && lookup_valid_i;
  assign src_req[SrcRdCpl] = issue_ok && rd_cpl_valid_i;
  assign src_req[SrcRecon] = issue_ok && recon_cpl_valid_i;
  assign src_req[SrcWrite] = write_ok && wr_valid_i;

  mdn_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .gnt_o    (src_gnt),
      .advance_i(issue)
  );

  assign issue = |src_gnt;
  assign hit_ready_o = src_gnt[SrcHit];
  assign lookup_ready_o = src_gnt[SrcLookup];
  assign rd_cpl_ready_o = src_gnt[SrcRdCpl];
  assign recon_cpl_ready_o = src_gnt[SrcRecon];
  assign wr_ready_o = src_gnt[SrcWrite];
  assign issue_write = src_gnt[SrcWrite];

  always_comb begin
    issue_event = hit_i;
    if (src_gnt[SrcLookup]) begin
      issue_event = lookup_i;
    end else if (src_gnt[SrcRdCpl]) begin
      issue_event = rd_cpl_event;
    end else if (src_gnt[SrcRecon]) begin
      issue_event = recon_event;
    end
  end

  // Pick the table access of the cycle
  always_comb begin
    if (write_back) begin
      table_addr  = t2_wr_q.tag;
      table_wdata = t2_left_word;
    end else if (table_we_i) begin
      table_addr  = table_tag_i;
      table_wdata = table_wdata_i;
    end else begin
      table_addr  = issue_write ? wr_i.tag : issue_event.tag;
      table_wdata = table_wdata_i;
    end
  end

  // Tag table
  mdn_ram_sp #(
      .Words(NumTags),
      .Width(TagWordW)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (issue || table_we_i || write_back),
      .we_i   (table_we_i || write_back),
      .addr_i (table_addr),
      .wdata_i(table_wdata),
      .rdata_o(table_rdata)
  );

  // Carry the unit while the table reads, then register the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_write_q <= 1'b0;
      t1_q <= '0;
      t1_wr_q <= '0;
      t2_valid_q <= 1'b0;
      t2_write_q <= 1'b0;
      t2_q <= '0;
      t2_wr_q <= '0;
      t2_word_q <= '0;
    end else begin
      t1_valid_q <= issue;
      if (issue) begin
        t1_write_q <= issue_write;
        t1_q <= issue_event;
        t1_wr_q <= wr_i;
      end
      t2_valid_q <= t1_valid_q;
      if (t1_valid_q) begin
        t2_write_q <= t1_write_q;
        t2_q <= t1_q;
        t2_wr_q <= t1_wr_q;
        t2_word_q <= table_rdata;
      end
    end
  end

  assign t2_word = t2_word_q;
  assign t2_read = t2_valid_q && !t2_write_q;
  assign table_spare_unused = t2_word.spare;
  assign own_handle = t2_word.handle + HandleW'(t2_q.unit);

  // Count write units down and write the count back
  always_comb begin
    t2_left_word = t2_word_q;
    left_next = t2_left_word.left - CountW'(t2_wr_q.unit_count);
    t2_left_word.left = left_next;
  end

  assign left_spare_unused = t2_left_word.spare;
  assign write_back = t2_valid_q && t2_write_q && !t2_wr_q.flush;
  assign table_busy_o = write_back;

  // Send a write whose count reached zero, or a flush, to the fence
  assign fence_push_o = t2_valid_q && t2_write_q && (t2_wr_q.flush || (left_next == '0));
  assign fence_flush_o = t2_wr_q.flush;
  assign fence_tag_o = t2_wr_q.tag;

  // Count the unit against its command
  assign slot_done_o = t2_read;
  assign slot_tag_o = t2_q.tag;
  assign slot_uncorr_o = (t2_q.loc == LOC_UNCORR);

  always_comb begin
    cpl_entry = '0;
    cpl_entry.tag = t2_q.tag;
    cpl_entry.unit = t2_q.unit;
    cpl_entry.loc = t2_q.loc;
    cpl_entry.stamp = t2_word.stamp;
    cpl_entry.last = !slot_found_i || slot_last_i;
    cpl_entry.uncorr = (t2_q.loc == LOC_UNCORR) || (slot_found_i && slot_uncorr_i);
    case (t2_q.loc)
      LOC_OWN: cpl_entry.handle = own_handle;
      LOC_WRITE, LOC_GC: cpl_entry.handle = t2_q.handle;
      default: cpl_entry.handle = '0;
    endcase
  end

  mdn_fifo #(
      .Width($bits(rd_cpl_entry_t)),
      .Depth(RdCplQueueDepth)
  ) u_cpl_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(t2_read),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_entry),
      .pop_valid_o (cpl_valid_o),
      .pop_ready_i (cpl_pop_i),
      .pop_data_o  (cpl_o),
      .count_o     (cpl_count)
  );

  assign empty_o = !t1_valid_q && !t2_valid_q && !cpl_valid_o;

  `MDN_ASSERT(mdn_front_tagpipe_hold, table_we_i |-> table_hold_i)
  `MDN_ASSERT(mdn_front_tagpipe_port, $onehot0({issue, table_we_i, write_back}))
  `MDN_ASSERT(mdn_front_tagpipe_cpl_room, t2_read |-> cpl_push_ready)
  `MDN_ASSERT(
      mdn_front_tagpipe_units,
      wr_valid_i && !wr_i.flush |-> (wr_i.unit_count != '0) && (wr_i.unit_count <= PageUnitsW'(SectorsPerPage)))
  `MDN_ASSERT(mdn_front_tagpipe_left,
              write_back |-> t2_word_q[CountW-1:0] >= CountW'(t2_wr_q.unit_count))
  `MDN_ASSERT(mdn_front_tagpipe_grant_onehot, $onehot0(src_gnt))
  `MDN_ASSERT(mdn_front_tagpipe_rd_src, rd_cpl_valid_i |-> rd_cpl_i.src == RSRC_HOST)
  `MDN_ASSERT(mdn_front_tagpipe_recon_src, recon_cpl_valid_i |-> recon_cpl_i.src == RSRC_HOST)
  `MDN_ASSERT_KNOWN(mdn_front_tagpipe_rd_cpl_valid_known, rd_cpl_valid_i)
  `MDN_ASSERT_KNOWN(mdn_front_tagpipe_recon_valid_known, recon_cpl_valid_i)
  `MDN_COVER(mdn_front_tagpipe_write_blocks_read, table_we_i && (hit_valid_i || rd_cpl_valid_i))
  `MDN_COVER(mdn_front_tagpipe_write_hazard, wr_valid_i && write_hazard)
  `MDN_COVER(mdn_front_tagpipe_write_back_blocks, write_back && (hit_valid_i || lookup_valid_i))

endmodule
