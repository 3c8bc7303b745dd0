rtl/mapc/mdn_mapc_pkg.sv
rtl/mapc/mdn_mapc_replay.sv
rtl/mapc/mdn_mapc_mshr.sv
rtl/mapc/mdn_mapc_wb.sv
rtl/mapc/mdn_mapc_fill.sv
rtl/mapc/mdn_mapc_issue.sv
rtl/mapc/mdn_mapc_tag.sv
rtl/mapc/mdn_mapc_out.sv
rtl/mapc/mdn_mapc_copy.sv
rtl/mapc/mdn_mapc_status.sv
rtl/mapc/mdn_mapc.sv
rtl/mapc/mdn_map_arb.sv
