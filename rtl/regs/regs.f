rtl/regs/mdn_regs.sv
