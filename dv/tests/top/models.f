+incdir+rtl/pkg
+incdir+dv/models
+incdir+dv/ref
rtl/pkg/mdn_pkg.sv
dv/models/mdn_tb_pkg.sv
dv/ref/mdn_ref_pkg.sv
dv/models/mdn_tb_axi_slave.sv
dv/models/mdn_tb_chan_seq.sv
dv/tests/top/tb_models.sv
