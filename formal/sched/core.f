rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_rr_arb.sv
formal/sched/free/mdn_ram_2p.sv
formal/sched/free/mdn_ram_sp.sv
rtl/sched/mdn_sched_pkg.sv
rtl/sched/mdn_sched_pick.sv
rtl/sched/mdn_sched_issue.sv
rtl/sched/mdn_sched_owed.sv
rtl/sched/mdn_sched_pools.sv
rtl/sched/mdn_sched_state.sv
rtl/sched/mdn_sched_core.sv
formal/sched/mdn_fv_sched_env.sv
