+incdir+rtl/pkg
+incdir+rtl/lib
rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_rr_arb.sv
-f rtl/recon/mdn_recon.f
dv/tests/recon/tb_recon.sv
