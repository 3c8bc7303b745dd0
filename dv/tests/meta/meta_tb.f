+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
-f rtl/macro_models.f
rtl/meta/mdn_meta_pkg.sv
rtl/meta/mdn_meta_vc_buf.sv
rtl/meta/mdn_meta_scan.sv
rtl/meta/mdn_meta_image.sv
rtl/meta/mdn_meta_sync.sv
rtl/meta/mdn_meta_count.sv
rtl/meta/mdn_meta_table.sv
rtl/meta/mdn_meta_dram.sv
rtl/meta/mdn_meta_copy.sv
rtl/meta/mdn_meta.sv
dv/tests/meta/tb_axi_slave.sv
dv/tests/meta/tb_meta.sv
