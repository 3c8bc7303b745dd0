rtl/macro/mdn_macro_tally_pkg.sv
rtl/macro/mdn_macro_sram.sv
rtl/macro/mdn_macro_regfile.sv
rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram7_64x256.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeram7_64x25.sv
rtl/macro/fakeram7_256x34.sv
rtl/macro/fakeregfile_128x64.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_32x46.sv
