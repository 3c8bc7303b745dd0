# Mutant 109: the reset value of walk_pos_q in rtl/recon/mdn_recon_ctx.sv is
# all ones instead of zero. The position is read only while walk_active_q is
# set, and the run start that sets it loads the position.
#
# Every flip-flop but the position and the active flag is cut into an input
# (its value) and an output (its next value), shared by both copies. The
# outputs that the position does not reach are the same logic in both copies
# and are dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/recon/mdn_recon_pkg.sv gold/rtl/recon/mdn_recon_ctx.sv --top mdn_recon_ctx
hierarchy -top mdn_recon_ctx
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:walk_pos_q* c:walk_active_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:walk_pos_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_recon_ctx gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/recon/mdn_recon_pkg.sv gate/rtl/recon/mdn_recon_ctx.sv --top mdn_recon_ctx
hierarchy -top mdn_recon_ctx
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:walk_pos_q* c:walk_active_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:walk_pos_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_recon_ctx gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
