# Mutant 43: the reset value of n_src_q in rtl/recon/mdn_recon_ctx.sv is all
# ones instead of zero. The count is loaded by the run start, and before it
# the context wants no XOR, so no grant moves n_sent_q and the last-source
# compare is false in both copies.
#
# The proof assumes the XOR port rule that the module asserts in simulation
# (mdn_recon_ctx_rx_gnt_wanted): rx_gnt_i is high only while rx_want_o is
# high. The parity unit's arbiter grants only a wanting context, which the
# recon bench and the top-level tests check with that assertion.
#
# Every flip-flop but the source and sent counts, the XOR candidate flag, the
# context state and the walk flag is cut into an input (its value) and an
# output (its next value), shared by both copies. The outputs that the count
# does not reach are the same logic in both copies and are dropped, so PDR
# only tracks the kept registers.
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
select -set keep t:$dff c:n_src_q* c:n_sent_q* c:rx_cand_valid_q* c:state_q* c:walk_active_q* %u %u %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:n_src_q %co* o:rx_want_o %u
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
select -set keep t:$dff c:n_src_q* c:n_sent_q* c:rx_cand_valid_q* c:state_q* c:walk_active_q* %u %u %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:n_src_q %co* o:rx_want_o %u
delete -output o:* @reach %d
opt_clean
rename mdn_recon_ctx gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -make_outputs gold gate miter
hierarchy -top miter
add -assume gold_rx_want_o -if in_rx_gnt_i
setundef -init -zero

[files]
gold
gate
