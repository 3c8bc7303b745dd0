# Mutant 44: the reset value of walk_word_q in rtl/rebuild/mdn_rebuild.sv is
# all ones instead of zero. The pointer is read only in the walk state, and
# the start of a die, the only way into it, loads the pointer with zero.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/rebuild/mdn_rebuild_queue.sv gold/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
hierarchy -top mdn_rebuild
rename mdn_rebuild gold
design -stash gold
read_slang -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/rebuild/mdn_rebuild_queue.sv gate/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
hierarchy -top mdn_rebuild
rename mdn_rebuild gate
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
