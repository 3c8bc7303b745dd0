// Front end completion port

`include "mdn_assert.svh"

module mdn_front_cpl
  import mdn_pkg::*;
  import mdn_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read unit completions
    input  logic          rd_valid_i,
    output logic          rd_pop_o,
    input  rd_cpl_entry_t rd_i,

    // Writes and flushes waiting for the read fence
    input logic              fence_push_i,
    input logic              fence_flush_i,
    input logic [  TagW-1:0] fence_tag_i,
    input logic [StampW-1:0] fence_stamp_i,
    input logic [StampW-1:0] stamp_oldest_i,

    // Trim completions
    input  logic            trim_push_i,
    output logic            trim_ready_o,
    input  logic [TagW-1:0] trim_tag_i,

    // Rejected commands
    input  logic     err_push_i,
    output logic     err_ready_o,
    input  err_cpl_t err_i,

    // Host completion port
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    // Command completions taken by the host
    output logic                 tag_free_o,
    output logic [     TagW-1:0] tag_free_tag_o,
    output logic                 stamp_free_o,
    output logic [StampIdxW-1:0] stamp_free_idx_o,

    output logic empty_o
);

  localparam int unsigned NumSources = 4;
  localparam int unsigned SrcRead = 0;
  localparam int unsigned SrcFence = 1;
  localparam int unsigned SrcTrim = 2;
  localparam int unsigned SrcErr = 3;

  logic out_valid_q;
  host_cpl_t out_q;
  logic out_free_q;
  logic out_stamp_q_valid;
  logic [StampIdxW-1:0] out_stamp_q;
  logic rd_cmd_phase_q;

  logic fence_valid;
  logic [TagW-1:0] fence_head;
  logic fence_empty;
  logic trim_valid;
  logic [TagW-1:0] trim_head;
  logic err_valid;
  err_cpl_t err_head;
  logic [NumSources-1:0] src_req;
  logic [NumSources-1:0] src_gnt;
  logic load;
  logic fence_pop;
  logic trim_pop;
  logic err_pop;
  host_cpl_t next_cpl;
  logic next_free;
  logic next_stamp_valid;
  logic [StampIdxW-1:0] next_stamp;

  logic [$clog2(TrimCplDepth+1)-1:0] trim_count_unused;
  logic [$clog2(ErrCplDepth+1)-1:0] err_count_unused;

  // Writes and flushes that wait for older reads
  mdn_front_fence u_fence (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (fence_push_i),
      .push_flush_i  (fence_flush_i),
      .push_tag_i    (fence_tag_i),
      .push_stamp_i  (fence_stamp_i),
      .stamp_oldest_i(stamp_oldest_i),
      .valid_o       (fence_valid),
      .tag_o         (fence_head),
      .pop_i         (fence_pop),
      .empty_o       (fence_empty)
  );

  // Queues of command completions

  mdn_fifo #(
      .Width(TagW),
      .Depth(TrimCplDepth)
  ) u_trim_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(trim_push_i),
      .push_ready_o(trim_ready_o),
      .push_data_i (trim_tag_i),
      .pop_valid_o (trim_valid),
      .pop_ready_i (trim_pop),
      .pop_data_o  (trim_head),
      .count_o     (trim_count_unused)
  );

  mdn_fifo #(
      .Width($bits(err_cpl_t)),
      .Depth(ErrCplDepth)
  ) u_err_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(err_push_i),
      .push_ready_o(err_ready_o),
      .push_data_i (err_i),
      .pop_valid_o (err_valid),
      .pop_ready_i (err_pop),
      .pop_data_o  (err_head),
      .count_o     (err_count_unused)
  );

  assign load = !out_valid_q || host_cpl_ready_i;

  assign src_req[SrcRead] = load && rd_valid_i;
  assign src_req[SrcFence] = load && fence_valid;
  assign src_req[SrcTrim] = load && trim_valid;
  assign src_req[SrcErr] = load && err_valid;

  mdn_rr_arb #(
      .N(NumSources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_req),
      .gnt_o    (src_gnt),
      .advance_i(|src_gnt)
  );

  // Pick the next beat
  always_comb begin
    next_cpl = '0;
    next_free = 1'b0;
    next_stamp_valid = 1'b0;
    next_stamp = '0;
    rd_pop_o = 1'b0;
    fence_pop = 1'b0;
    trim_pop = 1'b0;
    err_pop = 1'b0;
    if (src_gnt[SrcRead]) begin
      next_cpl.tag = rd_i.tag;
      if (rd_cmd_phase_q) begin
        next_cpl.kind = CPL_CMD;
        next_cpl.status = rd_i.uncorr ? HST_UNCORRECTABLE : HST_OK;
        next_free = 1'b1;
        next_stamp_valid = 1'b1;
        next_stamp = rd_i.stamp;
        rd_pop_o = 1'b1;
      end else begin
        next_cpl.kind = CPL_UNIT;
        next_cpl.status = HST_OK;
        next_cpl.unit = rd_i.unit;
        next_cpl.loc = rd_i.loc;
        next_cpl.handle = rd_i.handle;
        rd_pop_o = !rd_i.last;
      end
    end else if (src_gnt[SrcFence]) begin
      next_cpl.kind = CPL_CMD;
      next_cpl.tag = fence_head;
      next_cpl.status = HST_OK;
      next_free = 1'b1;
      fence_pop = 1'b1;
    end else if (src_gnt[SrcTrim]) begin
      next_cpl.kind = CPL_CMD;
      next_cpl.tag = trim_head;
      next_cpl.status = HST_OK;
      next_free = 1'b1;
      trim_pop = 1'b1;
    end else if (src_gnt[SrcErr]) begin
      next_cpl.kind = CPL_CMD;
      next_cpl.tag = err_head.tag;
      next_cpl.status = err_head.status;
      next_stamp_valid = err_head.read;
      next_stamp = err_head.stamp;
      err_pop = 1'b1;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
      out_free_q <= 1'b0;
      out_stamp_q_valid <= 1'b0;
      out_stamp_q <= '0;
      rd_cmd_phase_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= |src_gnt;
        if (|src_gnt) begin
          out_q <= next_cpl;
          out_free_q <= next_free;
          out_stamp_q_valid <= next_stamp_valid;
          out_stamp_q <= next_stamp;
        end
      end
      if (src_gnt[SrcRead]) begin
        rd_cmd_phase_q <= !rd_cmd_phase_q && rd_i.last;
      end
    end
  end

  assign host_cpl_valid_o = out_valid_q;
  assign host_cpl_o = out_q;

  // Free tag and stamp at the host handshake. A rejected read frees only its stamp.
  assign tag_free_o = out_valid_q && host_cpl_ready_i && out_free_q;
  assign tag_free_tag_o = out_q.tag;
  assign stamp_free_o = out_valid_q && host_cpl_ready_i && out_stamp_q_valid;
  assign stamp_free_idx_o = out_stamp_q;

  assign empty_o = !out_valid_q && !rd_valid_i && fence_empty && !trim_valid && !err_valid;

  `MDN_ASSERT_HANDSHAKE(mdn_front_cpl_port, host_cpl_valid_o, host_cpl_ready_i, host_cpl_o)
  `MDN_ASSERT_KNOWN(mdn_front_cpl_ready_known, host_cpl_ready_i)
  `MDN_ASSERT(mdn_front_cpl_phase_last, rd_cmd_phase_q |-> rd_valid_i && rd_i.last)
  `MDN_ASSERT(mdn_front_cpl_trim_push, trim_push_i |-> trim_ready_o)
  `MDN_ASSERT(mdn_front_cpl_err_push, err_push_i |-> err_ready_o)
  `MDN_COVER(mdn_front_cpl_stall, host_cpl_valid_o && !host_cpl_ready_i)

endmodule
