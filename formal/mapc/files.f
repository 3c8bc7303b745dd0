rtl/pkg/mdn_pkg.sv
rtl/lib/mdn_fifo.sv
rtl/lib/mdn_rr_arb.sv
rtl/lib/mdn_ram_pkg.sv
rtl/lib/mdn_ram_sp.sv
rtl/lib/mdn_ram_2p.sv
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
formal/lib/mdn_fv_sram.sv
formal/lib/mdn_fv_regfile.sv
formal/lib/fakeram7_64x256.sv
formal/lib/fakeregfile_32x46.sv
formal/mapc/mdn_fv_mapc.sv
