// Pool count proof harness

module mdn_fv_sched_pools
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    // Counts to check: program entries that are not parity, erases, GC and rebuild address
    // entries, or all three
    parameter int unsigned Part = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocations of the issue stage, new in every cycle
    input logic rd_alloc_host_i,
    input logic rd_alloc_addr_i,
    input logic rd_alloc_recon_i,
    input logic pg_alloc_i,
    input logic pg_alloc_parity_i,
    input logic pg_alloc_erase_i,
    input logic park_pop_i,
    input logic hold_pop_i,
    input logic hold_host_pop_i,
    input logic hold_addr_pop_i,
    input logic rep_prog_pop_i,
    input logic rep_erase_pop_i,

    // Releases and side queue changes of the state and output stages
    input logic                            rd_free_i,
    input logic       [  ReadPoolIdxW-1:0] rd_free_idx_i,
    input logic                            rd_late_free_i,
    input logic       [  ReadPoolIdxW-1:0] rd_late_free_idx_i,
    input logic                            pg_free_i,
    input logic       [  ProgPoolIdxW-1:0] pg_free_idx_i,
    input logic                            pg_kind_we_i,
    input logic       [  ProgPoolIdxW-1:0] pg_kind_idx_i,
    input logic                            pg_kind_data_i,
    input logic                            pg_live_set_i,
    input logic       [  ProgPoolIdxW-1:0] pg_live_set_idx_i,
    input logic                            pg_live_clr_i,
    input logic       [  ProgPoolIdxW-1:0] pg_live_clr_idx_i,
    input logic                            pg_await_set_i,
    input logic       [  ProgPoolIdxW-1:0] pg_await_set_idx_i,
    input logic                            pg_await_clr_i,
    input logic       [  ProgPoolIdxW-1:0] pg_await_clr_idx_i,
    input logic                            link_rd_en_i,
    input logic       [  ReadPoolIdxW-1:0] link_rd_idx_i,
    input logic                            link_wr_en_i,
    input logic       [  ReadPoolIdxW-1:0] link_wr_idx_i,
    input logic       [  ReadPoolIdxW-1:0] link_wr_data_i,
    input logic                            pg_next_we_i,
    input logic       [  ProgPoolIdxW-1:0] pg_next_addr_i,
    input logic       [  ProgPoolIdxW-1:0] pg_next_data_i,
    input logic       [  ProgPoolIdxW-1:0] pg_next_query_i,
    input logic                            rw_push_i,
    input page_addr_t                      rw_push_addr_i,
    input logic       [  ProgPoolIdxW-1:0] rw_push_idx_i,
    input logic                            rw_clear_i,
    input page_addr_t                      rw_clear_addr_i,
    input page_addr_t                      rw_match_addr_i,
    input logic       [  ProgPoolIdxW-1:0] rw_ref_idx_i,
    input logic                            park_push_i,
    input logic       [  ReadPoolIdxW-1:0] park_push_rd_i,
    input logic       [       DieIdxW-1:0] park_push_die_i,
    input logic       [  ProgPoolIdxW-1:0] park_push_wait_i,
    input logic                            park_wake_i,
    input logic       [  ProgPoolIdxW-1:0] park_wake_idx_i,
    input logic                            hold_push_i,
    input logic       [  ReadPoolIdxW-1:0] hold_push_rd_i,
    input logic       [SectorsPerPage-1:0] hold_push_mask_i,
    input logic                            hold_push_failed_i,
    input logic                            hold_push_cpl_i,
    input logic                            hold_push_refresh_i,
    input logic                            hold_push_recon_i,
    input logic                            rep_set_i,
    input logic       [  ProgPoolIdxW-1:0] rep_set_idx_i,
    input logic                            rep_set_fail_i,
    input logic                            rep_set_drain_i
);

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  logic                      host_free_valid;
  logic [  ReadPoolIdxW-1:0] host_free_idx;
  logic                      addr_free_valid;
  logic [  ReadPoolIdxW-1:0] addr_free_idx;
  logic [    ReadPoolIdxW:0] rd_count;
  logic [    AddrCountW-1:0] addr_other_count;
  logic                      pg_free_valid;
  logic [  ProgPoolIdxW-1:0] pg_free_idx;
  logic [    ProgPoolIdxW:0] pg_np_count;
  logic [    ProgPoolIdxW:0] pg_er_count;
  logic [ ProgPoolDepth-1:0] pg_used;
  logic [ ProgPoolDepth-1:0] pg_parity;
  logic [ ProgPoolDepth-1:0] pg_erase;
  logic [ ProgPoolDepth-1:0] pg_data;
  logic [ ProgPoolDepth-1:0] pg_live;
  logic [ ProgPoolDepth-1:0] pg_await;
  logic [  ReadPoolIdxW-1:0] link_rdata;
  logic [  ProgPoolIdxW-1:0] pg_next;
  logic                      rw_hit;
  logic [  ProgPoolIdxW-1:0] rw_pool;
  logic                      rw_ref;
  logic                      rw_room;
  logic                      rw_clear_hit;
  logic [  ProgPoolIdxW-1:0] rw_clear_idx;
  logic                      rw_ref_other;
  logic                      park_pick_valid;
  logic [  ReadPoolIdxW-1:0] park_pick_rd;
  logic [       DieIdxW-1:0] park_pick_die;
  logic [        ParkIdxW:0] park_free_count;
  logic                      hold_valid;
  logic [  ReadPoolIdxW-1:0] hold_rd;
  logic [SectorsPerPage-1:0] hold_mask;
  logic                      hold_failed;
  logic                      hold_host_valid;
  logic [  ReadPoolIdxW-1:0] hold_host_rd;
  logic                      hold_host_refresh;
  logic                      hold_addr_valid;
  logic [  ReadPoolIdxW-1:0] hold_addr_rd;
  logic                      hold_addr_refresh;
  logic [SectorsPerPage-1:0] hold_addr_mask;
  logic                      hold_addr_recon;
  logic                      hold_recon_any;
  logic                      hold_host_cpl_any;
  logic                      hold_addr_cpl_any;
  logic                      rep_prog_valid;
  logic [  ProgPoolIdxW-1:0] rep_prog_idx;
  logic                      rep_erase_valid;
  logic [  ProgPoolIdxW-1:0] rep_erase_idx;
  logic                      rep_prog_any;
  logic                      rep_erase_any;
  logic [ ProgPoolDepth-1:0] rep_owed;
  logic [ ProgPoolDepth-1:0] rep_fail;
  logic [ ProgPoolDepth-1:0] rep_drain;

  mdn_sched_pools u_pools (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_alloc_host_i   (rd_alloc_host_i),
      .rd_alloc_addr_i   (rd_alloc_addr_i),
      .rd_alloc_recon_i  (rd_alloc_recon_i),
      .rd_free_i         (rd_free_i),
      .rd_free_idx_i     (rd_free_idx_i),
      .rd_late_free_i    (rd_late_free_i),
      .rd_late_free_idx_i(rd_late_free_idx_i),
      .host_free_valid_o (host_free_valid),
      .host_free_idx_o   (host_free_idx),
      .addr_free_valid_o (addr_free_valid),
      .addr_free_idx_o   (addr_free_idx),
      .rd_count_o        (rd_count),
      .addr_other_count_o(addr_other_count),
      .pg_alloc_i        (pg_alloc_i),
      .pg_alloc_parity_i (pg_alloc_parity_i),
      .pg_alloc_erase_i  (pg_alloc_erase_i),
      .pg_free_i         (pg_free_i),
      .pg_free_idx_i     (pg_free_idx_i),
      .pg_kind_we_i      (pg_kind_we_i),
      .pg_kind_idx_i     (pg_kind_idx_i),
      .pg_kind_data_i    (pg_kind_data_i),
      .pg_live_set_i     (pg_live_set_i),
      .pg_live_set_idx_i (pg_live_set_idx_i),
      .pg_live_clr_i     (pg_live_clr_i),
      .pg_live_clr_idx_i (pg_live_clr_idx_i),
      .pg_await_set_i    (pg_await_set_i),
      .pg_await_set_idx_i(pg_await_set_idx_i),
      .pg_await_clr_i    (pg_await_clr_i),
      .pg_await_clr_idx_i(pg_await_clr_idx_i),
      .pg_free_valid_o   (pg_free_valid),
      .pg_free_idx_o     (pg_free_idx),
      .pg_np_count_o     (pg_np_count),
      .pg_er_count_o     (pg_er_count),
      .pg_used_o         (pg_used),
      .pg_parity_o       (pg_parity),
      .pg_erase_o        (pg_erase),
      .pg_data_o         (pg_data),
      .pg_live_o         (pg_live),
      .pg_await_o        (pg_await),
      .rep_set_i         (rep_set_i),
      .rep_set_idx_i     (rep_set_idx_i),
      .rep_set_fail_i    (rep_set_fail_i),
      .rep_set_drain_i   (rep_set_drain_i),
      .rep_prog_pop_i    (rep_prog_pop_i),
      .rep_erase_pop_i   (rep_erase_pop_i),
      .rep_prog_valid_o  (rep_prog_valid),
      .rep_prog_idx_o    (rep_prog_idx),
      .rep_erase_valid_o (rep_erase_valid),
      .rep_erase_idx_o   (rep_erase_idx),
      .rep_prog_any_o    (rep_prog_any),
      .rep_erase_any_o   (rep_erase_any),
      .rep_owed_o        (rep_owed),
      .rep_fail_o        (rep_fail),
      .rep_drain_o       (rep_drain),
      .link_rd_en_i      (link_rd_en_i),
      .link_rd_idx_i     (link_rd_idx_i),
      .link_rd_data_o    (link_rdata),
      .link_wr_en_i      (link_wr_en_i),
      .link_wr_idx_i     (link_wr_idx_i),
      .link_wr_data_i    (link_wr_data_i),
      .pg_next_we_i      (pg_next_we_i),
      .pg_next_addr_i    (pg_next_addr_i),
      .pg_next_data_i    (pg_next_data_i),
      .pg_next_query_i   (pg_next_query_i),
      .pg_next_o         (pg_next),
      .rw_push_i         (rw_push_i),
      .rw_push_addr_i    (rw_push_addr_i),
      .rw_push_idx_i     (rw_push_idx_i),
      .rw_clear_i        (rw_clear_i),
      .rw_clear_addr_i   (rw_clear_addr_i),
      .rw_match_addr_i   (rw_match_addr_i),
      .rw_ref_idx_i      (rw_ref_idx_i),
      .rw_hit_o          (rw_hit),
      .rw_pool_o         (rw_pool),
      .rw_ref_o          (rw_ref),
      .rw_room_o         (rw_room),
      .rw_clear_hit_o    (rw_clear_hit),
      .rw_clear_idx_o    (rw_clear_idx),
      .rw_ref_other_o    (rw_ref_other),
      .park_push_i       (park_push_i),
      .park_push_rd_i    (park_push_rd_i),
      .park_push_die_i   (park_push_die_i),
      .park_push_wait_i  (park_push_wait_i),
      .park_pop_i        (park_pop_i),
      .park_wake_i       (park_wake_i),
      .park_wake_idx_i   (park_wake_idx_i),
      .park_pick_valid_o (park_pick_valid),
      .park_pick_rd_o    (park_pick_rd),
      .park_pick_die_o   (park_pick_die),
      .park_free_count_o (park_free_count),
      .hold_push_i       (hold_push_i),
      .hold_push_rd_i    (hold_push_rd_i),
      .hold_push_mask_i  (hold_push_mask_i),
      .hold_push_failed_i(hold_push_failed_i),
      .hold_push_cpl_i   (hold_push_cpl_i),
      .hold_push_refresh_i(hold_push_refresh_i),
      .hold_push_recon_i (hold_push_recon_i),
      .hold_pop_i        (hold_pop_i),
      .hold_valid_o      (hold_valid),
      .hold_rd_o         (hold_rd),
      .hold_mask_o       (hold_mask),
      .hold_failed_o     (hold_failed),
      .hold_host_pop_i   (hold_host_pop_i),
      .hold_host_valid_o (hold_host_valid),
      .hold_host_rd_o    (hold_host_rd),
      .hold_host_refresh_o(hold_host_refresh),
      .hold_addr_pop_i   (hold_addr_pop_i),
      .hold_addr_valid_o (hold_addr_valid),
      .hold_addr_rd_o    (hold_addr_rd),
      .hold_addr_refresh_o(hold_addr_refresh),
      .hold_addr_mask_o  (hold_addr_mask),
      .hold_addr_recon_o (hold_addr_recon),
      .hold_recon_any_o  (hold_recon_any),
      .hold_host_cpl_any_o(hold_host_cpl_any),
      .hold_addr_cpl_any_o(hold_addr_cpl_any)
  );

  // ---------------------------------------------------------------------------
  // Rules of the issue, state and output stages
  // ---------------------------------------------------------------------------

  logic [ReadPoolDepth-1:0] rd_used;
  logic [ReadPoolDepth-1:0] held;

  assign rd_used = u_pools.rd_used_q;
  assign held = u_pools.held_q;
  assign pg_used = u_pools.pg_used_q;
  assign pg_parity = u_pools.pg_parity_q;
  assign pg_erase = u_pools.pg_erase_q;

  // Allocate one read entry at a time from a free one, an address entry for GC and rebuild
  // only below its limit, and program entries only below the limits of the issue stage
  always_comb begin
    assume (32'(rd_alloc_host_i) + 32'(rd_alloc_addr_i) + 32'(rd_alloc_recon_i) <= 1);
    if (rd_alloc_host_i) begin
      assume (host_free_valid);
    end
    if (rd_alloc_addr_i || rd_alloc_recon_i) begin
      assume (addr_free_valid);
    end
    if (rd_alloc_addr_i) begin
      assume (32'(addr_other_count) < ReadAddrOtherMax);
    end
    if (pg_alloc_i) begin
      assume (pg_free_valid && !(pg_alloc_parity_i && pg_alloc_erase_i));
    end
    if (pg_alloc_i && !pg_alloc_parity_i) begin
      assume (32'(pg_np_count) < ProgNonParityMax);
    end
    if (pg_alloc_i && pg_alloc_erase_i) begin
      assume (32'(pg_er_count) < ProgPoolEraseLimit);
    end
    if (!pg_alloc_i) begin
      assume (!pg_alloc_parity_i && !pg_alloc_erase_i);
    end
    if (hold_pop_i) begin
      assume (hold_valid);
    end
    if (hold_host_pop_i) begin
      assume (hold_host_valid);
    end
    if (hold_addr_pop_i) begin
      assume (hold_addr_valid);
    end
    assume (32'(hold_pop_i) + 32'(hold_host_pop_i) + 32'(hold_addr_pop_i) <= 1);
    if (rep_prog_pop_i) begin
      assume (rep_prog_valid && !rep_erase_pop_i);
    end
    if (rep_erase_pop_i) begin
      assume (rep_erase_valid);
    end
    if (park_pop_i) begin
      assume (park_pick_valid);
    end
  end

  // Free only an entry in use and not held, each once, and hold only an entry in use
  always_comb begin
    if (rd_free_i) begin
      assume (32'(rd_free_idx_i) < ReadPoolDepth && rd_used[rd_free_idx_i] && !held[rd_free_idx_i]);
    end
    if (rd_late_free_i) begin
      assume (32'(rd_late_free_idx_i) < ReadPoolDepth && rd_used[rd_late_free_idx_i]
              && !held[rd_late_free_idx_i] && !hold_push_i);
      assume (!(rd_free_i && rd_free_idx_i == rd_late_free_idx_i));
    end
    if (hold_push_i) begin
      assume (32'(hold_push_rd_i) < ReadPoolDepth && rd_used[hold_push_rd_i]
              && !held[hold_push_rd_i]);
      assume (!(rd_free_i && rd_free_idx_i == hold_push_rd_i));
    end
    if (rep_set_i) begin
      assume (32'(rep_set_idx_i) < ProgPoolDepth && pg_used[rep_set_idx_i] && !rep_owed[rep_set_idx_i]
              && !(pg_free_i && pg_free_idx_i == rep_set_idx_i));
    end
    if (pg_free_i) begin
      assume (32'(pg_free_idx_i) < ProgPoolDepth && pg_used[pg_free_idx_i]
              && !rep_owed[pg_free_idx_i]);
      assume (!(u_pools.pg_free_q && pg_free_idx_i == u_pools.pg_free_idx_q));
    end
    if (rw_push_i) begin
      assume (rw_room);
    end
    if (park_push_i) begin
      assume (park_free_count != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Counts of the pool flags
  // ---------------------------------------------------------------------------

  // Count the program pool in groups of 16. The harness keeps each group's count from the
  // allocations and releases, so that every group has an invariant of its own.
  localparam int unsigned PgGroups = (ProgPoolDepth + 15) / 16;

  logic [    PgGroups-1:0][4:0] non_parity_group;
  logic [    PgGroups-1:0][4:0] erase_group;
  logic [    PgGroups-1:0][4:0] non_parity_group_q;
  logic [    PgGroups-1:0][4:0] erase_group_q;
  logic                         pg_alloc;
  logic                         pg_alloc_parity;
  logic                         pg_alloc_erase;
  logic                         pg_release;
  logic [ProgPoolIdxW-1:0]      pg_release_idx;

  assign pg_alloc = pg_alloc_i;
  assign pg_alloc_parity = pg_alloc_parity_i;
  assign pg_alloc_erase = pg_alloc_erase_i;
  assign pg_release = u_pools.pg_free_q;
  assign pg_release_idx = u_pools.pg_free_idx_q;

  always_comb begin
    for (int unsigned group = 0; group < PgGroups; group++) begin
      non_parity_group[group] = '0;
      erase_group[group] = '0;
      for (int unsigned idx = group * 16; idx < group * 16 + 16 && idx < ProgPoolDepth; idx++) begin
        non_parity_group[group] = non_parity_group[group] + 5'(pg_used[idx] && !pg_parity[idx]);
        erase_group[group] = erase_group[group] + 5'(pg_used[idx] && pg_erase[idx]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      non_parity_group_q <= '0;
      erase_group_q <= '0;
    end else begin
      for (int unsigned group = 0; group < PgGroups; group++) begin
        non_parity_group_q[group] <= non_parity_group_q[group]
            + 5'(pg_alloc && !pg_alloc_parity && 32'(pg_free_idx >> 4) == group)
            - 5'(pg_release && !pg_parity[pg_release_idx] && 32'(pg_release_idx >> 4) == group);
        erase_group_q[group] <= erase_group_q[group]
            + 5'(pg_alloc && pg_alloc_erase && 32'(pg_free_idx >> 4) == group)
            - 5'(pg_release && pg_erase[pg_release_idx] && 32'(pg_release_idx >> 4) == group);
      end
    end
  end

  // Count the GC and rebuild address entries in the same way, in two groups of 16
  localparam int unsigned AddrGroups = ReadPoolAddrDepth / 16;

  logic [AddrGroups-1:0][4:0] addr_group;
  logic [AddrGroups-1:0][4:0] addr_group_q;

  function automatic int unsigned addr_group_of(logic [ReadPoolIdxW-1:0] idx);
    logic [ReadPoolIdxW-1:0] slot;
    slot = idx - ReadPoolIdxW'(ReadPoolHostDepth);
    return 32'(slot[AddrIdxW-1:4]);
  endfunction

  function automatic logic addr_other_release(logic valid, logic [ReadPoolIdxW-1:0] idx,
                                              int unsigned group);
    logic [ReadPoolIdxW-1:0] slot;
    slot = idx - ReadPoolIdxW'(ReadPoolHostDepth);
    return valid && 32'(idx) >= ReadPoolHostDepth && !u_pools.addr_recon_q[slot[AddrIdxW-1:0]]
        && 32'(slot[AddrIdxW-1:4]) == group;
  endfunction

  always_comb begin
    for (int unsigned group = 0; group < AddrGroups; group++) begin
      addr_group[group] = '0;
      for (int unsigned slot = group * 16; slot < group * 16 + 16; slot++) begin
        addr_group[group] = addr_group[group] + 5'(rd_used[ReadPoolHostDepth+slot]
            && !u_pools.addr_recon_q[slot]);
      end
    end
  end

  // An address read allocated as GC or rebuild work, and never as reconstruction, counts
  // from its allocation, and a release counts unless the entry was a reconstruction read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_group_q <= '0;
    end else begin
      for (int unsigned group = 0; group < AddrGroups; group++) begin
        addr_group_q[group] <=
            addr_group_q[group] + 5'(rd_alloc_addr_i && addr_group_of(addr_free_idx) == group) -
            5'(addr_other_release(rd_free_i, rd_free_idx_i, group)) -
            5'(addr_other_release(rd_late_free_i, rd_late_free_idx_i, group));
      end
    end
  end

  logic [  AddrCountW:0] addr_other_flags;
  logic [ProgPoolIdxW:0] non_parity_count;
  logic [ProgPoolIdxW:0] erase_count;

  always_comb begin
    addr_other_flags = '0;
    for (int unsigned group = 0; group < AddrGroups; group++) begin
      addr_other_flags = addr_other_flags + (AddrCountW + 1)'(addr_group_q[group]);
    end
    non_parity_count = '0;
    erase_count = '0;
    for (int unsigned group = 0; group < PgGroups; group++) begin
      non_parity_count = non_parity_count + (ProgPoolIdxW + 1)'(non_parity_group_q[group]);
      erase_count = erase_count + (ProgPoolIdxW + 1)'(erase_group_q[group]);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_comb begin
    if (!first_q) begin
      // Supporting invariants: each free entry found is free and of its class
      if (host_free_valid) begin
        assert (32'(host_free_idx) < ReadPoolHostDepth && !rd_used[host_free_idx]);
      end
      if (addr_free_valid) begin
        assert (32'(addr_free_idx) >= ReadPoolHostDepth && 32'(addr_free_idx) < ReadPoolDepth
                && !rd_used[addr_free_idx]);
      end
      if (pg_free_valid) begin
        assert (32'(pg_free_idx) < ProgPoolDepth && !pg_used[pg_free_idx]);
      end

      // Every pool count equals its flags and stays within its limit
      if (Part == 0 || Part == 3) begin
        assert (pg_np_count == non_parity_count);
        assert (32'(non_parity_count) <= ProgNonParityMax);
        for (int unsigned group = 0; group < PgGroups; group++) begin
          assert (non_parity_group_q[group] == non_parity_group[group]);
        end
      end
      if (Part == 1 || Part == 3) begin
        assert (pg_er_count == erase_count);
        assert (32'(erase_count) <= ProgPoolEraseLimit);
        assert ((pg_used & pg_erase & pg_parity) == '0);
        for (int unsigned group = 0; group < PgGroups; group++) begin
          assert (erase_group_q[group] == erase_group[group]);
        end
      end
      if (Part != 2 && u_pools.pg_free_q) begin
        assert (32'(u_pools.pg_free_idx_q) < ProgPoolDepth && pg_used[u_pools.pg_free_idx_q]);
      end
      if (Part == 2 || Part == 3) begin
        assert ((AddrCountW + 1)'(addr_other_count) == addr_other_flags);
        assert (32'(addr_other_flags) <= ReadAddrOtherMax);
        for (int unsigned group = 0; group < AddrGroups; group++) begin
          assert (addr_group_q[group] == addr_group[group]);
        end
      end
    end
  end

  // Reach the limits
  always_comb begin
    if (!first_q) begin
      cover (32'(erase_count) == 2 && u_pools.pg_free_q);
      cover (park_free_count == '0);
      cover (u_pools.hold_count_q == 2 && 32'(addr_other_flags) == 1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{rd_count, pg_data, pg_live,
                            pg_await, link_rdata, pg_next, rw_hit, rw_pool, rw_ref, rw_clear_hit,
                            rw_clear_idx, rw_ref_other, park_pick_rd, park_pick_die, hold_rd,
                            hold_mask, hold_failed, hold_host_rd, hold_host_refresh, hold_addr_rd,
                            hold_addr_refresh, hold_addr_mask, hold_addr_recon, hold_recon_any,
                            hold_host_cpl_any, hold_addr_cpl_any, rep_prog_idx, rep_erase_idx,
                            rep_prog_any, rep_erase_any, rep_fail, rep_drain};

endmodule
