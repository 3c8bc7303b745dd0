// Dispatch fairness harness with rewrites and selection changes

module mdn_fv_sched_issue_ext
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    // Cycles a die may stay ready without its dispatch or drain
    parameter int unsigned Bound = 14,

    // Rewrites, and selection changes at least SelectGap cycles apart
    parameter bit          Extended  = 1'b1,
    parameter int unsigned SelectGap = 8
)
`include "mdn_fv_sched_issue.svh"
