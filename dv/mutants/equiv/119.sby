# Mutant 119: the reset value of the page's pool indices page_idx_q in
# rtl/gc/mdn_gc_pool.sv is all ones instead of zero. The indices are loaded
# with the unit mask page_mask_q when a page is taken, and read only for a unit
# whose mask bit is set, and the mask is zero in reset.
#
# Every flip-flop but the indices and the unit mask is cut into an input (its
# value) and an output (its next value), shared by both copies. The outputs
# that the kept registers do not reach are the same logic in both copies and
# are dropped, so PDR only tracks the indices and the mask, and finds the
# invariant that a set mask bit has equal indices.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_free_map.sv gold/rtl/gc/mdn_gc_pool.sv --top mdn_gc_pool
hierarchy -top mdn_gc_pool
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:page_idx_q* c:page_mask_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:page_idx_q w:page_mask_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_pool gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_free_map.sv gate/rtl/gc/mdn_gc_pool.sv --top mdn_gc_pool
hierarchy -top mdn_gc_pool
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:page_idx_q* c:page_mask_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:page_idx_q w:page_mask_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_pool gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
