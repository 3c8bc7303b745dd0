# Mutant 16: the reset value of left_q in rtl/front/mdn_front_slots.sv is all
# ones instead of zero. A slot's count is read only while the slot is valid,
# and the allocation that makes it valid loads the count.
#
# Every flip-flop but the counts and the valid flags is cut into an input (its
# value) and an output (its next value), shared by both copies. The outputs
# that the counts do not reach are the same logic in both copies and are
# dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/front/mdn_front_pkg.sv gold/rtl/front/mdn_front_slots.sv --top mdn_front_slots
hierarchy -top mdn_front_slots
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:left_q* c:valid_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:left_q* %co*
delete -output o:* @reach %d
opt_clean
rename mdn_front_slots gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/front/mdn_front_pkg.sv gate/rtl/front/mdn_front_slots.sv --top mdn_front_slots
hierarchy -top mdn_front_slots
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:left_q* c:valid_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:left_q* %co*
delete -output o:* @reach %d
opt_clean
rename mdn_front_slots gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
