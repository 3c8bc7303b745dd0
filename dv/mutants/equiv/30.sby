# Mutant 30: the default of the completion entry in the front end tag pipeline
# (rtl/front/mdn_front_tagpipe.sv) is all ones instead of zero. Every field of
# the entry is assigned after the default, so both copies must be the same
# logic.
#
# Every flip-flop is cut into an input (its value) and an output (its next
# value), shared by both copies, so the miter compares the outputs and the
# next state as functions of the inputs and the present state. The tag table
# and the completion queue are mapped to flip-flops first, so that they are
# cut too.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -I gold/rtl/lib -I gold/rtl/pkg gold/rtl/pkg/mdn_pkg.sv gold/rtl/front/mdn_front_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/front/mdn_front_tagpipe.sv --top mdn_front_tagpipe
hierarchy -top mdn_front_tagpipe
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
opt_clean
rename mdn_front_tagpipe gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -I gate/rtl/lib -I gate/rtl/pkg gate/rtl/pkg/mdn_pkg.sv gate/rtl/front/mdn_front_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/front/mdn_front_tagpipe.sv --top mdn_front_tagpipe
hierarchy -top mdn_front_tagpipe
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
opt_clean
rename mdn_front_tagpipe gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
