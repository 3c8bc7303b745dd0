# Mutant 73: the default of head_closed in rtl/parity/mdn_parity.sv is all ones
# instead of zero. A stream head's flag keeps the default only when the slot of
# the head entry matches none of the five slots, so the two copies differ only
# if a stream queue holds a request for slot 5 to 7.
#
# The proof assumes the slot part of the XOR port rule that the module asserts
# in simulation (mdn_parity_xor_slot_taken): a valid request names a slot below
# NumSlots, because the allocator names only slots it has taken. The file below
# binds it into both copies as an immediate assumption.
#
# The read data of the slot RAM models is a shared input. Every flip-flop but
# the two stream queues of the dispatch (storage, pointers and counts) is cut
# into an input (its value) and an output (its next value), shared by both
# copies. The flags are cut at the dispatch input (u_dispatch.head_closed_i),
# so that their readers see a shared input. Only the flags themselves are then
# compared, and the rest of the module is the same logic in both copies. Note
# that head_closed itself is an alias of that input after flattening, and
# cutting the alias leaves the flags' logic out of the miter. PDR proves that
# no queue entry names a slot above 4, so the flags agree in every reachable
# state.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/parity/mdn_parity_pkg.sv gold/rtl/parity/mdn_parity_pool.sv gold/rtl/parity/mdn_parity_retire.sv gold/rtl/parity/mdn_parity_dispatch.sv gold/rtl/parity/mdn_parity_xor.sv gold/rtl/parity/mdn_parity_write.sv gold/rtl/parity/mdn_parity_desc.sv gold/rtl/parity/mdn_parity.sv slot_rule.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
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
select -set keep t:$dff c:*gen_stream*u_queue* %i
expose -evert-dff t:$dff @keep %d
expose -cut w:u_dispatch.head_closed_i
delete -output o:* w:u_dispatch.head_closed_i %d
opt_clean
rename mdn_parity gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/parity/mdn_parity_pkg.sv gate/rtl/parity/mdn_parity_pool.sv gate/rtl/parity/mdn_parity_retire.sv gate/rtl/parity/mdn_parity_dispatch.sv gate/rtl/parity/mdn_parity_xor.sv gate/rtl/parity/mdn_parity_write.sv gate/rtl/parity/mdn_parity_desc.sv gate/rtl/parity/mdn_parity.sv slot_rule.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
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
select -set keep t:$dff c:*gen_stream*u_queue* %i
expose -evert-dff t:$dff @keep %d
expose -cut w:u_dispatch.head_closed_i
delete -output o:* w:u_dispatch.head_closed_i %d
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

[file slot_rule.sv]
module mdn_parity_slot_rule
  import mdn_pkg::*;
(
    input logic     xor_valid_i,
    input xor_req_t xor_i
);
  always_comb begin
    if (xor_valid_i) begin
      assume ({1'b0, xor_i.slot} < (SlotW + 1)'(NumSlots));
    end
  end
endmodule

bind mdn_parity mdn_parity_slot_rule u_slot_rule (.*);
