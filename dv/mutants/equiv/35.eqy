# Mutant 35: the reset value of scan_valid_q in rtl/rebuild/mdn_rebuild.sv is
# one instead of zero. The first clock edge after reset loads the register
# from the scan input, and the walk, the only reader, needs at least two
# edges to start.
#
# scan_valid_q differs at reset by design, and state_q decides when it is
# read, so both stay inside their partitions, where PDR proves the matched
# registers and outputs equal in every reachable state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[gold]
read_slang -D SYNTHESIS -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/rebuild/mdn_rebuild_queue.sv gold/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[gate]
read_slang -D SYNTHESIS -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/rebuild/mdn_rebuild_queue.sv gate/rtl/rebuild/mdn_rebuild.sv --top mdn_rebuild
prep -top mdn_rebuild

[match mdn_rebuild]
gold-nomatch scan_valid_q
gold-nomatch state_q

[strategy pdr]
use sby
engine abc pdr
timeout 1200
