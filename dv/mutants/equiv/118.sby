# Mutant 118: the reset value of r_error_resp_q in rtl/recon/mdn_recon.sv is
# all ones instead of zero. A context's response is read only while its
# r_seen_error_q bit is set, and the beat that sets the bit loads the
# response.
#
# Every flip-flop but the responses and the seen-error bits is cut into an
# input (its value) and an output (its next value), shared by both copies,
# and so is axi_error_resp, the one reader of the responses. The outputs that
# the kept registers do not reach are the same logic in both copies and are
# dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/recon/mdn_recon_pkg.sv gold/rtl/recon/mdn_recon_ctx.sv gold/rtl/recon/mdn_recon.sv --top mdn_recon
hierarchy -top mdn_recon
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:r_error_resp_q* c:r_seen_error_q* %u %i
expose -evert-dff t:$dff @keep %d
expose -cut w:axi_error_resp
select -set reach w:r_error_resp_q w:r_seen_error_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_recon gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/recon/mdn_recon_pkg.sv gate/rtl/recon/mdn_recon_ctx.sv gate/rtl/recon/mdn_recon.sv --top mdn_recon
hierarchy -top mdn_recon
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:r_error_resp_q* c:r_seen_error_q* %u %i
expose -evert-dff t:$dff @keep %d
expose -cut w:axi_error_resp
select -set reach w:r_error_resp_q w:r_seen_error_q %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_recon gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
