# Mutant 2: a compare inside an assertion of the map cache replay queue
# (rtl/mapc/mdn_mapc_replay.sv). The line is part of an assertion, which
# synthesis does not read, so the gate must match the design.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang --ignore-initial -D SYNTHESIS -I gold/rtl/lib -I gold/rtl/pkg gold/rtl/pkg/mdn_pkg.sv gold/rtl/mapc/mdn_mapc_pkg.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_2p.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeregfile_32x46.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/mapc/mdn_mapc_replay.sv --top mdn_mapc_replay
prep -top mdn_mapc_replay
memory_map
opt_clean

[gate]
read_slang --ignore-initial -D SYNTHESIS -I gate/rtl/lib -I gate/rtl/pkg gate/rtl/pkg/mdn_pkg.sv gate/rtl/mapc/mdn_mapc_pkg.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_2p.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeregfile_32x46.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/mapc/mdn_mapc_replay.sv --top mdn_mapc_replay
prep -top mdn_mapc_replay
memory_map
opt_clean

[strategy sat]
use sat
depth 5
