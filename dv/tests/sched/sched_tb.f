+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_2p.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_rr_arb.sv
-f rtl/macro_models.f
-f rtl/sched/sched.f
dv/tests/sched/tb.sv
dv/formal/mdn_chk_sched_parts.sv
dv/formal/mdn_chk_sched_pools.sv
