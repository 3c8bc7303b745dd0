# Mutant 39: the reset value of group_pos_q in rtl/gc/mdn_gc_walk.sv is all
# ones instead of zero. The position is read only in the setup and walk
# states, and setup and every walk command load it with zero first.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_walk.sv --top mdn_gc_walk
hierarchy -top mdn_gc_walk
rename mdn_gc_walk gold
design -stash gold
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_walk.sv --top mdn_gc_walk
hierarchy -top mdn_gc_walk
rename mdn_gc_walk gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
memory -nomap
memory_map
opt_clean
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
flatten
setundef -init -zero

[files]
gold
gate
