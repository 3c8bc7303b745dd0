+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
-f rtl/rebuild/mdn_rebuild.f
dv/tests/rebuild/tb_rebuild.sv
