// GC handle pool

`include "mdn_assert.svh"

module mdn_gc_pool
  import mdn_pkg::*;
  import mdn_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Free list
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [HandleIdxW-1:0] pop_o,

    // Handle returned at once (summary page streamed, lost sector)
    input  logic                  free_valid_i,
    output logic                  free_ready_o,
    input  logic [HandleIdxW-1:0] free_i,

    // Relocated unit committed
    input  logic                  commit_valid_i,
    output logic                  commit_ready_o,
    input  logic [HandleIdxW-1:0] commit_i,

    // Host reads forwarded to GC handles and their releases
    input  logic                        fwd_valid_i,
    input  logic          [HandleW-1:0] fwd_handle_i,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  host_release_t               rel_i,

    output logic                  pinned_valid_o,
    output logic [HandleIdxW-1:0] pinned_o,
    output logic                  stray_valid_o,
    output logic [   HandleW-1:0] stray_o,
    output logic                  full_o
);

  localparam int unsigned FwdCountW = 8;
  localparam logic [FwdCountW-1:0] FwdCountMax = '1;
  localparam int unsigned FillW = HandleIdxW + 1;

  logic active_q;
  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] fill_limit;
  logic filling;

  // Forward counts and the wait for releases
  logic [FwdCountW-1:0] fwd_count_q[GcHandleMax];
  logic [GcHandleMax-1:0] parked_q;
  logic [GcHandleMax-1:0] pinned_q;
  logic [FwdCountW-1:0] count_next[GcHandleMax];
  logic [GcHandleMax-1:0] pin_now;

  // Index stage of forwards and releases
  logic [HandleW-1:0] fwd_offset;
  logic [HandleW-1:0] rel_offset;
  logic fwd_valid_q;
  logic [HandleIdxW-1:0] fwd_idx_q;
  logic rel_valid_q;
  logic [HandleIdxW-1:0] rel_idx_q;
  logic [HandleW-1:0] rel_handle_q;
  logic unused_in;

  logic rel_return;
  logic commit_take;
  logic commit_return;
  logic free_take;
  logic push_valid;
  logic push_ready;
  logic [HandleIdxW-1:0] push_data;
  logic [$clog2(GcHandleMax+1)-1:0] list_count;

  // Fill the free list after enable
  assign fill_limit = (cfg_i.gc_handle_count > HandleW'(GcHandleMax)) ? FillW'(GcHandleMax) :
      FillW'(cfg_i.gc_handle_count);
  assign filling = active_q && cfg_i.enable && (fill_q < fill_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fill_q   <= '0;
    end else begin
      active_q <= 1'b1;
      if (filling && push_ready && !rel_return && !commit_take && !free_take) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // Turn handles into indices
  assign fwd_offset  = fwd_handle_i - cfg_i.gc_handle_base;
  assign rel_offset  = rel_i.handle - cfg_i.gc_handle_base;
  assign rel_ready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_idx_q <= '0;
      rel_valid_q <= 1'b0;
      rel_idx_q <= '0;
      rel_handle_q <= '0;
    end else begin
      fwd_valid_q <= fwd_valid_i && (fwd_offset < HandleW'(GcHandleMax));
      fwd_idx_q <= HandleIdxW'(fwd_offset);
      rel_valid_q <= rel_valid_i && rel_ready_o && (rel_offset < HandleW'(GcHandleMax));
      rel_idx_q <= HandleIdxW'(rel_offset);
      rel_handle_q <= rel_i.handle;
    end
  end

  // Count forwards and releases of every handle
  always_comb begin
    for (int unsigned handle = 0; handle < GcHandleMax; handle++) begin
      logic up;
      logic down;
      up = fwd_valid_q && (fwd_idx_q == HandleIdxW'(handle));
      down = rel_valid_q && (rel_idx_q == HandleIdxW'(handle)) && (fwd_count_q[handle] != '0) &&
          !pinned_q[handle];
      count_next[handle] = fwd_count_q[handle];
      pin_now[handle] = 1'b0;
      if (up && !down) begin
        if (fwd_count_q[handle] == FwdCountMax) begin
          pin_now[handle] = !pinned_q[handle];
        end else begin
          count_next[handle] = fwd_count_q[handle] + 1'b1;
        end
      end else if (down && !up) begin
        count_next[handle] = fwd_count_q[handle] - 1'b1;
      end
    end
  end

  // A release that brings a committed handle to zero returns it first
  assign rel_return = rel_valid_q && parked_q[rel_idx_q] && !pinned_q[rel_idx_q] &&
      (count_next[rel_idx_q] == '0) && (fwd_count_q[rel_idx_q] != '0);
  assign commit_ready_o = active_q && push_ready && !rel_return;
  assign commit_take = commit_valid_i && commit_ready_o;
  assign commit_return = commit_take && (count_next[commit_i] == '0) && !pinned_q[commit_i] &&
      !pin_now[commit_i];
  assign free_ready_o = active_q && push_ready && !rel_return && !commit_take;
  assign free_take = free_valid_i && free_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      pinned_q <= '0;
      for (int unsigned handle = 0; handle < GcHandleMax; handle++) begin
        fwd_count_q[handle] <= '0;
      end
    end else begin
      for (int unsigned handle = 0; handle < GcHandleMax; handle++) begin
        fwd_count_q[handle] <= count_next[handle];
        if (pin_now[handle]) begin
          pinned_q[handle] <= 1'b1;
        end
      end
      if (rel_return) begin
        parked_q[rel_idx_q] <= 1'b0;
      end
      if (commit_take && !commit_return) begin
        parked_q[commit_i] <= 1'b1;
      end
    end
  end

  // Free list
  always_comb begin
    push_valid = 1'b0;
    push_data  = '0;
    if (rel_return) begin
      push_valid = 1'b1;
      push_data  = rel_idx_q;
    end else if (commit_return) begin
      push_valid = 1'b1;
      push_data  = commit_i;
    end else if (free_take) begin
      push_valid = 1'b1;
      push_data  = free_i;
    end else if (filling) begin
      push_valid = 1'b1;
      push_data  = HandleIdxW'(fill_q);
    end
  end

  mdn_fifo #(
      .Width        (HandleIdxW),
      .Depth        (GcHandleMax),
      .CheckPushHold(1'b0)
  ) u_free_list (
      .clk_i,
      .rst_ni,
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_o),
      .count_o     (list_count)
  );

  assign full_o = !filling && (list_count == fill_limit[$clog2(GcHandleMax+1)-1:0]);

  // Report a handle kept for good
  always_comb begin
    pinned_valid_o = 1'b0;
    pinned_o = fwd_idx_q;
    if (fwd_valid_q && pin_now[fwd_idx_q]) begin
      pinned_valid_o = 1'b1;
    end
  end

  // Report a release of a handle with no forward outstanding, which is ignored
  // Such a release belongs to no completion of this block, for example one named before a reset,
  // so it must not return or hold the handle.
  assign stray_valid_o = rel_valid_q && (fwd_count_q[rel_idx_q] == '0) && !pinned_q[rel_idx_q];
  assign stray_o = rel_handle_q;

  assign unused_in = ^cfg_i;

`ifdef MDN_ASSERTIONS_ON
  // Track handles out of the free list
  logic [GcHandleMax-1:0] out_q;
  logic pop_take;
  logic back;

  assign pop_take = pop_valid_o && pop_ready_i;
  assign back = rel_return || commit_return || free_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      if (back) begin
        out_q[push_data] <= 1'b0;
      end
      if (pop_take) begin
        out_q[pop_o] <= 1'b1;
      end
    end
  end

  `MDN_ASSERT(mdn_gc_pool_pop_once, pop_take |-> !out_q[pop_o])
  `MDN_ASSERT(mdn_gc_pool_return_once, back |-> out_q[push_data])
  `MDN_ASSERT(mdn_gc_pool_fill_fresh, (push_valid && !back) |-> !out_q[push_data])
  `MDN_ASSERT(mdn_gc_pool_commit_out, commit_take |-> out_q[commit_i])
`endif

  `MDN_ASSERT(mdn_gc_pool_push_room, push_valid |-> push_ready)
  `MDN_ASSERT(mdn_gc_pool_commit_unparked, commit_take |-> !parked_q[commit_i])
  `MDN_ASSERT(mdn_gc_pool_free_unparked, free_take |-> !parked_q[free_i])
  `MDN_ASSERT(mdn_gc_pool_one_return, !(rel_return && commit_return && (rel_idx_q == commit_i)))
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_commit, commit_valid_i, commit_ready_o, commit_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_free, free_valid_i, free_ready_o, free_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_rel, rel_valid_i, rel_ready_o, rel_i)
  `MDN_ASSERT_KNOWN(mdn_gc_pool_fwd_known, fwd_valid_i)

endmodule
