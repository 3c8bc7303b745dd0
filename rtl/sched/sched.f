rtl/sched/mdn_sched_pkg.sv
rtl/sched/mdn_sched_pick.sv
rtl/sched/mdn_sched_issue.sv
rtl/sched/mdn_sched_owed.sv
rtl/sched/mdn_sched_pools.sv
rtl/sched/mdn_sched_out.sv
rtl/sched/mdn_sched_state.sv
rtl/sched/mdn_sched_core.sv
rtl/sched/mdn_sched_intake.sv
rtl/sched/mdn_sched_pend.sv
rtl/sched/mdn_sched.sv
