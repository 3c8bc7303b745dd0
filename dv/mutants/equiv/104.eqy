# Mutant 104: the reset value of victim_due_q in rtl/gc/mdn_gc.sv is one
# instead of zero. The flag is written in every cycle outside reset and read
# only together with below_start_q, which is zero in reset and in the first
# cycle after it.
#
# The submodules of mdn_gc are kept as black boxes, so that the miter holds
# only the unit's own logic. Both copies then feed the same submodule outputs,
# and every submodule input is proved equal. The two flags are left unmatched
# and stay together in the partitions that read them, and SAT proves every
# matched register and output by induction over three cycles.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang --keep-hierarchy --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_2p.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_scan.sv gold/rtl/gc/mdn_gc_walk.sv gold/rtl/gc/mdn_gc_fetch.sv gold/rtl/gc/mdn_gc_reloc.sv gold/rtl/gc/mdn_gc_pool.sv gold/rtl/gc/mdn_gc_erase.sv gold/rtl/gc/mdn_gc_space.sv gold/rtl/gc/mdn_gc.sv --top mdn_gc
blackbox mdn_gc_* mdn_fifo*
hierarchy -top mdn_gc
prep -top mdn_gc
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_2p.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_scan.sv gate/rtl/gc/mdn_gc_walk.sv gate/rtl/gc/mdn_gc_fetch.sv gate/rtl/gc/mdn_gc_reloc.sv gate/rtl/gc/mdn_gc_pool.sv gate/rtl/gc/mdn_gc_erase.sv gate/rtl/gc/mdn_gc_space.sv gate/rtl/gc/mdn_gc.sv --top mdn_gc
blackbox mdn_gc_* mdn_fifo*
hierarchy -top mdn_gc
prep -top mdn_gc
memory_map
opt_clean

[match mdn_gc]
gold-nomatch victim_due_q
gold-nomatch below_start_q

[strategy sat]
use sat
depth 3
