rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/mapc/mdn_mapc_pkg.sv
rtl/mapc/mdn_mapc_out.sv
formal/mapc/mdn_fv_map_race.sv
