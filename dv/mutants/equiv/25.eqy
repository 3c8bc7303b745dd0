# Mutant 25: the reset value of scan_group_q in rtl/alloc/mdn_alloc_walk.sv is
# all ones instead of zero. The register is read only in the scan state, which
# is entered only by start_i, and start_i loads it with zero.
#
# Every register but the two below is matched by name and proved register by
# register. scan_group_q differs at reset by design, and state_q decides when
# it is read, so both stay inside their partitions, where PDR proves the
# matched registers and outputs equal in every reachable state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/alloc/mdn_alloc_pkg.sv gold/rtl/alloc/mdn_alloc_walk.sv --top mdn_alloc_walk
prep -top mdn_alloc_walk

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/alloc/mdn_alloc_pkg.sv gate/rtl/alloc/mdn_alloc_walk.sv --top mdn_alloc_walk
prep -top mdn_alloc_walk

[match mdn_alloc_walk]
gold-nomatch scan_group_q
gold-nomatch state_q

[strategy pdr]
use sby
engine abc pdr
timeout 1200
