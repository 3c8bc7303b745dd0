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

    // GC page programmed with its XOR reads retired
    input  logic          page_valid_i,
    output logic          page_ready_o,
    input  gc_page_done_t page_i,

    // Host reads forwarded to GC handles and their releases
    input  logic                        fwd_valid_i,
    input  logic          [HandleW-1:0] fwd_handle_i,
    input  logic                        rel_valid_i,
    output logic                        rel_ready_o,
    input  host_release_t               rel_i,

    output logic                  pinned_valid_o,
    output logic [HandleIdxW-1:0] pinned_o,
    input  logic                  pinned_room_i,
    output logic                  stray_valid_o,
    output logic [   HandleW-1:0] stray_o,
    input  logic                  stray_room_i,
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
  logic [GcHandleMax-1:0] pin_report_q;
  logic pin_report_any;
  logic [HandleIdxW-1:0] pin_report_idx;
  logic [FwdCountW-1:0] count_next[GcHandleMax];
  logic [GcHandleMax-1:0] pin_now;

  // Index stage of forwards and releases
  logic [HandleW-1:0] fwd_offset;
  logic [HandleW-1:0] rel_offset;
  logic fwd_valid_q;
  logic [HandleIdxW-1:0] fwd_idx_q;
  logic rel_valid_q;
  logic rel_outside_q;
  logic [HandleIdxW-1:0] rel_idx_q;
  logic [HandleW-1:0] rel_handle_q;
  logic unused_in;

  // Handles of a programmed page, one a cycle
  logic [SectorsPerPage-1:0] page_mask_q;
  logic [SectorsPerPage-1:0][HandleIdxW-1:0] page_idx_q;
  logic [SectorsPerPage-1:0][HandleW-1:0] page_offset;
  logic [SectorW-1:0] page_sector;
  logic page_take;
  logic done_valid;
  logic [HandleIdxW-1:0] done_idx;

  logic rel_return;
  logic done_ready;
  logic done_take;
  logic done_return;
  logic free_take;
  logic push_valid;
  logic [HandleIdxW-1:0] push_data;
  logic [GcHandleMax-1:0] return_vec;
  logic pop_take;
  logic back;
  logic [$clog2(GcHandleMax+1)-1:0] out_count_q;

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
      if (filling && !rel_return && !done_take && !free_take) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // Turn handles into indices
  assign fwd_offset  = fwd_handle_i - cfg_i.gc_handle_base;
  assign rel_offset  = rel_i.handle - cfg_i.gc_handle_base;
  // Hold releases while a stray one waits for the error log, so that every stray is logged
  assign rel_ready_o = active_q && stray_room_i && !stray_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_idx_q <= '0;
      rel_valid_q <= 1'b0;
      rel_outside_q <= 1'b0;
      rel_idx_q <= '0;
      rel_handle_q <= '0;
    end else begin
      fwd_valid_q <= fwd_valid_i && (fwd_offset < HandleW'(GcHandleMax));
      fwd_idx_q <= HandleIdxW'(fwd_offset);
      rel_valid_q <= rel_valid_i && rel_ready_o && (rel_offset < HandleW'(GcHandleMax));
      rel_outside_q <= rel_valid_i && rel_ready_o && (rel_offset >= HandleW'(GcHandleMax));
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

  // Take a programmed page and keep the pool index of each unit. Units outside the pool are
  // dropped, because a lost unit carries the pad handle.
  assign page_ready_o = active_q && (page_mask_q == '0);
  assign page_take = page_valid_i && page_ready_o;

  always_comb begin
    for (int s = 0; s < SectorsPerPage; s++) begin
      page_offset[s] = page_i.handle[s] - cfg_i.gc_handle_base;
    end
  end

  always_comb begin
    page_sector = '0;
    for (int s = SectorsPerPage - 1; s >= 0; s--) begin
      if (page_mask_q[s]) begin
        page_sector = SectorW'(s);
      end
    end
  end

  assign done_valid = (page_mask_q != '0);
  assign done_idx   = page_idx_q[page_sector];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_mask_q <= '0;
      page_idx_q  <= '0;
    end else begin
      if (page_take) begin
        for (int s = 0; s < SectorsPerPage; s++) begin
          page_mask_q[s] <= page_i.unit_mask[s] && (page_offset[s] < HandleW'(fill_limit));
          page_idx_q[s]  <= HandleIdxW'(page_offset[s]);
        end
      end else if (done_take) begin
        page_mask_q[page_sector] <= 1'b0;
      end
    end
  end

  // A release that brings a parked handle to zero returns it first. Every forward of a handle
  // is counted before its page can reach this port, because the scheduler reports the forward
  // before the program completion that ends the page's pending record.
  assign rel_return = rel_valid_q && parked_q[rel_idx_q] && !pinned_q[rel_idx_q] &&
      (count_next[rel_idx_q] == '0) && (fwd_count_q[rel_idx_q] != '0);
  assign done_ready = active_q && !rel_return;
  assign done_take = done_valid && done_ready;
  assign done_return = done_take && (count_next[done_idx] == '0) && !pinned_q[done_idx] &&
      !pin_now[done_idx];
  assign free_ready_o = active_q && !rel_return && !done_take;
  assign free_take = free_valid_i && free_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      pinned_q <= '0;
      pin_report_q <= '0;
      for (int unsigned handle = 0; handle < GcHandleMax; handle++) begin
        fwd_count_q[handle] <= '0;
      end
    end else begin
      if (pinned_valid_o) begin
        pin_report_q[pin_report_idx] <= 1'b0;
      end
      for (int unsigned handle = 0; handle < GcHandleMax; handle++) begin
        fwd_count_q[handle] <= count_next[handle];
        if (pin_now[handle]) begin
          pinned_q[handle] <= 1'b1;
          pin_report_q[handle] <= 1'b1;
        end
      end
      if (rel_return) begin
        parked_q[rel_idx_q] <= 1'b0;
      end
      if (done_take && !done_return) begin
        parked_q[done_idx] <= 1'b1;
      end
    end
  end

  // Handles back to the free map
  assign pop_take = pop_valid_o && pop_ready_i;
  assign back = rel_return || done_return || free_take;

  always_comb begin
    push_valid = 1'b0;
    push_data  = '0;
    if (rel_return) begin
      push_valid = 1'b1;
      push_data  = rel_idx_q;
    end else if (done_return) begin
      push_valid = 1'b1;
      push_data  = done_idx;
    end else if (free_take) begin
      push_valid = 1'b1;
      push_data  = free_i;
    end else if (filling) begin
      push_valid = 1'b1;
      push_data  = HandleIdxW'(fill_q);
    end
  end

  // Free handles are kept as a map rather than a list, and the lowest one is given out first
  always_comb begin
    return_vec = '0;
    if (push_valid) begin
      return_vec[push_data] = 1'b1;
    end
  end

  mdn_gc_free_map #(
      .Entries(GcHandleMax)
  ) u_free_map (
      .clk_i,
      .rst_ni,
      .return_i    (return_vec),
      .take_valid_o(pop_valid_o),
      .take_i      (pop_take),
      .take_idx_o  (pop_o)
  );

  // Count the handles given out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
    end else if (pop_take && !back) begin
      out_count_q <= out_count_q + 1'b1;
    end else if (back && !pop_take) begin
      out_count_q <= out_count_q - 1'b1;
    end
  end

  assign full_o = (fill_q == fill_limit) && (out_count_q == '0);

  // Report each handle kept for good once the error log has room. A handle is pinned at most once
  // until reset, so one flag per handle holds every report that waits.
  always_comb begin
    pin_report_any = 1'b0;
    pin_report_idx = '0;
    for (int handle = GcHandleMax - 1; handle >= 0; handle--) begin
      if (pin_report_q[handle]) begin
        pin_report_any = 1'b1;
        pin_report_idx = HandleIdxW'(handle);
      end
    end
  end

  assign pinned_valid_o = pin_report_any && pinned_room_i;
  assign pinned_o = pin_report_idx;

  // Report a release of a handle with no forward outstanding, which is ignored
  // Such a release belongs to no completion of this block, for example one named before a reset,
  // so it must not return or hold the handle.
  // A handle outside the GC range was never named by a loc 2 completion either
  assign stray_valid_o = (rel_valid_q && (fwd_count_q[rel_idx_q] == '0) && !pinned_q[rel_idx_q]) ||
                         rel_outside_q;
  assign stray_o = rel_handle_q;

  assign unused_in = ^cfg_i;

`ifdef MDN_ASSERTIONS_ON
  // Track handles out of the free list
  logic [GcHandleMax-1:0] out_q;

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
  `MDN_ASSERT(mdn_gc_pool_done_out, done_take |-> out_q[done_idx])
`endif

  `MDN_ASSERT(mdn_gc_pool_done_unparked, done_take |-> !parked_q[done_idx])
  `MDN_ASSERT(mdn_gc_pool_free_unparked, free_take |-> !parked_q[free_i])
  `MDN_ASSERT(mdn_gc_pool_one_return, !(rel_return && done_return && (rel_idx_q == done_idx)))
  `MDN_ASSERT(mdn_gc_pool_rel_one_kind, !(rel_valid_q && rel_outside_q))
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_page, page_valid_i, page_ready_o, page_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_free, free_valid_i, free_ready_o, free_i)
  `MDN_ASSERT_HANDSHAKE(mdn_gc_pool_rel, rel_valid_i, rel_ready_o, rel_i)
  `MDN_ASSERT_KNOWN(mdn_gc_pool_fwd_known, fwd_valid_i)

endmodule
