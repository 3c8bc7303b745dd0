rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/front/mdn_front_pkg.sv
rtl/gc/mdn_gc_pkg.sv
rtl/gc/mdn_gc_scan.sv
rtl/gc/mdn_gc_erase.sv
formal/gc/mdn_fv_gc_erase.sv
