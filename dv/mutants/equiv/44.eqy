# Mutant 44: the reset value of walk_word_q in rtl/rebuild/mdn_rebuild.sv is
# all ones instead of zero. The register is read only while the walk runs,
# and the start of a rebuild, the only way out of the idle state, loads it
# with zero.
#
# walk_word_q differs at reset by design, and state_q decides when it is
# read, so both stay inside their partitions, where PDR proves the matched
# registers and outputs equal in every reachable state. walk_last reads the
# word in every state and is used only in the walk, so it is left unmatched
# as well.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/rebuild/mdn_rebuild_queue.sv gold/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/rebuild/mdn_rebuild_queue.sv gate/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[match mdn_rebuild]
gold-nomatch walk_word_q
gold-nomatch state_q
gold-nomatch walk_last

[strategy pdr]
use sby
engine abc pdr
timeout 1200
