# Mutant 25: the reset value of scan_group_q in rtl/alloc/mdn_alloc_walk.sv is
# all ones instead of zero. The register is read only in the scan state, which
# is entered only by start_i, and start_i loads it with zero.
#
# Every flip-flop but scan_group_q and state_q is cut into an input (its
# value) and an output (its next value), shared by both copies. The outputs
# that the two kept registers do not reach are the same logic in both copies
# and are dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/alloc/mdn_alloc_pkg.sv gold/rtl/alloc/mdn_alloc_walk.sv --top mdn_alloc_walk
hierarchy -top mdn_alloc_walk
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:scan_group_q* c:state_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:scan_group_q w:state_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_alloc_walk gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/alloc/mdn_alloc_pkg.sv gate/rtl/alloc/mdn_alloc_walk.sv --top mdn_alloc_walk
hierarchy -top mdn_alloc_walk
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:scan_group_q* c:state_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:scan_group_q w:state_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_alloc_walk gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
