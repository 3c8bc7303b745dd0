# Mutant 2: a compare inside an assertion of the map cache replay queue
# (rtl/mapc/mdn_mapc_replay.sv). Synthesis does not read assertions, so both
# copies must be the same logic.
#
# Every flip-flop is cut into an input (its value) and an output (its next
# value), shared by both copies, so the miter compares the outputs and the
# next state as functions of the inputs and the present state. The record
# RAM is mapped to flip-flops first, so that it is cut too.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -I gold/rtl/lib -I gold/rtl/pkg gold/rtl/pkg/mdn_pkg.sv gold/rtl/mapc/mdn_mapc_pkg.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_2p.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeregfile_32x46.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/mapc/mdn_mapc_replay.sv --top mdn_mapc_replay
hierarchy -top mdn_mapc_replay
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
rename mdn_mapc_replay gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -I gate/rtl/lib -I gate/rtl/pkg gate/rtl/pkg/mdn_pkg.sv gate/rtl/mapc/mdn_mapc_pkg.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_2p.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeregfile_32x46.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/mapc/mdn_mapc_replay.sv --top mdn_mapc_replay
hierarchy -top mdn_mapc_replay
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
rename mdn_mapc_replay gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
