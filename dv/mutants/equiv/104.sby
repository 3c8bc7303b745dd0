# Mutant 104: the reset value of victim_due_q in rtl/gc/mdn_gc_policy.sv is one
# instead of zero. The flag is written in every cycle outside reset and read
# only together with below_start_q, which is zero in reset and in the first
# cycle after it.
#
# The policy module is read alone, and every flip-flop but the two
# flags is cut into an input (its value) and an output (its next value),
# shared by both copies. The outputs that the two flags do not reach are the
# same logic in both copies and are dropped, so PDR only tracks the flags.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_policy.sv --top mdn_gc_policy
hierarchy -top mdn_gc_policy
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:victim_due_q* c:below_start_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:victim_due_q w:below_start_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_policy gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_policy.sv --top mdn_gc_policy
hierarchy -top mdn_gc_policy
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:victim_due_q* c:below_start_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:victim_due_q w:below_start_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_policy gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
