// Dispatch fairness harness with rewrites and selection changes

module mdn_fv_sched_issue_ext
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    // Cycles a die may stay ready without its dispatch or drain
    parameter int unsigned Bound = 24,

    // Rewrites, and selection changes at least SelectGap cycles apart, as often as APB allows
    parameter bit          Extended  = 1'b1,
    parameter int unsigned SelectGap = 2
)
`include "mdn_fv_sched_issue.svh"
