rtl/parity/mdn_parity_pkg.sv
rtl/parity/mdn_parity_pool.sv
rtl/parity/mdn_parity_retire.sv
rtl/parity/mdn_parity_dispatch.sv
rtl/parity/mdn_parity_xor.sv
rtl/parity/mdn_parity_write.sv
rtl/parity/mdn_parity_desc.sv
rtl/parity/mdn_parity.sv
