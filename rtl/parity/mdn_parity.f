rtl/parity/mdn_parity_pkg.sv
rtl/parity/mdn_parity_pool.sv
rtl/parity/mdn_parity_retire.sv
rtl/parity/mdn_parity_xor.sv
rtl/parity/mdn_parity.sv
