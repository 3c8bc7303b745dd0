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
