# Mutant 43: the reset value of n_src_q in rtl/recon/mdn_recon_ctx.sv is all
# ones instead of zero. A context reaches its run state only through
# run_start, which clears the count, and the XOR request that reads it is
# raised only in that state or with a candidate loaded in it.
#
# A lone context is not equivalent, because its XOR last bit reads the count
# while no request is raised and its grant input is free. The proof is
# therefore made on the whole unit, where a context is granted only while it
# asks. The count, the context state and the candidate valid bit of every
# context stay inside their partitions, where PDR proves the matched
# registers and outputs equal in every reachable state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/recon/mdn_recon_pkg.sv gold/rtl/recon/mdn_recon_ctx.sv gold/rtl/recon/mdn_recon.sv --top mdn_recon
prep -top mdn_recon -flatten

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/recon/mdn_recon_pkg.sv gate/rtl/recon/mdn_recon_ctx.sv gate/rtl/recon/mdn_recon.sv --top mdn_recon
prep -top mdn_recon -flatten

[match mdn_recon]
gold-nomatch /.*n_src_q/
gold-nomatch /.*u_ctx\.state_q/
gold-nomatch /.*rx_cand_valid_q/

[strategy pdr]
use sby
engine abc pdr
timeout 1200
