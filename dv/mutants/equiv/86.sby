# Mutant 86: the reset value of burst_wr_data_q in rtl/sched/mdn_sched_core.sv
# is all ones instead of zero. The register is loaded in every cycle and read
# only while burst_wr_q is set, which is clear in reset.
#
# Every flip-flop but the three holding registers of the burst write is cut
# into an input (its value) and an output (its next value), shared by both
# copies, and so is b_burst, the one reader of the holding registers. The
# outputs that the holding registers do not reach are the same logic in both
# copies and are dropped, so PDR only tracks the three registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_2p.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_256x34.sv gold/rtl/sched/mdn_sched_pkg.sv gold/rtl/sched/mdn_sched_pick.sv gold/rtl/sched/mdn_sched_issue.sv gold/rtl/sched/mdn_sched_owed.sv gold/rtl/sched/mdn_sched_pools.sv gold/rtl/sched/mdn_sched_out.sv gold/rtl/sched/mdn_sched_state.sv gold/rtl/sched/mdn_sched_core.sv --top mdn_sched_core
hierarchy -top mdn_sched_core
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:burst_wr_* %i
expose -evert-dff t:$dff @keep %d
expose -cut w:b_burst
select -set reach w:burst_wr_q w:burst_wr_die_q w:burst_wr_data_q %u %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_sched_core gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_2p.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_256x34.sv gate/rtl/sched/mdn_sched_pkg.sv gate/rtl/sched/mdn_sched_pick.sv gate/rtl/sched/mdn_sched_issue.sv gate/rtl/sched/mdn_sched_owed.sv gate/rtl/sched/mdn_sched_pools.sv gate/rtl/sched/mdn_sched_out.sv gate/rtl/sched/mdn_sched_state.sv gate/rtl/sched/mdn_sched_core.sv --top mdn_sched_core
hierarchy -top mdn_sched_core
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:burst_wr_* %i
expose -evert-dff t:$dff @keep %d
expose -cut w:b_burst
select -set reach w:burst_wr_q w:burst_wr_die_q w:burst_wr_data_q %u %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_sched_core gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
