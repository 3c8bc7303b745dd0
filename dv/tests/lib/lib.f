// Library sources for the library unit tests
+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_rst_sync.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_ram_2p.sv
rtl/lib/mdn_axi_rd_arb.sv
rtl/lib/mdn_axi_wr_arb.sv
-f rtl/macro_models.f
