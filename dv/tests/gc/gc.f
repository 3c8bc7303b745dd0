+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_2p.sv
-f rtl/macro_models.f
-f rtl/gc/mdn_gc.f
dv/tests/gc/tb_gc.sv
