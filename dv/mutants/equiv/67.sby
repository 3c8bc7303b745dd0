# Mutant 67: the default of cls_free_idx in rtl/alloc/mdn_alloc_close.sv is
# one instead of zero. The default holds only when no closing entry is free,
# and the index is used only by a handoff, which needs a free entry.
#
# Every flip-flop is cut into an input (its value) and an output (its next
# value), shared by both copies, so the miter compares the outputs and the
# next state as functions of the inputs and the present state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/alloc/mdn_alloc_pkg.sv gold/rtl/alloc/mdn_alloc_walk.sv gold/rtl/alloc/mdn_alloc_rewrite.sv gold/rtl/alloc/mdn_alloc_close.sv gold/rtl/alloc/mdn_alloc_stream.sv --top mdn_alloc_stream
hierarchy -top mdn_alloc_stream
proc
flatten
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
rename mdn_alloc_stream gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/alloc/mdn_alloc_pkg.sv gate/rtl/alloc/mdn_alloc_walk.sv gate/rtl/alloc/mdn_alloc_rewrite.sv gate/rtl/alloc/mdn_alloc_close.sv gate/rtl/alloc/mdn_alloc_stream.sv --top mdn_alloc_stream
hierarchy -top mdn_alloc_stream
proc
flatten
async2sync
dffunmap
autoname
expose -evert-dff t:$dff
rename mdn_alloc_stream gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
