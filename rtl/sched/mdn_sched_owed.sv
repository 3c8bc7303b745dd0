// Scheduler owed outputs

`include "mdn_assert.svh"

module mdn_sched_owed
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Held reads whose completion is owed. An address entry may owe its reconstruction
    // requests too, which leave after the completion.
    input  logic                      hold_push_i,
    input  logic [  ReadPoolIdxW-1:0] hold_push_rd_i,
    input  logic                      hold_push_cpl_i,
    input  logic                      hold_push_refresh_i,
    input  logic                      hold_push_recon_i,
    input  logic [ ReadPoolDepth-1:0] held_i,
    input  logic                      hold_host_pop_i,
    output logic                      hold_host_valid_o,
    output logic [  ReadPoolIdxW-1:0] hold_host_rd_o,
    output logic                      hold_host_refresh_o,
    input  logic                      hold_addr_pop_i,
    output logic                      hold_addr_valid_o,
    output logic [  ReadPoolIdxW-1:0] hold_addr_rd_o,
    output logic                      hold_addr_refresh_o,
    output logic                      hold_addr_recon_o,
    output logic [ ReadPoolDepth-1:0] held_cpl_o,
    output logic                      hold_recon_later_o,
    output logic                      hold_host_cpl_any_o,
    output logic                      hold_addr_cpl_any_o,

    // Program and erase reports kept in their pool entries until their output queue has room.
    // A report leaves the list when the issue stage takes it.
    input  logic [ProgPoolDepth-1:0] pg_used_i,
    input  logic [ProgPoolDepth-1:0] pg_erase_i,
    input  logic [ProgPoolDepth-1:0] pg_live_i,
    input  logic                     pg_free_i,
    input  logic [ ProgPoolIdxW-1:0] pg_free_idx_i,
    input  logic                     rep_set_i,
    input  logic [ ProgPoolIdxW-1:0] rep_set_idx_i,
    input  logic                     rep_set_fail_i,
    input  logic                     rep_set_drain_i,
    input  logic                     rep_prog_pop_i,
    input  logic                     rep_erase_pop_i,
    output logic                     rep_prog_valid_o,
    output logic [ ProgPoolIdxW-1:0] rep_prog_idx_o,
    output logic                     rep_erase_valid_o,
    output logic [ ProgPoolIdxW-1:0] rep_erase_idx_o,
    output logic                     rep_prog_any_o,
    output logic                     rep_erase_any_o,
    output logic [ProgPoolDepth-1:0] rep_owed_o,
    output logic [ProgPoolDepth-1:0] rep_fail_o,
    output logic [ProgPoolDepth-1:0] rep_drain_o
);

  localparam int unsigned ReadPoolSpan = 1 << ReadPoolIdxW;

  logic [    ReadPoolDepth-1:0] held_cpl_q;
  logic [    ReadPoolDepth-1:0] held_refresh_q;
  logic [ReadPoolAddrDepth-1:0] held_addr_recon_q;
  logic [    ReadPoolDepth-1:0] held_cpl_host;
  logic [    ReadPoolDepth-1:0] held_cpl_addr;
  logic [    ReadPoolDepth-1:0] held_cpl_host_late;
  logic [    ReadPoolDepth-1:0] held_cpl_addr_late;
  logic                         cpl_host_found_late;
  logic [     ReadPoolIdxW-1:0] cpl_host_idx_late;
  logic                         cpl_host_found_any;
  logic [     ReadPoolIdxW-1:0] cpl_host_idx_any;
  logic                         cpl_addr_found_late;
  logic [     ReadPoolIdxW-1:0] cpl_addr_idx_late;
  logic                         cpl_addr_found_any;
  logic [     ReadPoolIdxW-1:0] cpl_addr_idx_any;
  logic                         hcpl_valid_q;
  logic [     ReadPoolIdxW-1:0] hcpl_q;
  logic [     ReadPoolIdxW-1:0] hcpl_ptr_q;
  logic                         acpl_valid_q;
  logic [     ReadPoolIdxW-1:0] acpl_q;
  logic [     ReadPoolIdxW-1:0] acpl_ptr_q;
  logic [     ReadPoolSpan-1:0] held_refresh_span;

  logic [    ProgPoolDepth-1:0] rep_owed_q;
  logic [    ProgPoolDepth-1:0] rep_fail_q;
  logic [    ProgPoolDepth-1:0] rep_drain_q;
  logic [    ProgPoolDepth-1:0] rep_prog_vec;
  logic [    ProgPoolDepth-1:0] rep_erase_vec;
  logic [    ProgPoolDepth-1:0] rep_prog_late;
  logic [    ProgPoolDepth-1:0] rep_erase_late;
  logic                         rep_prog_found_late;
  logic [     ProgPoolIdxW-1:0] rep_prog_idx_late;
  logic                         rep_prog_found_any;
  logic [     ProgPoolIdxW-1:0] rep_prog_idx_any;
  logic                         rep_erase_found_late;
  logic [     ProgPoolIdxW-1:0] rep_erase_idx_late;
  logic                         rep_erase_found_any;
  logic [     ProgPoolIdxW-1:0] rep_erase_idx_any;
  logic                         rep_prog_valid_q;
  logic [     ProgPoolIdxW-1:0] rep_prog_idx_q;
  logic [     ProgPoolIdxW-1:0] rep_prog_ptr_q;
  logic                         rep_erase_valid_q;
  logic [     ProgPoolIdxW-1:0] rep_erase_idx_q;
  logic [     ProgPoolIdxW-1:0] rep_erase_ptr_q;

  function automatic logic is_addr(logic [ReadPoolIdxW-1:0] idx);
    return 32'(idx) >= ReadPoolHostDepth;
  endfunction

  function automatic logic [AddrIdxW-1:0] addr_slot(logic [ReadPoolIdxW-1:0] idx);
    return AddrIdxW'(32'(idx) - ReadPoolHostDepth);
  endfunction

  // ---------------------------------------------------------------------------
  // Held completions
  // ---------------------------------------------------------------------------

  // Pick the next read that owes its completion, one round the host entries and one round the
  // address entries, because they wait for different queues
  always_comb begin
    for (int unsigned idx = 0; idx < ReadPoolDepth; idx++) begin
      held_cpl_host[idx] = held_cpl_q[idx] && (idx < ReadPoolHostDepth);
      held_cpl_addr[idx] = held_cpl_q[idx] && (idx >= ReadPoolHostDepth);
      held_cpl_host_late[idx] = held_cpl_host[idx] && (ReadPoolIdxW'(idx) >= hcpl_ptr_q);
      held_cpl_addr_late[idx] = held_cpl_addr[idx] && (ReadPoolIdxW'(idx) >= acpl_ptr_q);
    end
    {cpl_host_found_late, cpl_host_idx_late} = first_set_rd(held_cpl_host_late);
    {cpl_host_found_any, cpl_host_idx_any}   = first_set_rd(held_cpl_host);
    {cpl_addr_found_late, cpl_addr_idx_late} = first_set_rd(held_cpl_addr_late);
    {cpl_addr_found_any, cpl_addr_idx_any}   = first_set_rd(held_cpl_addr);
  end

  assign held_refresh_span = ReadPoolSpan'(held_refresh_q);
  assign hold_host_valid_o = hcpl_valid_q;
  assign hold_host_rd_o = hcpl_q;
  assign hold_host_refresh_o = held_refresh_span[hcpl_q];
  assign hold_addr_valid_o = acpl_valid_q;
  assign hold_addr_rd_o = acpl_q;
  assign hold_addr_refresh_o = held_refresh_span[acpl_q];
  assign hold_addr_recon_o = held_addr_recon_q[addr_slot(acpl_q)];
  assign held_cpl_o = held_cpl_q;

  // Queues that held reads still owe, so that a new read never goes ahead of them
  always_comb begin
    hold_recon_later_o = 1'b0;
    for (int unsigned slot = 0; slot < ReadPoolAddrDepth; slot++) begin
      if (held_cpl_q[ReadPoolHostDepth+slot] && held_addr_recon_q[slot]) begin
        hold_recon_later_o = 1'b1;
      end
    end
    hold_host_cpl_any_o = (held_cpl_host != '0);
    hold_addr_cpl_any_o = (held_cpl_addr != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cpl_q <= '0;
      held_refresh_q <= '0;
      held_addr_recon_q <= '0;
      hcpl_valid_q <= 1'b0;
      hcpl_q <= '0;
      hcpl_ptr_q <= '0;
      acpl_valid_q <= 1'b0;
      acpl_q <= ReadPoolIdxW'(ReadPoolHostDepth);
      acpl_ptr_q <= ReadPoolIdxW'(ReadPoolHostDepth);
    end else begin
      if (hold_push_i) begin
        held_cpl_q[hold_push_rd_i] <= hold_push_cpl_i;
        held_refresh_q[hold_push_rd_i] <= hold_push_refresh_i;
        if (is_addr(hold_push_rd_i)) begin
          held_addr_recon_q[addr_slot(hold_push_rd_i)] <= hold_push_recon_i;
        end
      end

      // Take an owed completion and move its class's pointer past it
      if (hold_host_pop_i) begin
        held_cpl_q[hcpl_q] <= 1'b0;
        hcpl_ptr_q <= (32'(hcpl_q) == ReadPoolHostDepth - 1) ? '0 : hcpl_q + 1'b1;
      end
      if (hold_addr_pop_i) begin
        held_cpl_q[acpl_q] <= 1'b0;
        acpl_ptr_q <= (acpl_q == ReadPoolIdxW'(ReadPoolDepth - 1)) ?
            ReadPoolIdxW'(ReadPoolHostDepth) : acpl_q + 1'b1;
      end

      // Pick again a cycle after a pop, once the taken read has left the vector
      hcpl_valid_q <= !hold_host_pop_i && cpl_host_found_any;
      hcpl_q <= cpl_host_found_late ? cpl_host_idx_late : cpl_host_idx_any;
      acpl_valid_q <= !hold_addr_pop_i && cpl_addr_found_any;
      acpl_q <= cpl_addr_found_late ? cpl_addr_idx_late : cpl_addr_idx_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Owed reports
  // ---------------------------------------------------------------------------

  // Pick the next owed program report and the next owed erase report round the pool
  always_comb begin
    rep_prog_vec  = rep_owed_q & ~pg_erase_i;
    rep_erase_vec = rep_owed_q & pg_erase_i;
    for (int unsigned idx = 0; idx < ProgPoolDepth; idx++) begin
      rep_prog_late[idx]  = rep_prog_vec[idx] && (ProgPoolIdxW'(idx) >= rep_prog_ptr_q);
      rep_erase_late[idx] = rep_erase_vec[idx] && (ProgPoolIdxW'(idx) >= rep_erase_ptr_q);
    end
    {rep_prog_found_late, rep_prog_idx_late}   = first_set_pg(rep_prog_late);
    {rep_prog_found_any, rep_prog_idx_any}     = first_set_pg(rep_prog_vec);
    {rep_erase_found_late, rep_erase_idx_late} = first_set_pg(rep_erase_late);
    {rep_erase_found_any, rep_erase_idx_any}   = first_set_pg(rep_erase_vec);
  end

  assign rep_prog_valid_o = rep_prog_valid_q;
  assign rep_prog_idx_o = rep_prog_idx_q;
  assign rep_erase_valid_o = rep_erase_valid_q;
  assign rep_erase_idx_o = rep_erase_idx_q;
  assign rep_prog_any_o = (rep_prog_vec != '0);
  assign rep_erase_any_o = (rep_erase_vec != '0);
  assign rep_owed_o = rep_owed_q;
  assign rep_fail_o = rep_fail_q;
  assign rep_drain_o = rep_drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_owed_q <= '0;
      rep_fail_q <= '0;
      rep_drain_q <= '0;
      rep_prog_valid_q <= 1'b0;
      rep_prog_idx_q <= '0;
      rep_prog_ptr_q <= '0;
      rep_erase_valid_q <= 1'b0;
      rep_erase_idx_q <= '0;
      rep_erase_ptr_q <= '0;
    end else begin
      if (rep_set_i) begin
        rep_owed_q[rep_set_idx_i]  <= 1'b1;
        rep_fail_q[rep_set_idx_i]  <= rep_set_fail_i;
        rep_drain_q[rep_set_idx_i] <= rep_set_drain_i;
      end
      if (rep_prog_pop_i) begin
        rep_owed_q[rep_prog_idx_q] <= 1'b0;
        rep_prog_ptr_q <= (rep_prog_idx_q == ProgPoolIdxW'(ProgPoolDepth - 1)) ? '0
            : rep_prog_idx_q + 1'b1;
      end
      if (rep_erase_pop_i) begin
        rep_owed_q[rep_erase_idx_q] <= 1'b0;
        rep_erase_ptr_q <= (rep_erase_idx_q == ProgPoolIdxW'(ProgPoolDepth - 1)) ? '0
            : rep_erase_idx_q + 1'b1;
      end

      // Pick again a cycle after a pop, once the taken report has left the list
      rep_prog_valid_q <= !rep_prog_pop_i && rep_prog_found_any;
      rep_prog_idx_q <= rep_prog_found_late ? rep_prog_idx_late : rep_prog_idx_any;
      rep_erase_valid_q <= !rep_erase_pop_i && rep_erase_found_any;
      rep_erase_idx_q <= rep_erase_found_late ? rep_erase_idx_late : rep_erase_idx_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT_INIT(mdn_sched_owed_flags_fit, ReadPoolDepth <= 1024 && ProgPoolDepth <= 1024)
  `MDN_ASSERT(mdn_sched_owed_hold_one_pop, !(hold_host_pop_i && hold_addr_pop_i))
  `MDN_ASSERT(mdn_sched_owed_host_pop_valid, hold_host_pop_i |-> hcpl_valid_q && held_cpl_q[hcpl_q]
              && held_i[hcpl_q] && !is_addr(hcpl_q))
  `MDN_ASSERT(mdn_sched_owed_addr_pop_valid, hold_addr_pop_i |-> acpl_valid_q && held_cpl_q[acpl_q]
              && held_i[acpl_q] && is_addr(acpl_q))
  `MDN_ASSERT(mdn_sched_owed_cpl_held, (held_cpl_q & ~held_i) == '0)
  `MDN_ASSERT(mdn_sched_owed_push_new, hold_push_i |-> !held_cpl_q[hold_push_rd_i])
  `MDN_ASSERT(mdn_sched_owed_cpl_ptr_range, 32'(hcpl_ptr_q) < ReadPoolHostDepth && is_addr(
              acpl_ptr_q) && 32'(acpl_ptr_q) < ReadPoolDepth)
  `MDN_ASSERT(mdn_sched_owed_rep_used, (rep_owed_q & ~pg_used_i) == '0)
  `MDN_ASSERT(mdn_sched_owed_rep_idle, (rep_owed_q & pg_live_i) == '0)
  `MDN_ASSERT(mdn_sched_owed_rep_set_new, rep_set_i |-> !rep_owed_q[rep_set_idx_i])
  `MDN_ASSERT(mdn_sched_owed_rep_prog_pop_valid, rep_prog_pop_i |-> rep_prog_valid_q
              && rep_owed_q[rep_prog_idx_q] && !pg_erase_i[rep_prog_idx_q])
  `MDN_ASSERT(mdn_sched_owed_rep_erase_pop_valid, rep_erase_pop_i |-> rep_erase_valid_q
              && rep_owed_q[rep_erase_idx_q] && pg_erase_i[rep_erase_idx_q])
  `MDN_ASSERT(mdn_sched_owed_rep_one_pop, !(rep_prog_pop_i && rep_erase_pop_i))
  `MDN_ASSERT(mdn_sched_owed_rep_not_freed, pg_free_i |-> !rep_owed_q[pg_free_idx_i])
  `MDN_ASSERT(mdn_sched_owed_rep_ptr_range, 32'(rep_prog_ptr_q) < ProgPoolDepth
                                            && 32'(rep_erase_ptr_q) < ProgPoolDepth)
  `MDN_COVER(mdn_sched_owed_cover_rep_many, $countones(rep_owed_q) > 8)
  `MDN_COVER(mdn_sched_owed_cover_hold_cpl, held_cpl_q != '0)
  `MDN_COVER(mdn_sched_owed_cover_hold_cpl_recon,
             (held_cpl_q[ReadPoolDepth-1:ReadPoolHostDepth] & held_addr_recon_q) != '0)

endmodule
