// Scheduler descriptor pools and side queues

`include "mdn_assert.svh"

module mdn_sched_pools
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read pool: host entries first, address entries above them
    input  logic                    rd_alloc_host_i,
    input  logic                    rd_alloc_addr_i,
    input  logic                    rd_alloc_recon_i,
    input  logic                    rd_free_i,
    input  logic [ReadPoolIdxW-1:0] rd_free_idx_i,
    input  logic                    rd_late_free_i,
    input  logic [ReadPoolIdxW-1:0] rd_late_free_idx_i,
    output logic                    host_free_valid_o,
    output logic [ReadPoolIdxW-1:0] host_free_idx_o,
    output logic                    addr_free_valid_o,
    output logic [ReadPoolIdxW-1:0] addr_free_idx_o,
    output logic [  ReadPoolIdxW:0] rd_count_o,
    output logic [  AddrCountW-1:0] addr_other_count_o,

    // Program pool
    input  logic                     pg_alloc_i,
    input  logic                     pg_alloc_parity_i,
    input  logic                     pg_alloc_erase_i,
    input  logic                     pg_free_i,
    input  logic [ ProgPoolIdxW-1:0] pg_free_idx_i,
    input  logic                     pg_kind_we_i,
    input  logic [ ProgPoolIdxW-1:0] pg_kind_idx_i,
    input  logic                     pg_kind_data_i,
    input  logic                     pg_live_set_i,
    input  logic [ ProgPoolIdxW-1:0] pg_live_set_idx_i,
    input  logic                     pg_live_clr_i,
    input  logic [ ProgPoolIdxW-1:0] pg_live_clr_idx_i,
    input  logic                     pg_await_set_i,
    input  logic [ ProgPoolIdxW-1:0] pg_await_set_idx_i,
    input  logic                     pg_await_clr_i,
    input  logic [ ProgPoolIdxW-1:0] pg_await_clr_idx_i,
    output logic                     pg_free_valid_o,
    output logic [ ProgPoolIdxW-1:0] pg_free_idx_o,
    output logic [   ProgPoolIdxW:0] pg_np_count_o,
    output logic [   ProgPoolIdxW:0] pg_er_count_o,
    output logic [ProgPoolDepth-1:0] pg_used_o,
    output logic [ProgPoolDepth-1:0] pg_parity_o,
    output logic [ProgPoolDepth-1:0] pg_erase_o,
    output logic [ProgPoolDepth-1:0] pg_data_o,
    output logic [ProgPoolDepth-1:0] pg_live_o,
    output logic [ProgPoolDepth-1:0] pg_await_o,

    // Program and erase reports kept in their pool entries until their output queue has room.
    // A report leaves the list when the issue stage takes it.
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
    output logic [ProgPoolDepth-1:0] rep_drain_o,

    // Queue links. A read pop or a reconstruction reads a link, which comes out in the next
    // cycle. An entry taken off its queue keeps its die in its own link.
    input  logic                    link_rd_en_i,
    input  logic [ReadPoolIdxW-1:0] link_rd_idx_i,
    output logic [ReadPoolIdxW-1:0] link_rd_data_o,
    input  logic                    link_wr_en_i,
    input  logic [ReadPoolIdxW-1:0] link_wr_idx_i,
    input  logic [ReadPoolIdxW-1:0] link_wr_data_i,
    input  logic                    pg_next_we_i,
    input  logic [ProgPoolIdxW-1:0] pg_next_addr_i,
    input  logic [ProgPoolIdxW-1:0] pg_next_data_i,
    input  logic [ProgPoolIdxW-1:0] pg_next_query_i,
    output logic [ProgPoolIdxW-1:0] pg_next_o,

    // Rewrite queue
    input  logic                          rw_push_i,
    input  page_addr_t                    rw_push_addr_i,
    input  logic       [ProgPoolIdxW-1:0] rw_push_idx_i,
    input  logic                          rw_clear_i,
    input  page_addr_t                    rw_clear_addr_i,
    input  page_addr_t                    rw_match_addr_i,
    input  logic       [ProgPoolIdxW-1:0] rw_ref_idx_i,
    output logic                          rw_hit_o,
    output logic       [ProgPoolIdxW-1:0] rw_pool_o,
    output logic                          rw_ref_o,
    output logic                          rw_room_o,
    output logic                          rw_clear_hit_o,
    output logic       [ProgPoolIdxW-1:0] rw_clear_idx_o,
    output logic                          rw_ref_other_o,

    // Parked address reads
    input  logic                    park_push_i,
    input  logic [ReadPoolIdxW-1:0] park_push_rd_i,
    input  logic [     DieIdxW-1:0] park_push_die_i,
    input  logic [ProgPoolIdxW-1:0] park_push_wait_i,
    input  logic                    park_pop_i,
    input  logic                    park_wake_i,
    input  logic [ProgPoolIdxW-1:0] park_wake_idx_i,
    output logic                    park_pick_valid_o,
    output logic [ReadPoolIdxW-1:0] park_pick_rd_o,
    output logic [     DieIdxW-1:0] park_pick_die_o,
    output logic [      ParkIdxW:0] park_free_count_o,

    // Reads held until their output queues have room. A held read owes its completion
    // (with a refresh flag), its reconstruction requests, or a completion and then its
    // requests. The mask of a host entry is its own sector, which the output stage takes
    // from the entry, so it reads as zero here.
    input  logic                      hold_push_i,
    input  logic [  ReadPoolIdxW-1:0] hold_push_rd_i,
    input  logic [SectorsPerPage-1:0] hold_push_mask_i,
    input  logic                      hold_push_failed_i,
    input  logic                      hold_push_cpl_i,
    input  logic                      hold_push_refresh_i,
    input  logic                      hold_push_recon_i,
    input  logic                      hold_pop_i,
    output logic                      hold_valid_o,
    output logic [  ReadPoolIdxW-1:0] hold_rd_o,
    output logic [SectorsPerPage-1:0] hold_mask_o,
    output logic                      hold_failed_o,
    input  logic                      hold_host_pop_i,
    output logic                      hold_host_valid_o,
    output logic [  ReadPoolIdxW-1:0] hold_host_rd_o,
    output logic                      hold_host_refresh_o,
    input  logic                      hold_addr_pop_i,
    output logic                      hold_addr_valid_o,
    output logic [  ReadPoolIdxW-1:0] hold_addr_rd_o,
    output logic                      hold_addr_refresh_o,
    output logic [SectorsPerPage-1:0] hold_addr_mask_o,
    output logic                      hold_addr_recon_o,
    output logic                      hold_recon_any_o,
    output logic                      hold_host_cpl_any_o,
    output logic                      hold_addr_cpl_any_o
);

  localparam int unsigned RdCountW = ReadPoolIdxW + 1;
  localparam int unsigned PgCountW = ProgPoolIdxW + 1;
  localparam int unsigned FreeGroupW = 16;
  localparam int unsigned FreeGroupIdxW = $clog2(FreeGroupW);
  localparam int unsigned PgFreeGroups = (ProgPoolDepth + FreeGroupW - 1) / FreeGroupW;
  // Read pool flags and link lanes padded to a power of two, so that no index passes their end
  localparam int unsigned ReadPoolSpan = 1 << ReadPoolIdxW;
  localparam int unsigned LinkLaneSpan = 1 << LinkLaneW;

  logic       [    ReadPoolDepth-1:0]                   rd_used_q;
  logic       [    ReadPoolDepth-1:0]                   host_free_vec;
  logic       [    ReadPoolDepth-1:0]                   addr_free_vec;
  logic       [ReadPoolAddrDepth-1:0]                   addr_recon_q;
  logic       [         RdCountW-1:0]                   rd_count_q;
  logic       [       AddrCountW-1:0]                   addr_other_count_q;
  logic                                                 rd_alloc;
  logic       [     ReadPoolIdxW-1:0]                   rd_alloc_idx;

  logic       [    ProgPoolDepth-1:0]                   pg_used_q;
  logic       [     PgFreeGroups-1:0]                   pg_group_free;
  logic       [    FreeGroupIdxW-1:0]                   pg_group_idx       [     PgFreeGroups];
  logic       [    ProgPoolDepth-1:0]                   pg_parity_q;
  logic       [     ProgPoolSpan-1:0]                   pg_parity_span;
  logic       [     ProgPoolSpan-1:0]                   pg_erase_span;
  logic       [    ProgPoolDepth-1:0]                   pg_erase_q;
  logic       [    ProgPoolDepth-1:0]                   pg_data_q;
  logic       [    ProgPoolDepth-1:0]                   pg_live_q;
  logic       [    ProgPoolDepth-1:0]                   pg_await_q;
  logic       [         PgCountW-1:0]                   pg_np_count_q;
  logic                                                 pg_free_q;
  logic       [     ProgPoolIdxW-1:0]                   pg_free_idx_q;
  logic       [         PgCountW-1:0]                   pg_er_count_q;
  logic       [    ProgPoolDepth-1:0][ProgPoolIdxW-1:0] pg_next_q;
  logic       [     ProgPoolSpan-1:0][ProgPoolIdxW-1:0] pg_next_span;

  logic       [     RewriteDepth-1:0]                   rw_valid_q;
  page_addr_t                                           rw_addr_q          [     RewriteDepth];
  logic       [     ProgPoolIdxW-1:0]                   rw_idx_q           [     RewriteDepth];
  logic       [     RewriteDepth-1:0]                   rw_clear_mask;
  logic       [      RewriteIdxW-1:0]                   rw_slot;

  logic       [        ParkDepth-1:0]                   park_valid_q;
  logic       [        ParkDepth-1:0]                   park_ready_q;
  logic       [     ReadPoolIdxW-1:0]                   park_rd_q          [        ParkDepth];
  logic       [          DieIdxW-1:0]                   park_die_q         [        ParkDepth];
  logic       [     ProgPoolIdxW-1:0]                   park_wait_q        [        ParkDepth];
  logic       [         ParkIdxW-1:0]                   park_pick;
  logic       [         ParkIdxW-1:0]                   park_slot;


  logic       [    ReadPoolDepth-1:0]                   held_q;
  logic       [    ReadPoolDepth-1:0]                   held_cpl;
  logic                                                 hold_recon_later;
  logic       [    ReadPoolDepth-1:0]                   held_recon;
  logic                                                 held_drop;
  logic       [    ReadPoolDepth-1:0]                   held_failed_q;
  logic       [   SectorsPerPage-1:0]                   held_addr_mask_q   [ReadPoolAddrDepth];
  logic       [         RdCountW-1:0]                   hold_count_q;
  logic       [     ReadPoolIdxW-1:0]                   hold_ptr_q;
  logic       [     ReadPoolIdxW-1:0]                   hold_addr_ptr_q;
  logic       [         HeldRunW-1:0]                   hold_run_q;
  logic                                                 hold_pick_valid_q;
  logic       [     ReadPoolIdxW-1:0]                   hold_pick_q;
  logic       [    ReadPoolDepth-1:0]                   held_host;
  logic       [    ReadPoolDepth-1:0]                   held_addr;
  logic       [    ReadPoolDepth-1:0]                   held_host_late;
  logic       [    ReadPoolDepth-1:0]                   held_addr_late;
  logic                                                 host_found_late;
  logic       [     ReadPoolIdxW-1:0]                   host_idx_late;
  logic                                                 host_found_any;
  logic       [     ReadPoolIdxW-1:0]                   host_idx_any;
  logic                                                 addr_found_late;
  logic       [     ReadPoolIdxW-1:0]                   addr_idx_late;
  logic                                                 addr_found_any;
  logic       [     ReadPoolIdxW-1:0]                   addr_idx_any;
  logic                                                 hold_run_done;
  logic                                                 hold_take_addr;
  logic       [     ReadPoolIdxW-1:0]                   hold_idx_next;

  logic       [        LinkLaneW-1:0]                   link_rd_lane_q;
  logic       [        LinkWordW-1:0]                   link_rd_word;
  logic       [     LinkLaneSpan-1:0][ReadPoolIdxW-1:0] link_rd_span;
  logic       [     ReadPoolSpan-1:0]                   held_failed_span;
  logic       [        LinkWordW-1:0]                   link_wr_word;
  logic       [        LinkWordW-1:0]                   link_wr_mask;
  logic       [        LinkLaneW-1:0]                   link_wr_lane;
  logic       [        LinkLaneW-1:0]                   link_rd_lane;
  logic       [     LinkWordIdxW-1:0]                   link_wr_addr;
  logic       [     LinkWordIdxW-1:0]                   link_rd_addr;

  // Entry classes and link positions
  function automatic logic is_addr(logic [ReadPoolIdxW-1:0] idx);
    return 32'(idx) >= ReadPoolHostDepth;
  endfunction

  function automatic logic [AddrIdxW-1:0] addr_slot(logic [ReadPoolIdxW-1:0] idx);
    return AddrIdxW'(32'(idx) - ReadPoolHostDepth);
  endfunction

  // Lane and word of an entry's link
  function automatic logic [LinkLaneW+LinkWordIdxW-1:0] link_place(logic [ReadPoolIdxW-1:0] idx);
    return {LinkLaneW'(idx >> LinkWordIdxW), idx[LinkWordIdxW-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  // Find a free host entry and a free address entry
  always_comb begin
    for (int unsigned idx = 0; idx < ReadPoolDepth; idx++) begin
      host_free_vec[idx] = !rd_used_q[idx] && (idx < ReadPoolHostDepth);
      addr_free_vec[idx] = !rd_used_q[idx] && (idx >= ReadPoolHostDepth);
    end
    {host_free_valid_o, host_free_idx_o} = first_set_rd(host_free_vec);
    {addr_free_valid_o, addr_free_idx_o} = first_set_rd(addr_free_vec);
  end

  assign rd_alloc = rd_alloc_host_i || rd_alloc_addr_i || rd_alloc_recon_i;
  assign rd_alloc_idx = rd_alloc_host_i ? host_free_idx_o : addr_free_idx_o;

  always_comb begin
    pg_group_free = '0;
    pg_group_idx  = '{default: '0};
    for (int group = 0; group < PgFreeGroups; group++) begin
      for (int idx = FreeGroupW - 1; idx >= 0; idx--) begin
        if (group * FreeGroupW + idx < ProgPoolDepth && !pg_used_q[group*FreeGroupW+idx]) begin
          pg_group_free[group] = 1'b1;
          pg_group_idx[group]  = FreeGroupIdxW'(idx);
        end
      end
    end
    pg_free_valid_o = 1'b0;
    pg_free_idx_o   = '0;
    for (int group = PgFreeGroups - 1; group >= 0; group--) begin
      if (pg_group_free[group]) begin
        pg_free_valid_o = 1'b1;
        pg_free_idx_o   = ProgPoolIdxW'(group * FreeGroupW + int'(pg_group_idx[group]));
      end
    end
  end

  // Match a host read against the failed pages awaiting rewrite
  always_comb begin
    rw_hit_o  = 1'b0;
    rw_pool_o = '0;
    for (int unsigned entry = 0; entry < RewriteDepth; entry++) begin
      if (rw_valid_q[entry] && rw_addr_q[entry] == rw_match_addr_i) begin
        rw_hit_o  = 1'b1;
        rw_pool_o = rw_idx_q[entry];
      end
    end
  end

  // Rewrite entries that refer to a pool entry, and a free slot
  always_comb begin
    rw_ref_o  = 1'b0;
    rw_room_o = 1'b0;
    rw_slot   = '0;
    for (int entry = RewriteDepth - 1; entry >= 0; entry--) begin
      if (rw_valid_q[entry] && rw_idx_q[entry] == rw_ref_idx_i) begin
        rw_ref_o = 1'b1;
      end
      if (!rw_valid_q[entry]) begin
        rw_room_o = 1'b1;
        rw_slot   = RewriteIdxW'(entry);
      end
    end
  end

  // Entries released by a fail_clear
  always_comb begin
    rw_clear_mask  = '0;
    rw_clear_idx_o = '0;
    rw_clear_hit_o = 1'b0;
    rw_ref_other_o = 1'b0;
    for (int unsigned entry = 0; entry < RewriteDepth; entry++) begin
      if (rw_valid_q[entry] && rw_addr_q[entry] == rw_clear_addr_i) begin
        rw_clear_mask[entry] = 1'b1;
        rw_clear_idx_o = rw_idx_q[entry];
        rw_clear_hit_o = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < RewriteDepth; entry++) begin
      if (rw_valid_q[entry] && !rw_clear_mask[entry] && rw_idx_q[entry] == rw_clear_idx_o) begin
        rw_ref_other_o = 1'b1;
      end
    end
  end

  // Find a parked read whose program has reported, a free slot, and the free count
  always_comb begin
    park_pick_valid_o = 1'b0;
    park_pick = '0;
    park_slot = '0;
    park_free_count_o = '0;
    for (int entry = ParkDepth - 1; entry >= 0; entry--) begin
      if (park_valid_q[entry] && park_ready_q[entry]) begin
        park_pick_valid_o = 1'b1;
        park_pick = ParkIdxW'(entry);
      end
      if (!park_valid_q[entry]) begin
        park_slot = ParkIdxW'(entry);
        park_free_count_o = park_free_count_o + 1'b1;
      end
    end
  end

  // Pick the next read held for reconstruction at or after the one taken last, round the host
  // entries, and the next held address read the same way round the address entries. A read
  // that still owes its completion sends that first.
  assign held_recon = held_q & ~held_cpl;

  always_comb begin
    for (int unsigned idx = 0; idx < ReadPoolDepth; idx++) begin
      held_host[idx] = held_recon[idx] && (idx < ReadPoolHostDepth);
      held_addr[idx] = held_recon[idx] && (idx >= ReadPoolHostDepth);
      held_host_late[idx] = held_host[idx] && (ReadPoolIdxW'(idx) >= hold_ptr_q);
      held_addr_late[idx] = held_addr[idx] && (ReadPoolIdxW'(idx) >= hold_addr_ptr_q);
    end
    {host_found_late, host_idx_late} = first_set_rd(held_host_late);
    {host_found_any, host_idx_any}   = first_set_rd(held_host);
    {addr_found_late, addr_idx_late} = first_set_rd(held_addr_late);
    {addr_found_any, addr_idx_any}   = first_set_rd(held_addr);
  end

  // Take host reads first, because their completion time is bounded, and a GC or rebuild read
  // after every HeldHostRun host reads, so that relocation keeps going under host reads
  assign hold_run_done  = (hold_run_q == HeldRunW'(HeldHostRun));
  assign hold_take_addr = addr_found_any && (!host_found_any || hold_run_done);
  always_comb begin
    if (hold_take_addr) begin
      hold_idx_next = addr_found_late ? addr_idx_late : addr_idx_any;
    end else begin
      hold_idx_next = host_found_late ? host_idx_late : host_idx_any;
    end
  end

  assign hold_valid_o = hold_pick_valid_q;
  assign hold_rd_o = hold_pick_q;
  assign hold_mask_o = is_addr(hold_pick_q) ? held_addr_mask_q[addr_slot(hold_pick_q)] : '0;
  assign held_failed_span = ReadPoolSpan'(held_failed_q);
  assign hold_failed_o = held_failed_span[hold_pick_q];

  // Heads of the held completions and the owed reports
  mdn_sched_owed u_owed (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .hold_push_i        (hold_push_i),
      .hold_push_rd_i     (hold_push_rd_i),
      .hold_push_cpl_i    (hold_push_cpl_i),
      .hold_push_refresh_i(hold_push_refresh_i),
      .hold_push_recon_i  (hold_push_recon_i),
      .held_i             (held_q),
      .hold_host_pop_i    (hold_host_pop_i),
      .hold_host_valid_o  (hold_host_valid_o),
      .hold_host_rd_o     (hold_host_rd_o),
      .hold_host_refresh_o(hold_host_refresh_o),
      .hold_addr_pop_i    (hold_addr_pop_i),
      .hold_addr_valid_o  (hold_addr_valid_o),
      .hold_addr_rd_o     (hold_addr_rd_o),
      .hold_addr_refresh_o(hold_addr_refresh_o),
      .hold_addr_recon_o  (hold_addr_recon_o),
      .held_cpl_o         (held_cpl),
      .hold_recon_later_o (hold_recon_later),
      .hold_host_cpl_any_o(hold_host_cpl_any_o),
      .hold_addr_cpl_any_o(hold_addr_cpl_any_o),
      .pg_used_i          (pg_used_q),
      .pg_erase_i         (pg_erase_q),
      .pg_live_i          (pg_live_q),
      .pg_free_i          (pg_free_i),
      .pg_free_idx_i      (pg_free_idx_i),
      .rep_set_i          (rep_set_i),
      .rep_set_idx_i      (rep_set_idx_i),
      .rep_set_fail_i     (rep_set_fail_i),
      .rep_set_drain_i    (rep_set_drain_i),
      .rep_prog_pop_i     (rep_prog_pop_i),
      .rep_erase_pop_i    (rep_erase_pop_i),
      .rep_prog_valid_o   (rep_prog_valid_o),
      .rep_prog_idx_o     (rep_prog_idx_o),
      .rep_erase_valid_o  (rep_erase_valid_o),
      .rep_erase_idx_o    (rep_erase_idx_o),
      .rep_prog_any_o     (rep_prog_any_o),
      .rep_erase_any_o    (rep_erase_any_o),
      .rep_owed_o         (rep_owed_o),
      .rep_fail_o         (rep_fail_o),
      .rep_drain_o        (rep_drain_o)
  );

  // The mask of an owed address completion, and whether any held read still owes requests
  assign hold_addr_mask_o = held_addr_mask_q[addr_slot(hold_addr_rd_o)];
  assign hold_recon_any_o = (held_recon != '0) || hold_recon_later;

  // Read the link word, and keep the lane for the next cycle
  assign link_rd_span = (LinkLaneSpan * ReadPoolIdxW)'(link_rd_word);
  assign link_rd_data_o = link_rd_span[link_rd_lane_q];
  assign {link_wr_lane, link_wr_addr} = link_place(link_wr_idx_i);
  assign {link_rd_lane, link_rd_addr} = link_place(link_rd_idx_i);
  assign link_wr_word = LinkWordW'(link_wr_data_i) << (link_wr_lane * ReadPoolIdxW);
  assign link_wr_mask = LinkWordW'({ReadPoolIdxW{1'b1}}) << (link_wr_lane * ReadPoolIdxW);

  mdn_ram_2p #(
      .Words(LinkWords),
      .Width(LinkWordW)
  ) u_links (
      .clk_i    (clk_i),
      .wr_en_i  (link_wr_en_i),
      .wr_addr_i(link_wr_addr),
      .wr_data_i(link_wr_word),
      .wr_mask_i(link_wr_mask),
      .rd_en_i  (link_rd_en_i),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(link_rd_word)
  );

  assign park_pick_rd_o = park_rd_q[park_pick];
  assign park_pick_die_o = park_die_q[park_pick];
  assign pg_next_span = (ProgPoolSpan * ProgPoolIdxW)'(pg_next_q);
  assign pg_next_o = pg_next_span[pg_next_query_i];
  assign pg_parity_span = ProgPoolSpan'(pg_parity_q);
  assign pg_erase_span = ProgPoolSpan'(pg_erase_q);
  assign rd_count_o = rd_count_q;
  assign addr_other_count_o = addr_other_count_q;
  assign pg_np_count_o = pg_np_count_q;
  assign pg_er_count_o = pg_er_count_q;
  assign pg_used_o = pg_used_q;
  assign pg_parity_o = pg_parity_q;
  assign pg_erase_o = pg_erase_q;
  assign pg_data_o = pg_data_q;
  assign pg_live_o = pg_live_q;
  assign pg_await_o = pg_await_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // Read pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_used_q <= '0;
      addr_recon_q <= '0;
      rd_count_q <= '0;
      addr_other_count_q <= '0;
    end else begin
      if (rd_alloc) begin
        rd_used_q[rd_alloc_idx] <= 1'b1;
      end
      if (rd_alloc_addr_i || rd_alloc_recon_i) begin
        addr_recon_q[addr_slot(rd_alloc_idx)] <= rd_alloc_recon_i;
      end
      if (rd_free_i) begin
        rd_used_q[rd_free_idx_i] <= 1'b0;
      end
      if (rd_late_free_i) begin
        rd_used_q[rd_late_free_idx_i] <= 1'b0;
      end
      rd_count_q <= rd_count_q + RdCountW'(rd_alloc) - RdCountW'(rd_free_i)
          - RdCountW'(rd_late_free_i);
      addr_other_count_q <= addr_other_count_q + AddrCountW'(rd_alloc_addr_i)
          - AddrCountW'(rd_free_i && is_addr(
          rd_free_idx_i
      ) && !addr_recon_q[addr_slot(
          rd_free_idx_i
      )]) - AddrCountW'(rd_late_free_i && is_addr(
          rd_late_free_idx_i
      ) && !addr_recon_q[addr_slot(
          rd_late_free_idx_i
      )]);
    end
  end

  // Held reads
  assign held_drop = hold_pop_i || hold_host_pop_i || (hold_addr_pop_i && !hold_addr_recon_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      hold_count_q <= '0;
      hold_ptr_q <= '0;
      hold_addr_ptr_q <= ReadPoolIdxW'(ReadPoolHostDepth);
      hold_run_q <= '0;
      hold_pick_valid_q <= 1'b0;
      hold_pick_q <= '0;
    end else begin
      hold_count_q <= hold_count_q + RdCountW'(hold_push_i) - RdCountW'(held_drop);
      if (hold_push_i) begin
        held_q[hold_push_rd_i] <= 1'b1;
      end

      // Move the pointer of the taken read's class past it and count the host run
      if (hold_pop_i && is_addr(hold_pick_q)) begin
        held_q[hold_pick_q] <= 1'b0;
        hold_addr_ptr_q <= (hold_pick_q == ReadPoolIdxW'(ReadPoolDepth - 1)) ?
            ReadPoolIdxW'(ReadPoolHostDepth) : hold_pick_q + 1'b1;
        hold_run_q <= '0;
      end else if (hold_pop_i) begin
        held_q[hold_pick_q] <= 1'b0;
        hold_ptr_q <= (32'(hold_pick_q) == ReadPoolHostDepth - 1) ? '0 : hold_pick_q + 1'b1;
        if (!hold_run_done) begin
          hold_run_q <= hold_run_q + 1'b1;
        end
      end

      // Release a read whose owed completion is taken, unless its requests remain
      if (hold_host_pop_i || (hold_addr_pop_i && !hold_addr_recon_o)) begin
        held_q[hold_host_pop_i ? hold_host_rd_o : hold_addr_rd_o] <= 1'b0;
      end

      // Pick again a cycle after a pop, once the taken read has left the vector
      hold_pick_valid_q <= !hold_pop_i && (host_found_any || addr_found_any);
      hold_pick_q <= hold_idx_next;
    end
  end

  // Marks of held reads are only read behind a set held bit, so they need no reset
  always_ff @(posedge clk_i) begin
    if (hold_push_i) begin
      held_failed_q[hold_push_rd_i] <= hold_push_failed_i;
      if (is_addr(hold_push_rd_i)) begin
        held_addr_mask_q[addr_slot(hold_push_rd_i)] <= hold_push_mask_i;
      end
    end
    if (pg_next_we_i) begin
      pg_next_q[pg_next_addr_i] <= pg_next_data_i;
    end
  end

  // Lane of the link read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rd_lane_q <= '0;
    end else begin
      if (link_rd_en_i) begin
        link_rd_lane_q <= link_rd_lane;
      end
    end
  end

  // Program pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pg_used_q <= '0;
      pg_parity_q <= '0;
      pg_erase_q <= '0;
      pg_data_q <= '0;
      pg_live_q <= '0;
      pg_await_q <= '0;
      pg_np_count_q <= '0;
      pg_er_count_q <= '0;
      pg_free_q <= 1'b0;
      pg_free_idx_q <= '0;
    end else begin
      // Release a freed entry a cycle late, so that the state stage's free
      // decision does not run on into the index mux and the counts. The entry
      // stays used meanwhile and the counts only err on the full side.
      pg_free_q <= pg_free_i;
      pg_free_idx_q <= pg_free_idx_i;
      if (pg_alloc_i) begin
        pg_used_q[pg_free_idx_o]   <= 1'b1;
        pg_parity_q[pg_free_idx_o] <= pg_alloc_parity_i;
        pg_erase_q[pg_free_idx_o]  <= pg_alloc_erase_i;
      end
      if (pg_free_q) begin
        pg_used_q[pg_free_idx_q] <= 1'b0;
      end
      if (pg_kind_we_i) begin
        pg_data_q[pg_kind_idx_i] <= pg_kind_data_i;
      end
      if (pg_await_set_i) begin
        pg_await_q[pg_await_set_idx_i] <= 1'b1;
      end else if (pg_await_clr_i) begin
        pg_await_q[pg_await_clr_idx_i] <= 1'b0;
      end
      if (pg_live_set_i) begin
        pg_live_q[pg_live_set_idx_i] <= 1'b1;
      end else if (pg_live_clr_i) begin
        pg_live_q[pg_live_clr_idx_i] <= 1'b0;
      end
      pg_np_count_q <= pg_np_count_q + PgCountW'(pg_alloc_i && !pg_alloc_parity_i)
          - PgCountW'(pg_free_q && !pg_parity_span[pg_free_idx_q]);
      pg_er_count_q <= pg_er_count_q + PgCountW'(pg_alloc_i && pg_alloc_erase_i)
          - PgCountW'(pg_free_q && pg_erase_span[pg_free_idx_q]);
    end
  end

  // Rewrite queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_valid_q <= '0;
      for (int unsigned entry = 0; entry < RewriteDepth; entry++) begin
        rw_addr_q[entry] <= '0;
        rw_idx_q[entry]  <= '0;
      end
    end else begin
      if (rw_clear_i) begin
        rw_valid_q <= rw_valid_q & ~rw_clear_mask;
      end
      if (rw_push_i) begin
        rw_valid_q[rw_slot] <= 1'b1;
        rw_addr_q[rw_slot]  <= rw_push_addr_i;
        rw_idx_q[rw_slot]   <= rw_push_idx_i;
      end
    end
  end

  // Parked address reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_ready_q <= '0;
      for (int unsigned entry = 0; entry < ParkDepth; entry++) begin
        park_rd_q[entry]   <= '0;
        park_die_q[entry]  <= '0;
        park_wait_q[entry] <= '0;
      end
    end else begin
      if (park_pop_i) begin
        park_valid_q[park_pick] <= 1'b0;
      end
      for (int unsigned entry = 0; entry < ParkDepth; entry++) begin
        if (park_wake_i && park_valid_q[entry] && park_wait_q[entry] == park_wake_idx_i) begin
          park_ready_q[entry] <= 1'b1;
        end
      end
      if (park_push_i) begin
        park_valid_q[park_slot] <= 1'b1;
        park_ready_q[park_slot] <= 1'b0;
        park_rd_q[park_slot] <= park_push_rd_i;
        park_die_q[park_slot] <= park_push_die_i;
        park_wait_q[park_slot] <= park_push_wait_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDN_ASSERT(mdn_sched_pools_rd_count, 32'(rd_count_q) <= ReadPoolDepth)
  `MDN_ASSERT(mdn_sched_pools_addr_other_limit, 32'(addr_other_count_q) <= ReadAddrOtherMax)
  `MDN_ASSERT(mdn_sched_pools_rd_alloc_kind, $onehot0({rd_alloc_host_i, rd_alloc_addr_i,
                                                       rd_alloc_recon_i}))
  `MDN_ASSERT(mdn_sched_pools_pg_np_limit, 32'(pg_np_count_q) <= ProgNonParityMax)
  `MDN_ASSERT(mdn_sched_pools_pg_erase_limit, 32'(pg_er_count_q) <= ProgPoolEraseLimit)
  `MDN_ASSERT(mdn_sched_pools_host_alloc_free, rd_alloc_host_i |-> host_free_valid_o)
  `MDN_ASSERT(mdn_sched_pools_addr_alloc_free,
              rd_alloc_addr_i || rd_alloc_recon_i |-> addr_free_valid_o)
  `MDN_ASSERT(mdn_sched_pools_pg_alloc_free, pg_alloc_i |-> pg_free_valid_o)
  `MDN_ASSERT(mdn_sched_pools_rd_free_used, rd_free_i |-> rd_used_q[rd_free_idx_i])
  `MDN_ASSERT(mdn_sched_pools_pg_free_used, pg_free_i |-> pg_used_q[pg_free_idx_i])
  `MDN_ASSERT(mdn_sched_pools_pg_free_once,
              pg_free_i && pg_free_q |-> pg_free_idx_i != pg_free_idx_q)
  `MDN_ASSERT(mdn_sched_pools_pg_free_idle,
              pg_free_i |-> !pg_live_q[pg_free_idx_i] || pg_live_clr_i)
  `MDN_ASSERT(mdn_sched_pools_rw_push_room, rw_push_i |-> rw_room_o)
  `MDN_ASSERT(mdn_sched_pools_park_push_room, park_push_i |-> park_free_count_o != '0)
  `MDN_ASSERT(mdn_sched_pools_park_pop_ready, park_pop_i |-> park_pick_valid_o)
  `MDN_ASSERT(
      mdn_sched_pools_rd_late_free_used,
      rd_late_free_i |-> rd_used_q[rd_late_free_idx_i] && !(rd_free_i && rd_free_idx_i == rd_late_free_idx_i))
  `MDN_ASSERT(mdn_sched_pools_hold_push_used, hold_push_i |-> rd_used_q[hold_push_rd_i])
  `MDN_ASSERT(mdn_sched_pools_hold_push_new, hold_push_i |-> !held_q[hold_push_rd_i])
  `MDN_ASSERT(mdn_sched_pools_hold_pop_valid,
              hold_pop_i |-> hold_pick_valid_q && held_q[hold_pick_q])
  `MDN_ASSERT(mdn_sched_pools_hold_count, 32'(hold_count_q) <= 32'(rd_count_q))
  `MDN_ASSERT(mdn_sched_pools_hold_ptr_range, 32'(hold_ptr_q) < ReadPoolHostDepth && is_addr(
              hold_addr_ptr_q) && 32'(hold_addr_ptr_q) < ReadPoolDepth)
  `MDN_ASSERT(mdn_sched_pools_hold_run, hold_pop_i && !is_addr(hold_pick_q
                                        ) && hold_run_done |-> $past(!addr_found_any))
  `MDN_ASSERT(mdn_sched_pools_held_freed, rd_free_i |-> !held_q[rd_free_idx_i])
  `MDN_ASSERT(mdn_sched_pools_link_range,
              link_wr_en_i |-> 32'(link_wr_idx_i) < ReadPoolDepth && 32'(link_wr_lane) < LinkLanes)
  `MDN_ASSERT(mdn_sched_pools_hold_one_pop, $onehot0({hold_pop_i, hold_host_pop_i, hold_addr_pop_i}))
  `MDN_ASSERT(mdn_sched_pools_hold_recon_pick, hold_pick_valid_q |-> !held_cpl[hold_pick_q])
  `MDN_COVER(mdn_sched_pools_cover_hold_many, 32'(hold_count_q) > 16)
  `MDN_COVER(mdn_sched_pools_cover_host_full, !host_free_valid_o)
  `MDN_COVER(mdn_sched_pools_cover_rw_full, rw_valid_q == '1)
  `MDN_COVER(mdn_sched_pools_cover_park_full, park_valid_q == '1)

endmodule
