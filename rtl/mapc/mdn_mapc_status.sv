// Map cache clean walk, error log and events

`include "mdn_assert.svh"

module mdn_mapc_status
  import mdn_pkg::*;
  import mdn_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Clean command and clean passes for erases
    input  logic               clean_i,
    output logic               clean_busy_o,
    input  logic               pass_req_i,
    output logic               pass_start_o,
    output logic               pass_end_o,
    output logic               clean_walk_o,
    output logic               pass_walking_o,
    output logic [SetIdxW-1:0] clean_set_o,
    output logic [WayIdxW-1:0] clean_way_o,
    output logic               clean_urgent_o,

    // Modifying requests granted by the arbiter and applied in the tag stage, each of a
    // generation of pass asks, and the generation of requests granted now
    input  logic grant_i,
    input  logic apply_i,
    input  logic apply_gen_i,
    output logic gen_o,

    // Pipeline view
    input  logic                     s1_valid_i,
    input  op_kind_e                 s1_kind_i,
    input  logic                     s2_valid_i,
    input  op_kind_e                 s2_kind_i,
    input  logic     [LineAddrW-1:0] s2_line_i,
    input  logic     [  WayIdxW-1:0] s2_way_i,
    input  logic                     s2_more_dirty_i,
    input  logic                     s2_miss_i,
    input  logic                     s3_valid_i,
    input  op_kind_e                 s3_kind_i,
    input  logic                     s4_valid_i,
    input  op_kind_e                 s4_kind_i,
    output logic                     wb_snap_o,
    input  logic                     wb_owed_i,

    // DRAM errors
    input logic                 rd_error_i,
    input logic                 wb_error_i,
    input logic [LineAddrW-1:0] wb_error_line_i,

    // Events and error log
    output logic       evt_lookup_o,
    output logic       evt_miss_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output err_entry_t err_o
);

  localparam logic [SetIdxW-1:0] LastSet = SetIdxW'(NumSets - 1);
  localparam int unsigned PatienceW = 4;

  logic clean_active_q;
  logic gather_q;
  logic gen_q;
  logic [GenCountW-1:0] gen_count_q[2];
  logic gather_start;
  logic gen_now;
  logic grant_q;
  logic grant_gen_q;
  logic clean_walk_q;
  logic clean_drain_q;
  logic [SetIdxW-1:0] clean_set_q;
  logic [WayIdxW-1:0] clean_way_q;
  logic [PatienceW-1:0] clean_wait_q;
  logic fw_pending_q;
  logic fw_pass_q;
  logic pass_req_q;
  logic pass_start;
  logic pass_end;
  logic walk_done;
  logic clean_in_pipe;
  logic clean_step;
  logic err_valid_q;
  err_entry_t err_q;
  logic err_dropped_q;
  logic evt_lookup_q;
  logic evt_miss_q;

  // Clean walk
  assign clean_in_pipe = (s1_valid_i && s1_kind_i == OPK_CLEAN)
                      || (s2_valid_i && s2_kind_i == OPK_CLEAN)
                      || (s3_valid_i && s3_kind_i == OPK_CLEAN)
                      || (s4_valid_i && s4_kind_i == OPK_CLEAN);
  assign clean_step = s2_valid_i && s2_kind_i == OPK_CLEAN;

  // Take up the asks that wait when no pass runs, and start the next generation of requests
  // in that cycle. The pass starts once every modifying request of the generation before has
  // been applied, so the lines that it finds dirty hold all of them, at once if none is left.
  // A grant is counted a cycle late, so the one of the last cycle is looked at as well. One
  // pass serves the firmware clean and every erase that asked before it started.
  assign gather_start = !clean_active_q && !gather_q && (fw_pending_q || pass_req_q);
  assign gen_now = gen_q ^ gather_start;
  assign pass_start = (gather_q || gather_start) && (gen_count_q[!gen_now] == '0) &&
      !(grant_q && grant_gen_q != gen_now);
  assign walk_done = clean_active_q && !clean_walk_q && !clean_drain_q && !clean_in_pipe;
  assign pass_end = clean_drain_q && !wb_owed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_active_q <= 1'b0;
      gather_q <= 1'b0;
      gen_q <= 1'b0;
      clean_walk_q <= 1'b0;
      clean_drain_q <= 1'b0;
      clean_set_q <= '0;
      clean_way_q <= '0;
      fw_pending_q <= 1'b0;
      fw_pass_q <= 1'b0;
      pass_req_q <= 1'b0;
    end else begin
      pass_req_q <= pass_req_i;
      if (gather_start) begin
        gather_q <= 1'b1;
        gen_q <= gen_now;
        fw_pass_q <= fw_pending_q;
        fw_pending_q <= 1'b0;
      end
      if (pass_start) begin
        gather_q <= 1'b0;
        clean_active_q <= 1'b1;
        clean_walk_q <= 1'b1;
        clean_set_q <= '0;
        clean_way_q <= '0;
      end

      // A clean written once the asks are taken up waits for the next pass
      if (clean_i && !clean_busy_o) begin
        fw_pending_q <= 1'b1;
      end

      // Visit each way of a set once, so updates behind the walk cannot hold it on the set
      if (clean_step) begin
        if (!s2_more_dirty_i) begin
          clean_way_q <= '0;
          if (clean_set_q == LastSet) begin
            clean_walk_q <= 1'b0;
          end else begin
            clean_set_q <= clean_set_q + 1'b1;
          end
        end else begin
          clean_way_q <= s2_way_i + 1'b1;
        end
      end

      // Wait only for the lines that left the cache before the walk ended
      if (walk_done) begin
        clean_drain_q <= 1'b1;
      end
      if (pass_end) begin
        clean_active_q <= 1'b0;
        clean_drain_q <= 1'b0;
        fw_pass_q <= 1'b0;
      end
    end
  end

  // Count the modifying requests of each generation from their grant to their tag stage. The
  // grant is registered first, which keeps the arbiter's choice off the counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      grant_gen_q <= 1'b0;
      gen_count_q[0] <= '0;
      gen_count_q[1] <= '0;
    end else begin
      grant_q <= grant_i;
      grant_gen_q <= gen_now;
      for (int gen = 0; gen < 2; gen++) begin
        gen_count_q[gen] <= gen_count_q[gen] + GenCountW'(grant_q && grant_gen_q == 1'(gen))
                          - GenCountW'(apply_i && apply_gen_i == 1'(gen));
      end
    end
  end

  assign gen_o = gen_now;

  // Hold new requests back once the walk has waited 15 cycles for an issue slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_wait_q <= '0;
    end else if (!clean_walk_q || (s1_valid_i && s1_kind_i == OPK_CLEAN)) begin
      clean_wait_q <= '0;
    end else if (clean_wait_q != '1) begin
      clean_wait_q <= clean_wait_q + 1'b1;
    end
  end

  assign clean_busy_o = fw_pending_q || fw_pass_q;
  assign clean_walk_o = clean_walk_q;
  assign pass_walking_o = clean_active_q && !clean_drain_q;
  assign clean_set_o = clean_set_q;
  assign clean_way_o = clean_way_q;
  assign clean_urgent_o = clean_walk_q && (clean_wait_q == '1);
  assign pass_start_o = pass_start;
  assign pass_end_o = pass_end;
  assign wb_snap_o = walk_done;

  // Keep one entry and flag what the port could not take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_dropped_q <= 1'b0;
    end else begin
      if (err_valid_q && err_ready_i) begin
        err_valid_q <= 1'b0;
      end
      if (rd_error_i || wb_error_i) begin
        if (!err_valid_q || err_ready_i) begin
          err_valid_q <= 1'b1;
          err_q.src   <= ERR_SRC_MAPC;
          err_q.code  <= ERR_AXI;
          err_q.info  <= rd_error_i ? {3'b000, s2_line_i} : {3'b100, wb_error_line_i};
        end else begin
          err_dropped_q <= 1'b1;
        end
        if (rd_error_i && wb_error_i) begin
          err_dropped_q <= 1'b1;
        end
      end
    end
  end

  // The sticky drop flag has no port of its own yet
  logic unused_dropped;

  assign unused_dropped = err_dropped_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Count lookups and misses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_lookup_q <= 1'b0;
      evt_miss_q   <= 1'b0;
    end else begin
      evt_lookup_q <= s2_valid_i && s2_kind_i == OPK_REQ;
      evt_miss_q   <= s2_miss_i;
    end
  end

  assign evt_lookup_o = evt_lookup_q;
  assign evt_miss_o   = evt_miss_q;

  // Assertions
  `MDN_ASSERT_HANDSHAKE(mdn_mapc_status_err, err_valid_o, err_ready_i, err_o)
  `MDN_ASSERT(mdn_mapc_status_pass_one, pass_start_o |-> !clean_active_q && !pass_end_o)
  `MDN_ASSERT(mdn_mapc_status_pass_end, pass_end_o |-> clean_active_q && !clean_walk_q)
  `MDN_ASSERT(mdn_mapc_status_walk_in_pass, clean_walk_q || clean_drain_q |-> clean_active_q)
  `MDN_ASSERT(mdn_mapc_status_step_in_walk, clean_step |-> clean_walk_q)
  `MDN_ASSERT(mdn_mapc_status_way_in_set, clean_step && s2_more_dirty_i |-> s2_way_i != '1)
  `MDN_ASSERT(mdn_mapc_status_fw_pass, fw_pass_q |-> clean_active_q || gather_q)
  `MDN_ASSERT(mdn_mapc_status_gather_idle, gather_q |-> !clean_active_q)
  `MDN_ASSERT(mdn_mapc_status_gen_apply, apply_i |-> gen_count_q[apply_gen_i] != '0)
  `MDN_ASSERT(mdn_mapc_status_gen_room, grant_q |-> gen_count_q[grant_gen_q] != '1)
  `MDN_ASSERT(mdn_mapc_status_gen_drained,
              !gather_q |-> gen_count_q[!gen_q] == '0 && !(grant_q && grant_gen_q != gen_q))
  `MDN_ASSERT(mdn_mapc_status_gen_walk, pass_walking_o && apply_i |-> apply_gen_i == gen_q)
  `MDN_COVER(mdn_mapc_status_cover_gather, gather_q && (gen_count_q[!gen_q] != '0))
  `MDN_COVER(mdn_mapc_status_cover_shared, pass_start_o && fw_pending_q && pass_req_q)
  `MDN_COVER(mdn_mapc_status_cover_err_drop, rd_error_i && err_valid_q && !err_ready_i)

endmodule
