rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/parity/mdn_parity_pkg.sv
rtl/parity/mdn_parity_desc.sv
formal/parity/mdn_fv_parity_desc.sv
