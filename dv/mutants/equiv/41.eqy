# Mutant 41: the walk in rtl/rebuild/mdn_rebuild.sv takes a whole-word skip
# only when walk_skip_q is past the word step, not at it. With a skip of
# exactly one word both branches clear the skip and leave walk_pos_q at the
# next word's base, because walk_pos_q always equals walk_base_q plus
# walk_skip_q while the walk runs.
#
# The three walk registers hold that relation and state_q decides when it
# holds, so all four stay inside their partitions, where PDR proves the
# matched registers and outputs equal in every reachable state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/rebuild/mdn_rebuild_queue.sv gold/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/rebuild/mdn_rebuild_queue.sv gate/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[match mdn_rebuild]
gold-nomatch walk_pos_q
gold-nomatch walk_base_q
gold-nomatch walk_skip_q
gold-nomatch state_q

[strategy pdr]
use sby
engine abc pdr
timeout 1200
