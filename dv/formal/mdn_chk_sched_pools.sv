// Scheduler pool count checker

module mdn_chk_sched_pools
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [    ReadPoolDepth-1:0] rd_used_i,
    input logic [    ReadPoolDepth-1:0] held_i,
    input logic [ReadPoolAddrDepth-1:0] addr_recon_i,
    input logic [    ProgPoolDepth-1:0] pg_used_i,
    input logic [    ProgPoolDepth-1:0] pg_parity_i,
    input logic [    ProgPoolDepth-1:0] pg_erase_i,
    input logic [       ReadPoolIdxW:0] rd_count_i,
    input logic [       ReadPoolIdxW:0] hold_count_i,
    input logic [       AddrCountW-1:0] addr_other_count_i,
    input logic [       ProgPoolIdxW:0] pg_np_count_i,
    input logic [       ProgPoolIdxW:0] pg_er_count_i,
    input logic                         hold_pick_valid_i,
    input logic [     ReadPoolIdxW-1:0] hold_pick_i
);

  logic [ReadPoolAddrDepth-1:0] addr_other;

  assign addr_other = rd_used_i[ReadPoolDepth-1:ReadPoolHostDepth] & ~addr_recon_i;

  mdn_chk_sched_read_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_count_i) == $countones(
      rd_used_i
  ) && 32'(hold_count_i) == $countones(
      held_i
  ) && (held_i & ~rd_used_i) == '0 && (!hold_pick_valid_i || held_i[hold_pick_i]))
  else
    $error(
        "mdn sched pools: read pool count %0d against %0d entries in use",
        rd_count_i,
        $countones(
            rd_used_i
        )
    );

  mdn_chk_sched_addr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(addr_other_count_i) == $countones(
      addr_other
  ) && 32'(addr_other_count_i) <= ReadAddrOtherMax)
  else
    $error("mdn sched pools: %0d address entries held by GC and rebuild reads", addr_other_count_i);

  mdn_chk_sched_prog_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pg_np_count_i) == $countones(
      pg_used_i & ~pg_parity_i
  ) && 32'(pg_np_count_i) <= ProgNonParityMax && 32'(pg_er_count_i) == $countones(
      pg_used_i & pg_erase_i
  ) && 32'(pg_er_count_i) <= ProgPoolEraseLimit && (pg_used_i & pg_erase_i & pg_parity_i) == '0)
  else
    $error(
        "mdn sched pools: program pool counts %0d and %0d against their entries",
        pg_np_count_i,
        pg_er_count_i
    );

endmodule

bind mdn_sched_pools mdn_chk_sched_pools u_chk_sched_pools (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .rd_used_i         (rd_used_q),
    .held_i            (held_q),
    .addr_recon_i      (addr_recon_q),
    .pg_used_i         (pg_used_q),
    .pg_parity_i       (pg_parity_q),
    .pg_erase_i        (pg_erase_q),
    .rd_count_i        (rd_count_q),
    .hold_count_i      (hold_count_q),
    .addr_other_count_i(addr_other_count_q),
    .pg_np_count_i     (pg_np_count_q),
    .pg_er_count_i     (pg_er_count_q),
    .hold_pick_valid_i (hold_pick_valid_q),
    .hold_pick_i       (hold_pick_q)
);
