// Coverage test probes

// These blocks stand after every other process of the bench, because a process
// declared earlier would move the random streams of the processes after it.

// Count conditional map updates at the map cache's second stage, by outcome
`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && u_dut.u_mapc.s2_valid_q && u_dut.u_mapc.s2_q.kind == MapKindRequest &&
      u_dut.u_mapc.s2_q.op == MAP_COND_UPDATE) begin
    cond_update_hits += u_dut.u_mapc.s2_hit;
    cond_update_merges += u_dut.u_mapc.s2_merge;
    cond_update_misses += u_dut.u_mapc.s2_need_mshr;
  end
end
`endif

// Keep the most rewrite queue entries in use
`ifndef MDN_GATES
always @(posedge clk) begin
  if (rst_n && $countones(u_dut.u_sched.u_core.u_pools.rw_valid_q) > rewrite_peak) begin
    rewrite_peak = $countones(u_dut.u_sched.u_core.u_pools.rw_valid_q);
  end
end
`endif
