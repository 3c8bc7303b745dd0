# Mutant 26: the reset value of wt_count_q in rtl/parity/mdn_parity_desc.sv
# is all ones instead of zero. A slot's count is read only while the slot
# holds a parity descriptor, and the count is cleared when the pool hands the
# slot to a stream, in the same cycle as the slot is marked taken.
#
# The proof assumes the descriptor port rule that mdn_parity_desc asserts in
# simulation (mdn_parity_desc_slot_taken): a valid descriptor names a slot
# that is taken and holds no descriptor yet. The file below binds it into
# both copies as an immediate assumption, outside reset as the assertion is.
# A slot is marked taken only by the take that clears its count, so no
# descriptor arrives for a slot whose count still holds the reset value.
#
# The proof is made on mdn_parity, because the taken flags that the rule
# reads come from its slot pool. Every flip-flop but the counts, the
# descriptor flags and the slot states of the pool is cut into an input (its
# value) and an output (its next value), shared by both copies, and the slot
# RAM models are cut at their read data as in the proof of row 73. The
# outputs that the counts do not reach are the same logic in both copies and
# are dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/parity/mdn_parity_pkg.sv gold/rtl/parity/mdn_parity_pool.sv gold/rtl/parity/mdn_parity_retire.sv gold/rtl/parity/mdn_parity_dispatch.sv gold/rtl/parity/mdn_parity_xor.sv gold/rtl/parity/mdn_parity_write.sv gold/rtl/parity/mdn_parity_desc.sv gold/rtl/parity/mdn_parity.sv taken_rule.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
hierarchy -top mdn_parity
proc
flatten
memory -nomap
select -set ram t:$mem_v2 n:*u_model.storage %i
select -set ram_out @ram %co:+[RD_DATA] @ram %d
expose -cut @ram_out
delete @ram
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:*u_desc.wt_count_q* c:*u_desc.desc_valid_q* c:*u_pool.state_q* %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:u_desc.wt_count_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_parity gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/parity/mdn_parity_pkg.sv gate/rtl/parity/mdn_parity_pool.sv gate/rtl/parity/mdn_parity_retire.sv gate/rtl/parity/mdn_parity_dispatch.sv gate/rtl/parity/mdn_parity_xor.sv gate/rtl/parity/mdn_parity_write.sv gate/rtl/parity/mdn_parity_desc.sv gate/rtl/parity/mdn_parity.sv taken_rule.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
hierarchy -top mdn_parity
proc
flatten
memory -nomap
select -set ram t:$mem_v2 n:*u_model.storage %i
select -set ram_out @ram %co:+[RD_DATA] @ram %d
expose -cut @ram_out
delete @ram
memory_map
opt_clean
async2sync
dffunmap
autoname
select -set keep t:$dff c:*u_desc.wt_count_q* c:*u_desc.desc_valid_q* c:*u_pool.state_q* %u %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:u_desc.wt_count_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_parity gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate

[file taken_rule.sv]
module mdn_parity_taken_rule
  import mdn_pkg::*;
(
    input logic                rst_ni,
    input logic                par_desc_valid_i,
    input prog_desc_t          par_desc_i,
    input logic [NumSlots-1:0] taken_i,
    input logic [NumSlots-1:0] desc_valid_q
);
  always_comb begin
    if (rst_ni && par_desc_valid_i) begin
      assume (taken_i[par_desc_i.slot] && !desc_valid_q[par_desc_i.slot]);
    end
  end
endmodule

bind mdn_parity_desc mdn_parity_taken_rule u_taken_rule (.*);
