+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
-f rtl/macro_models.f
-f rtl/parity/mdn_parity.f
dv/formal/mdn_chk_parity_entry.sv
dv/tests/parity/tb_parity.sv
