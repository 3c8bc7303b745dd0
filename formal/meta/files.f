rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/meta/mdn_meta_pkg.sv
rtl/meta/mdn_meta_vc_buf.sv
rtl/meta/mdn_meta_scan.sv
rtl/meta/mdn_meta_image.sv
rtl/meta/mdn_meta_sync.sv
rtl/meta/mdn_meta_table.sv
formal/lib/mdn_fv_sram.sv
formal/lib/fakeram7_64x256.sv
formal/lib/fakeram7_256x256.sv
formal/meta/mdn_fv_meta.sv
