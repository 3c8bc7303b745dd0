# Mutant 119: the reset value of the page's pool indices page_idx_q in
# rtl/gc/mdn_gc_pool.sv is all ones instead of zero. The indices are loaded
# with the unit mask page_mask_q when a page is taken, and read only for a unit
# whose mask bit is set, and the mask is zero in reset.
#
# The indices, the unit mask and the signals of the page's next unit made from
# them are left unmatched, so that they stay together inside the partitions
# that read them and no partition assumes the indices equal. SAT proves most
# partitions by induction over three cycles. The few in which the mask holds
# its value need the invariant that a set mask bit has equal indices, and PDR
# proves those.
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
gold-nomatch page_idx_q
gold-nomatch page_mask_q
gold-nomatch page_sector
gold-nomatch done_valid
gold-nomatch done_idx
gold-nomatch done_take
gold-nomatch done_return

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
timeout 900
