// Map cache write-back buffer

`include "mdn_assert.svh"

module mdn_mapc_wb
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [AxiAddrW-1:0] l2p_base_i,

    // Line compare of the tag stage, and entries it still relies on
    input  logic [LineAddrW-1:0] cmp_line_i,
    output logic [    NumWb-1:0] cmp_match_o,
    input  logic [    NumWb-1:0] hold_i,

    // Entries not yet written that hold the line of the parked miss
    input  logic [LineAddrW-1:0] park_line_i,
    output logic [    NumWb-1:0] park_match_o,

    // Dirty line leaving the cache
    input logic                 push_valid_i,
    input logic [LineAddrW-1:0] push_line_i,
    input logic [    LineW-1:0] push_data_i,
    input logic                 push_reuse_i,
    input logic [   WbIdxW-1:0] push_reuse_idx_i,
    // The line may name a page accepted after the pass started, or stays in its way
    input logic                 push_late_i,
    input logic                 push_resident_i,
    input logic [  WayIdxW-1:0] push_way_i,

    // Lines installed by the tag stage, and the entry that a fill copied from
    input logic               install_valid_i,
    input logic [SetIdxW-1:0] install_set_i,
    input logic [WayIdxW-1:0] install_way_i,
    input logic               install_wb_i,
    input logic [ WbIdxW-1:0] install_wb_idx_i,

    // Clean pass, and the ways of the fill candidates' sets that must not be evicted into an
    // entry the pass relies on
    input  logic                pass_start_i,
    input  logic                walking_i,
    input  logic [ SetIdxW-1:0] fill_set_i,
    output logic [ NumWays-1:0] fill_guard_o,
    input  logic [ SetIdxW-1:0] wbfill_set_i,
    output logic [ NumWays-1:0] wbfill_guard_o,
    output logic                late_busy_o,
    output logic [WbCountW-1:0] blocked_count_o,

    // Entries serving a miss
    input  logic              pin_set_i,
    input  logic [WbIdxW-1:0] pin_set_idx_i,
    input  logic              pin_clr_i,
    input  logic [WbIdxW-1:0] pin_clr_idx_i,
    input  logic [WbIdxW-1:0] rd_idx_i,
    output logic [ LineW-1:0] rd_data_o,

    // Occupancy
    output logic [WbCountW-1:0] free_count_o,
    output logic [   NumWb-1:0] done_o,

    // Lines owed to DRAM at the end of a clean walk
    input  logic snap_i,
    output logic owed_o,

    // DRAM write port
    output logic     aw_valid_o,
    input  logic     aw_ready_i,
    output axi_req_t aw_o,
    output logic     w_valid_o,
    input  logic     w_ready_i,
    output axi_w_t   w_o,
    input  logic     b_valid_i,
    output logic     b_ready_o,
    input  axi_b_t   b_i,

    // Failed write, written again
    output logic                 wr_error_o,
    output logic [LineAddrW-1:0] wr_error_line_o,

    // Lookups of the pages that an entry's line names, and an entry that waits for one
    output logic                   pend_req_valid_o,
    input  logic                   pend_req_ready_i,
    output page_addr_t             pend_req_o,
    input  logic                   pend_rsp_valid_i,
    input  logic                   pend_rsp_pending_i,
    input  logic                   pend_rsp_program_i,
    output logic       [NumWb-1:0] waits_o,
    output logic                   blocked_o
);

  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned PosW = EntryIdxW + 1;
  localparam int unsigned RetryW = 6;

  wb_state_e state_q[NumWb];
  logic [LineAddrW-1:0] line_q[NumWb];
  logic [LineW-1:0] data_q[NumWb];
  logic again_q[NumWb];
  logic pinned_q[NumWb];
  logic owed_q[NumWb];
  logic armed_q[NumWb];
  logic late_q[NumWb];
  logic res_valid_q[NumWb];
  logic [WayIdxW-1:0] res_way_q[NumWb];
  logic [NumWb-1:0] busy_vec;
  logic [NumWb-1:0] guard_vec;

  logic active_q;
  logic [NumWb-1:0] push_match;
  logic [WbIdxW-1:0] push_idx;
  logic push_merge;
  logic [NumWb-1:0] free_vec;
  logic [NumWb-1:0] send_vec;
  logic [NumWb-1:0] check_vec;
  logic [NumWb-1:0] clear_q;
  logic [NumWb-1:0] waits_q;
  logic [NumWb-1:0] blocked_vec;
  logic [RetryW-1:0] retry_q[NumWb];
  logic [WbIdxW-1:0] first_free;
  logic [WbIdxW-1:0] first_send;

  logic eng_busy_q;
  logic [WbIdxW-1:0] eng_idx_q;
  logic aw_valid_q;
  axi_req_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;
  logic w_beat_q;
  logic [HalfW-1:0] w_high_q;
  logic eng_start;
  logic eng_finish;
  logic aw_fire;
  logic w_fire;

  logic border_push_ready;
  logic border_pop_valid;
  logic [WbIdxW-1:0] border_idx;
  logic [$clog2(NumWb + 1)-1:0] border_count;
  logic b_fire;
  logic b_error;

  logic check_busy_q;
  logic [WbIdxW-1:0] check_idx_q;
  logic [PosW-1:0] check_pos_q;
  logic [PosW-1:0] check_left_q;
  logic check_found_q;
  logic check_stale_q;
  logic req_valid_q;
  page_addr_t req_q;
  logic check_start;
  logic [WbIdxW-1:0] check_pick;
  logic check_step;
  logic check_done;
  l2p_entry_t check_word;
  logic check_mapped;
  logic req_fire;

  // Hold ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Compare lines and summarize states
  for (genvar entry = 0; entry < NumWb; entry++) begin : gen_entry
    assign cmp_match_o[entry] = (state_q[entry] != WB_FREE) && (line_q[entry] == cmp_line_i);
    assign push_match[entry] = (state_q[entry] != WB_FREE) && (line_q[entry] == push_line_i);
    assign free_vec[entry] = (state_q[entry] == WB_FREE);
    // An entry is sent only once no entry of its line names a page still being programmed
    assign send_vec[entry] = (state_q[entry] == WB_SEND) && clear_q[entry];
    assign check_vec[entry] = (state_q[entry] == WB_SEND) && !clear_q[entry] &&
        (retry_q[entry] == '0);
    assign done_o[entry] = (state_q[entry] == WB_DONE);
    assign busy_vec[entry] = (state_q[entry] != WB_FREE) && (state_q[entry] != WB_DONE);
    assign park_match_o[entry] = busy_vec[entry] && (line_q[entry] == park_line_i);
  end

  always_comb begin
    first_free = '0;
    first_send = '0;
    push_idx = '0;
    push_merge = 1'b0;
    free_count_o = '0;
    for (int entry = NumWb - 1; entry >= 0; entry--) begin
      if (free_vec[entry]) begin
        first_free = WbIdxW'(entry);
      end
      if (send_vec[entry]) begin
        first_send = WbIdxW'(entry);
      end
      if (push_match[entry]) begin
        push_idx   = WbIdxW'(entry);
        push_merge = 1'b1;
      end
    end
    for (int entry = 0; entry < NumWb; entry++) begin
      free_count_o = free_count_o + WbCountW'(free_vec[entry]);
    end
    if (!push_merge) begin
      push_idx = push_reuse_i ? push_reuse_idx_i : first_free;
    end
  end

  assign rd_data_o = data_q[rd_idx_i];

  // Write engine handshakes
  assign aw_fire = aw_valid_q && aw_ready_i;
  assign w_fire = w_valid_q && w_ready_i;
  assign eng_start = active_q && !eng_busy_q && (send_vec != '0) && border_push_ready;
  assign eng_finish = eng_busy_q && (!aw_valid_q || aw_ready_i) &&
      (!w_valid_q || (w_ready_i && w_beat_q));

  // Drive one two-beat burst at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_busy_q <= 1'b0;
      eng_idx_q <= '0;
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      w_valid_q <= 1'b0;
      w_q <= '0;
      w_beat_q <= 1'b0;
    end else begin
      if (eng_start) begin
        eng_busy_q <= 1'b1;
        eng_idx_q <= first_send;
        aw_valid_q <= 1'b1;
        aw_q.id <= WriteId;
        aw_q.addr <= l2p_base_i + AxiAddrW'({line_q[first_send], L2pLineShift'(0)});
        aw_q.len <= AxiLenW'(1);
        w_valid_q <= 1'b1;
        w_q.data <= data_q[first_send][HalfW-1:0];
        w_q.strb <= '1;
        w_q.last <= 1'b0;
        w_beat_q <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_valid_q <= 1'b0;
        end
        if (w_fire && !w_beat_q) begin
          w_q.data <= w_high_q;
          w_q.last <= 1'b1;
          w_beat_q <= 1'b1;
        end else if (w_fire) begin
          w_valid_q <= 1'b0;
        end
        if (eng_finish) begin
          eng_busy_q <= 1'b0;
        end
      end
    end
  end

  // Keep the second beat as checked, because a merge may rewrite the entry under the burst
  always_ff @(posedge clk_i) begin
    if (eng_start) begin
      w_high_q <= data_q[first_send][LineW-1:HalfW];
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o = aw_q;
  assign w_valid_o = w_valid_q;
  assign w_o = w_q;

  // Same-ID write responses return in issue order
  mdn_fifo #(
      .Width(WbIdxW),
      .Depth(NumWb)
  ) u_border (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(eng_finish),
      .push_ready_o(border_push_ready),
      .push_data_i (eng_idx_q),
      .pop_valid_o (border_pop_valid),
      .pop_ready_i (b_fire),
      .pop_data_o  (border_idx),
      .count_o     (border_count)
  );

  assign b_ready_o = active_q;
  assign b_fire = b_valid_i && b_ready_o;
  assign b_error = (b_i.resp == AxiRespSlvErr) || (b_i.resp == AxiRespDecErr);
  assign wr_error_o = b_fire && b_error;
  assign wr_error_line_o = line_q[border_idx];

  // Step the entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumWb; entry++) begin
        state_q[entry]  <= WB_FREE;
        line_q[entry]   <= '0;
        again_q[entry]  <= 1'b0;
        pinned_q[entry] <= 1'b0;
      end
    end else begin
      for (int entry = 0; entry < NumWb; entry++) begin
        if (state_q[entry] == WB_DONE && !pinned_q[entry] && !hold_i[entry]) begin
          state_q[entry] <= WB_FREE;
        end
      end

      if (eng_start) begin
        state_q[first_send] <= WB_WRITING;
      end
      if (eng_finish) begin
        state_q[eng_idx_q] <= WB_WAIT_B;
      end

      // Write a failed or overtaken burst again, else the entry is done
      if (b_fire) begin
        if (b_error || again_q[border_idx]) begin
          state_q[border_idx] <= WB_SEND;
          again_q[border_idx] <= 1'b0;
        end else begin
          state_q[border_idx] <= WB_DONE;
        end
      end

      if (pin_set_i) begin
        pinned_q[pin_set_idx_i] <= 1'b1;
      end
      if (pin_clr_i) begin
        pinned_q[pin_clr_idx_i] <= 1'b0;
      end

      // Merge into the entry of the same line, or take a free one
      if (push_valid_i) begin
        line_q[push_idx] <= push_line_i;
        if (!push_merge) begin
          state_q[push_idx] <= WB_SEND;
          again_q[push_idx] <= 1'b0;
        end else if (state_q[push_idx] == WB_DONE) begin
          state_q[push_idx] <= WB_SEND;
        end else if (b_fire && border_idx == push_idx) begin
          state_q[push_idx] <= WB_SEND;
          again_q[push_idx] <= 1'b0;
        end else if (state_q[push_idx] != WB_SEND || (eng_start && first_send == push_idx)) begin
          // The burst in flight may carry older data, so send the line once more
          again_q[push_idx] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending-program check of an entry's line
  // ---------------------------------------------------------------------------

  // Check one entry at a time, the lowest that is due
  always_comb begin
    check_pick = '0;
    for (int entry = NumWb - 1; entry >= 0; entry--) begin
      if (check_vec[entry]) begin
        check_pick = WbIdxW'(entry);
      end
    end
  end

  assign check_start = active_q && !check_busy_q && (check_vec != '0);
  assign check_word = l2p_entry_t'(data_q[check_idx_q][EntryW*int'(check_pos_q[EntryIdxW-1:0])+:EntryW]);
  assign check_mapped = (check_word != L2pUnmapped) && (check_word != L2pLost) &&
      (32'(check_word.die) < NumDies);
  assign req_fire = req_valid_q && pend_req_ready_i;
  assign check_step = check_busy_q && (check_pos_q != PosW'(LineEntries)) &&
      (!req_valid_q || pend_req_ready_i);
  assign check_done = check_busy_q && (check_pos_q == PosW'(LineEntries)) && !req_valid_q &&
      (check_left_q == '0);

  // Step the check: one entry a cycle, a lookup for each mapped one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_busy_q <= 1'b0;
      check_idx_q <= '0;
      check_pos_q <= '0;
      check_left_q <= '0;
      check_found_q <= 1'b0;
      check_stale_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (check_start) begin
        check_busy_q <= 1'b1;
        check_idx_q <= check_pick;
        check_pos_q <= '0;
        check_found_q <= 1'b0;
        check_stale_q <= 1'b0;
      end
      if (req_fire && !check_step) begin
        req_valid_q <= 1'b0;
      end
      if (check_step) begin
        check_pos_q <= check_pos_q + 1'b1;
        req_valid_q <= check_mapped;
        req_q <= '{die: check_word.die, block: check_word.block, page: check_word.page};
      end
      check_left_q <= check_left_q + PosW'(check_step && check_mapped) - PosW'(pend_rsp_valid_i);
      if (pend_rsp_valid_i && pend_rsp_pending_i) begin
        check_found_q <= 1'b1;
      end
      if (push_valid_i && check_busy_q && push_idx == check_idx_q) begin
        check_stale_q <= 1'b1;
      end
      if (check_done) begin
        check_busy_q <= 1'b0;
      end
    end
  end

  assign pend_req_valid_o = req_valid_q;
  assign pend_req_o = req_q;

  // Clear an entry whose lookups all missed, and wait a while before checking a blocked one again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
      waits_q <= '0;
      for (int entry = 0; entry < NumWb; entry++) begin
        retry_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NumWb; entry++) begin
        if (retry_q[entry] != '0) begin
          retry_q[entry] <= retry_q[entry] - 1'b1;
        end
        if (state_q[entry] == WB_FREE) begin
          clear_q[entry] <= 1'b0;
          waits_q[entry] <= 1'b0;
        end
      end
      if (check_done && !check_stale_q && !(push_valid_i && push_idx == check_idx_q)) begin
        clear_q[check_idx_q] <= !check_found_q;
        waits_q[check_idx_q] <= check_found_q;
        if (check_found_q) begin
          retry_q[check_idx_q] <= '1;
        end
      end
      if (push_valid_i) begin
        clear_q[push_idx] <= 1'b0;
      end
    end
  end

  for (genvar entry = 0; entry < NumWb; entry++) begin : gen_waits
    assign blocked_vec[entry] = waits_q[entry] && (state_q[entry] != WB_FREE);
  end

  assign waits_o = blocked_vec;

  assign blocked_o = (blocked_vec != '0);

  // Every waiting entry holds its line, which is safe only while no failed page that waits for
  // its rewrite is answered pending, so the program flag is only checked
  logic unused_program;

  assign unused_program = pend_rsp_program_i;

  // An entry owed at the snapshot is paid by the first good response to a burst that carries
  // its data then. A burst already in flight does so only if nothing merged since it started,
  // otherwise the next burst does. Later merges do not hold the pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumWb; entry++) begin
        owed_q[entry]  <= 1'b0;
        armed_q[entry] <= 1'b0;
      end
    end else begin
      for (int entry = 0; entry < NumWb; entry++) begin
        logic owed;
        logic armed;
        owed  = owed_q[entry];
        armed = armed_q[entry];
        if (snap_i) begin
          owed = busy_vec[entry] && !late_q[entry];
          armed = ((state_q[entry] == WB_WRITING) || (state_q[entry] == WB_WAIT_B)) &&
              !again_q[entry];
        end
        if (eng_start && (first_send == WbIdxW'(entry))) begin
          armed = 1'b1;
        end
        if (b_fire && (border_idx == WbIdxW'(entry))) begin
          if (armed && !b_error) begin
            owed = 1'b0;
          end
          armed = 1'b0;
        end
        owed_q[entry]  <= owed;
        armed_q[entry] <= armed && owed;
      end
    end
  end

  always_comb begin
    owed_o = 1'b0;
    for (int entry = 0; entry < NumWb; entry++) begin
      owed_o = owed_o || owed_q[entry];
    end
  end

  // ---------------------------------------------------------------------------
  // Lines of a clean pass
  // ---------------------------------------------------------------------------

  // Flag an entry whose line was pushed during the walk after the walk visited it, which can
  // name pages accepted after the pass started. The pass does not wait for such an entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumWb; entry++) begin
        late_q[entry] <= 1'b0;
      end
    end else begin
      for (int entry = 0; entry < NumWb; entry++) begin
        if (pass_start_i || state_q[entry] == WB_FREE) begin
          late_q[entry] <= 1'b0;
        end
      end
      if (push_valid_i && !pass_start_i) begin
        late_q[push_idx] <= push_late_i;
      end
    end
  end

  // Follow the way that holds the line of each entry. A line that is in an entry comes back
  // into the cache only by a fill from that entry, and leaves it only by an install over it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NumWb; entry++) begin
        res_valid_q[entry] <= 1'b0;
        res_way_q[entry]   <= '0;
      end
    end else begin
      for (int entry = 0; entry < NumWb; entry++) begin
        if (install_valid_i && set_of(
                line_q[entry]
            ) == install_set_i && res_way_q[entry] == install_way_i) begin
          res_valid_q[entry] <= 1'b0;
        end
        if (state_q[entry] == WB_FREE) begin
          res_valid_q[entry] <= 1'b0;
        end
      end
      if (install_valid_i && install_wb_i) begin
        res_valid_q[install_wb_idx_i] <= 1'b1;
        res_way_q[install_wb_idx_i]   <= install_way_i;
      end
      if (push_valid_i) begin
        res_valid_q[push_idx] <= push_resident_i;
        res_way_q[push_idx]   <= push_way_i;
      end
    end
  end

  // Keep in the cache a dirty line whose eviction would put newer entries into an entry that
  // the pass relies on: one holding the line as the pass needs it, while the walk goes on, or
  // one owed to the pass whose burst has not started yet
  for (genvar entry = 0; entry < NumWb; entry++) begin : gen_guard
    assign guard_vec[entry] = busy_vec[entry] && res_valid_q[entry] &&
        ((walking_i && !late_q[entry]) || (owed_q[entry] && !armed_q[entry]));
  end

  always_comb begin
    fill_guard_o = '0;
    wbfill_guard_o = '0;
    late_busy_o = 1'b0;
    blocked_count_o = '0;
    for (int entry = 0; entry < NumWb; entry++) begin
      if (guard_vec[entry] && set_of(line_q[entry]) == fill_set_i) begin
        fill_guard_o[res_way_q[entry]] = 1'b1;
      end
      if (guard_vec[entry] && set_of(line_q[entry]) == wbfill_set_i) begin
        wbfill_guard_o[res_way_q[entry]] = 1'b1;
      end
      late_busy_o = late_busy_o || (busy_vec[entry] && late_q[entry]);
      blocked_count_o = blocked_count_o + WbCountW'(blocked_vec[entry]);
    end
  end

  // Line data
  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      data_q[push_idx] <= push_data_i;
    end
  end

  `MDN_ASSERT_HANDSHAKE(mdn_mapc_wb_aw, aw_valid_o, aw_ready_i, aw_o)
  `MDN_ASSERT_HANDSHAKE(mdn_mapc_wb_w, w_valid_o, w_ready_i, w_o)
  `MDN_ASSERT(mdn_mapc_wb_b_expected, b_valid_i |-> border_pop_valid)
  `MDN_ASSERT(mdn_mapc_wb_border_range, 32'(border_count) <= NumWb)
  `MDN_ASSERT(mdn_mapc_wb_b_id, b_valid_i |-> b_i.id == WriteId)
  `MDN_ASSERT(mdn_mapc_wb_push_room,
              push_valid_i && !push_merge && !push_reuse_i |-> free_vec != '0)
  `MDN_ASSERT(mdn_mapc_wb_reuse_done,
              push_valid_i && !push_merge && push_reuse_i |-> state_q[push_reuse_idx_i] == WB_DONE)
  `MDN_ASSERT(mdn_mapc_wb_pin_busy, pin_set_i |-> state_q[pin_set_idx_i] != WB_FREE)
  `MDN_ASSERT(mdn_mapc_wb_one_line,
              !(state_q[0] != WB_FREE && state_q[1] != WB_FREE && line_q[0] == line_q[1]))
  `MDN_ASSERT_KNOWN(mdn_mapc_wb_valid_known, {aw_valid_o, w_valid_o, b_ready_o, owed_o,
                                              pend_req_valid_o, blocked_o})
  `MDN_ASSERT_HANDSHAKE(mdn_mapc_wb_pend_req, pend_req_valid_o, pend_req_ready_i, pend_req_o)
  `MDN_ASSERT(mdn_mapc_wb_pend_rsp, pend_rsp_valid_i |-> check_left_q != '0)
  `MDN_ASSERT(mdn_mapc_wb_program_pending,
              pend_rsp_valid_i |-> pend_rsp_program_i == pend_rsp_pending_i)
  `MDN_ASSERT(mdn_mapc_wb_send_checked, eng_start |-> clear_q[first_send])
  `MDN_COVER(mdn_mapc_wb_cover_blocked, blocked_o)
  `MDN_COVER(mdn_mapc_wb_cover_guard, guard_vec != '0)
  `MDN_COVER(mdn_mapc_wb_cover_late, late_busy_o && walking_i)
  for (genvar entry = 0; entry < NumWb; entry++) begin : gen_owed_check
    `MDN_ASSERT(mdn_mapc_wb_owed_held, owed_q[entry] |-> state_q[entry] != WB_FREE)
    `MDN_ASSERT(mdn_mapc_wb_owed_paid, state_q[entry] == WB_DONE |-> !owed_q[entry])
    `MDN_ASSERT(mdn_mapc_wb_armed_owed, armed_q[entry] |-> owed_q[entry])
    `MDN_ASSERT(mdn_mapc_wb_owed_early, owed_q[entry] && !armed_q[entry] |-> !late_q[entry])
  end

endmodule
