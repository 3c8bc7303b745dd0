rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_rr_arb.sv
rtl/sched/mdn_sched_pkg.sv
rtl/sched/mdn_sched_pick.sv
rtl/sched/mdn_sched_issue.sv
formal/sched/mdn_fv_sched_issue_ext.sv
