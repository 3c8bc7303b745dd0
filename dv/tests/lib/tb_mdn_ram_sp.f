-f dv/tests/lib/lib.f
dv/tests/lib/tb_mdn_ram_sp.sv
