rtl/recon/mdn_recon_pkg.sv
rtl/recon/mdn_recon_ctx.sv
rtl/recon/mdn_recon.sv
