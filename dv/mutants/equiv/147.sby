# Mutant 147: the reset value of the job's commit flag job_committed_q in
# rtl/gc/mdn_gc_reloc.sv is one instead of zero. Every read of the flag is
# gated by the job's used flag job_used_q or its end flag job_end_known_q,
# both zero in reset, and opening a job clears the flag in the same cycle
# that sets the used flag. The end flag is set only for a used job.
#
# Every flip-flop but the commit, used and end flags is cut into an input
# (its value) and an output (its next value), shared by both copies. The
# outputs that the kept flags do not reach are the same logic in both copies
# and are dropped, so PDR only tracks the three flags of each job.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_2p.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv gold/rtl/gc/mdn_gc_pkg.sv gold/rtl/gc/mdn_gc_reloc.sv --top mdn_gc_reloc
hierarchy -top mdn_gc_reloc
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:job_committed_q* c:job_used_q* c:job_end_known_q* %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:job_committed_q* w:job_used_q* w:job_end_known_q* %u %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_reloc gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_2p.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv gate/rtl/gc/mdn_gc_pkg.sv gate/rtl/gc/mdn_gc_reloc.sv --top mdn_gc_reloc
hierarchy -top mdn_gc_reloc
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:job_committed_q* c:job_used_q* c:job_end_known_q* %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:job_committed_q* w:job_used_q* w:job_end_known_q* %u %u %co*
delete -output o:* @reach %d
opt_clean
rename mdn_gc_reloc gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
