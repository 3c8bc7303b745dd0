+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_ram_2p.sv
rtl/lib/mdn_rr_arb.sv
-f rtl/macro_models.f
-f rtl/mapc/mdn_mapc.f
dv/formal/mdn_chk_replay_order.sv
dv/tests/mapc/tb.sv
