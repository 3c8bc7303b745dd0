# Mutant 66: the default of prog_o in rtl/alloc/mdn_alloc_issue.sv is all ones
# instead of zero. Every field of the descriptor is assigned after the
# default, so the two copies must be the same logic.
#
# Every flip-flop is cut into an input (its value) and an output (its next
# value), shared by both copies, so the miter compares the outputs and the
# next state as functions of the inputs and the present state. The FIFO
# storage is mapped to flip-flops first, so that it is cut too.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/alloc/mdn_alloc_pkg.sv gold/rtl/alloc/mdn_alloc_issue.sv --top mdn_alloc_issue
hierarchy -top mdn_alloc_issue
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
rename mdn_alloc_issue gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/alloc/mdn_alloc_pkg.sv gate/rtl/alloc/mdn_alloc_issue.sv --top mdn_alloc_issue
hierarchy -top mdn_alloc_issue
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
rename mdn_alloc_issue gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
