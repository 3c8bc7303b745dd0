# Mutant 39: the reset value of group_pos_q in rtl/gc/mdn_gc_walk.sv is all
# ones instead of zero. The register is read only in the setup and walk
# states, and a setup request, the only way out of the idle state after
# reset, loads it with zero.
#
# group_pos_q differs at reset by design, and state_q decides when it is
# read, so both stay inside their partitions, where PDR proves the matched
# registers and outputs equal in every reachable state. The setup terms and
# is_data read group_pos_q in every state and are used only in the setup and
# walk states, so they are left unmatched as well.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_walk.sv --top mdn_gc_walk
prep -top mdn_gc_walk

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_walk.sv --top mdn_gc_walk
prep -top mdn_gc_walk

[match mdn_gc_walk]
gold-nomatch group_pos_q
gold-nomatch state_q
gold-nomatch is_data
gold-nomatch above_next
gold-nomatch above_pos_next
gold-nomatch low_pos_next

[strategy pdr]
use sby
engine abc pdr
timeout 1200
