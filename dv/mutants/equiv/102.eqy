# Mutant 102: the reset value of the release index rel_idx_q in
# rtl/gc/mdn_gc_pool.sv is all ones instead of zero. The index is loaded from
# the release port in every cycle outside reset, and every read of it is gated
# by rel_valid_q, which is zero in reset and in the first cycle after it.
#
# The index, its valid flag and the return decision made from both are left
# unmatched, so that they stay together inside the partitions that read them
# and no partition assumes the index equal. SAT then proves every matched register and output by induction over
# three cycles, in which both copies load the index from the same inputs.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_pool.sv --top mdn_gc_pool
prep -top mdn_gc_pool
memory_map
opt_clean

[gate]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_pool.sv --top mdn_gc_pool
prep -top mdn_gc_pool
memory_map
opt_clean

[match mdn_gc_pool]
gold-nomatch rel_idx_q
gold-nomatch rel_valid_q
gold-nomatch rel_return

[strategy sat]
use sat
depth 3
