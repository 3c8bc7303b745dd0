// Dispatch fairness proof harness

module mdn_fv_sched_issue
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    // Cycles a die may stay ready without its dispatch or drain
    parameter int unsigned Bound = 14,

    // Rewrites and selection changes left out
    parameter bit          Extended  = 1'b0,
    parameter int unsigned SelectGap = 8
)
`include "mdn_fv_sched_issue.svh"
