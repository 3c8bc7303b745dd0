rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/alloc/mdn_alloc_pkg.sv
rtl/alloc/mdn_alloc_issue.sv
formal/alloc/mdn_fv_alloc_issue.sv
