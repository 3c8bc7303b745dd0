// Top-level testbench on the synthesis netlist. The netlist, the macro models and the cell
// models are added by the make target, and the proof checkers are left out because they bind to
// the units of the RTL.
+incdir+rtl/pkg
+incdir+rtl/lib
+incdir+dv/models
+incdir+dv/ref
+incdir+dv/tb
+incdir+dv/tests/top
+define+MDN_GATES
rtl/pkg/mdn_pkg.sv
dv/models/mdn_tb_pkg.sv
dv/ref/mdn_ref_pkg.sv
dv/tb/mdn_tb_regs_pkg.sv
dv/models/mdn_tb_fw_pkg.sv
dv/tb/mdn_tb_check_pkg.sv
dv/models/mdn_tb_axi_slave.sv
dv/models/mdn_tb_chan_seq.sv
dv/models/mdn_tb_host.sv
dv/models/mdn_tb_fw.sv
dv/tb/mdn_tb_port_checks.sv
dv/tb/mdn_tb_cover.sv
dv/tests/top/tb.sv
