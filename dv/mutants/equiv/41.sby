# Mutant 41: the whole-word skip compare in rtl/rebuild/mdn_rebuild.sv is
# "walk_skip_q > WordStep" instead of ">=". The two differ only when the skip
# is exactly one word, and then both branches leave the skip at zero and the
# position at the next word's base, because the walk keeps
# walk_pos_q == walk_base_q + walk_skip_q. The proof build has two table
# words of six superblocks, so the skip of one word is reachable.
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
