# Mutant 104: the reset value of victim_due_q in rtl/gc/mdn_gc_policy.sv is
# one instead of zero. The flag is written in every cycle outside reset and
# read only together with below_start_q, which is zero in reset and in the
# first cycle after it.
#
# The proof is made on mdn_gc_policy alone, which has no submodules. The two
# flags are left unmatched and stay together in the partitions that read
# them, and SAT proves every matched register and output by induction over
# three cycles.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_policy.sv --top mdn_gc_policy
hierarchy -top mdn_gc_policy
prep -top mdn_gc_policy
opt_clean

[gate]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_policy.sv --top mdn_gc_policy
hierarchy -top mdn_gc_policy
prep -top mdn_gc_policy
opt_clean

[match mdn_gc_policy]
gold-nomatch victim_due_q
gold-nomatch below_start_q

[strategy sat]
use sat
depth 3
