-f dv/tests/lib/lib.f
dv/tests/lib/tb_mdn_axi_wr_arb.sv
