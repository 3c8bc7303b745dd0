+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/regs/mdn_regs.sv
dv/tests/regs/tb_regs.sv
