rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_ram_pkg.sv
formal/sched/free/mdn_ram_2p.sv
rtl/sched/mdn_sched_pkg.sv
rtl/sched/mdn_sched_owed.sv
rtl/sched/mdn_sched_pools.sv
formal/sched/mdn_fv_sched_pools.sv
