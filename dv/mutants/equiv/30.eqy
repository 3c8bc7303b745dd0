# Mutant 30: the default of the completion entry in the front end tag pipeline
# (rtl/front/mdn_front_tagpipe.sv) is all ones instead of zero. Every field of
# the entry is assigned after the default, so the gate must match the design.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang --ignore-initial -D SYNTHESIS -I gold/rtl/lib -I gold/rtl/pkg gold/rtl/pkg/mdn_pkg.sv gold/rtl/front/mdn_front_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/front/mdn_front_tagpipe.sv --top mdn_front_tagpipe
prep -top mdn_front_tagpipe
memory_map
opt_clean

[gate]
read_slang --ignore-initial -D SYNTHESIS -I gate/rtl/lib -I gate/rtl/pkg gate/rtl/pkg/mdn_pkg.sv gate/rtl/front/mdn_front_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/front/mdn_front_tagpipe.sv --top mdn_front_tagpipe
prep -top mdn_front_tagpipe
memory_map
opt_clean

[strategy sat]
use sat
depth 5
