rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_2p.sv
rtl/mapc/mdn_mapc_pkg.sv
rtl/mapc/mdn_mapc_mshr.sv
rtl/mapc/mdn_mapc_replay.sv
formal/lib/mdn_fv_regfile.sv
formal/lib/fakeregfile_32x46.sv
formal/mapc/mdn_fv_replay.sv
