# Mutant 21: the reset value of scan_ptr_q in rtl/meta/mdn_meta_table.sv is
# all ones instead of zero. The scan reads the pointer only while the table
# is ready, and the table becomes ready only through a table command, whose
# drain state restarts the pointer.
#
# Every flip-flop but the scan pointer and base, the table command state and
# the ready flag is cut into an input (its value) and an output (its next
# value), shared by both copies, and so is ram_addr, which reads the pointer
# for a scan. The outputs that the pointer does not reach are the same logic
# in both copies and are dropped, so PDR only tracks the kept registers. The
# table RAM of the proof build is mapped to flip-flops first, so that it is
# cut too.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/meta/mdn_meta_pkg.sv gold/rtl/meta/mdn_meta_scan.sv gold/rtl/meta/mdn_meta_sync.sv gold/rtl/meta/mdn_meta_image.sv gold/rtl/meta/mdn_meta_table.sv --top mdn_meta_table
hierarchy -top mdn_meta_table
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:scan_ptr_q* c:scan_base_q* c:u_image.tstate_q* c:u_image.table_ready_q* %u %u %u %i
expose -evert-dff t:$dff @keep %d
expose -cut w:ram_addr
select -set reach w:scan_ptr_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_meta_table gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/meta/mdn_meta_pkg.sv gate/rtl/meta/mdn_meta_scan.sv gate/rtl/meta/mdn_meta_sync.sv gate/rtl/meta/mdn_meta_image.sv gate/rtl/meta/mdn_meta_table.sv --top mdn_meta_table
hierarchy -top mdn_meta_table
proc
flatten
memory -nomap
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:scan_ptr_q* c:scan_base_q* c:u_image.tstate_q* c:u_image.table_ready_q* %u %u %u %i
expose -evert-dff t:$dff @keep %d
expose -cut w:ram_addr
select -set reach w:scan_ptr_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_meta_table gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate
