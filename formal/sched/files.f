rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_ram_2p.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_rr_arb.sv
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
formal/lib/fakeregfile_128x64.sv
formal/lib/fakeregfile_64x64.sv
formal/lib/fakeregfile_32x46.sv
formal/lib/mdn_fv_sram.sv
formal/lib/fakeram7_256x34.sv
formal/lib/mdn_fv_regfile.sv
formal/sched/mdn_fv_sched_bound.sv
