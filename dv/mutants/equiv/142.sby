# Mutant 142: the reset value of turn_way_q in rtl/sched/mdn_sched_pick.sv is
# all ones instead of zero. The register feeds only an assertion, which
# synthesis leaves out, so no output of the pick depends on it.
#
# The whole pick is compared, every flip-flop kept, at the proof size.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/sched/mdn_sched_pkg.sv gold/rtl/sched/mdn_sched_pick.sv --top mdn_sched_pick
hierarchy -top mdn_sched_pick
proc
flatten
async2sync
dffunmap
autoname
opt_clean
rename mdn_sched_pick gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/sched/mdn_sched_pkg.sv gate/rtl/sched/mdn_sched_pick.sv --top mdn_sched_pick
hierarchy -top mdn_sched_pick
proc
flatten
async2sync
dffunmap
autoname
opt_clean
rename mdn_sched_pick gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
