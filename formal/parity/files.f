rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/parity/mdn_parity_pkg.sv
rtl/parity/mdn_parity_pool.sv
rtl/parity/mdn_parity_retire.sv
rtl/parity/mdn_parity_dispatch.sv
rtl/parity/mdn_parity_xor.sv
rtl/parity/mdn_parity_write.sv
rtl/parity/mdn_parity_desc.sv
rtl/parity/mdn_parity.sv
formal/parity/fakeram7_256x256.sv
formal/parity/mdn_fv_parity.sv
