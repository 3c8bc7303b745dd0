# Mutant 19: the default of job_none in rtl/parity/mdn_parity.sv is one
# instead of zero. The flag keeps the default only when the head of the
# write-through jobs names a slot that matches none of the five slots, so the
# two copies differ only if a job names slot 5 to 7.
#
# The proof assumes the slot parts of the two XOR port rules that the module
# asserts in simulation (mdn_parity_xor_slot_taken and
# mdn_parity_rx_slot_range): a valid stream or reconstruction request names a
# slot below NumSlots. The first file below binds both into the two copies as
# immediate assumptions.
#
# A job head comes from the job queue or from the retry queue, whose entries
# come from the response queue, which is fed by the job heads and by the
# reconstruction write-outs. These four queues of the write unit and the held
# write-out (rjob_again_data_q) are kept, and every other flip-flop is cut
# into a shared input and output. The flag itself is brought out as an
# output, and every other output is dropped, because the rest of the module
# is the same logic in both copies. The flag is not cut at its reader
# (u_xor.job_none_i), because after flattening both copies' output of that
# cut was the shared input, and the flag's logic dropped out of the miter.
# The miter compares the flag and the kept flip-flops, and the second
# file below asserts in each copy that every entry of the four queues and the
# held write-out names a slot below NumSlots. Together these are inductive,
# so k-induction at depth 2 proves them. PDR on the flag alone had no answer
# within five minutes. Without the assumption on the stream port the induction fails
# on a job queue entry, and changing the flag's compare (pending count not
# zero in place of zero) fails at step 0.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_ram_pkg.sv gold/rtl/lib/mdn_ram_sp.sv gold/rtl/parity/mdn_parity_pkg.sv gold/rtl/parity/mdn_parity_pool.sv gold/rtl/parity/mdn_parity_retire.sv gold/rtl/parity/mdn_parity_dispatch.sv gold/rtl/parity/mdn_parity_xor.sv gold/rtl/parity/mdn_parity_write.sv gold/rtl/parity/mdn_parity_desc.sv gold/rtl/parity/mdn_parity.sv slot_rules.sv queue_slots.sv gold/rtl/macro/mdn_macro_tally_pkg.sv gold/rtl/macro/mdn_macro_sram.sv gold/rtl/macro/mdn_macro_regfile.sv gold/rtl/macro/fakeram7_256x256.sv gold/rtl/macro/fakeram7_64x256.sv gold/rtl/macro/fakeram7_128x64.sv gold/rtl/macro/fakeram7_256x32.sv gold/rtl/macro/fakeregfile_128x64.sv gold/rtl/macro/fakeregfile_64x64.sv gold/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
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
select -set keep t:$dff c:*u_write.u_jobs.* c:*u_write.u_write_retries.* c:*u_write.u_responses.* c:*u_write.u_recon_jobs.* c:*rjob_again_data_q* %u %u %u %u %i
expose -evert-dff t:$dff @keep %d
expose w:job_none
delete -output o:* w:job_none %d
select -set keep_q @keep %co:+[Q] @keep %d
expose @keep_q
opt_clean
rename mdn_parity gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_ram_pkg.sv gate/rtl/lib/mdn_ram_sp.sv gate/rtl/parity/mdn_parity_pkg.sv gate/rtl/parity/mdn_parity_pool.sv gate/rtl/parity/mdn_parity_retire.sv gate/rtl/parity/mdn_parity_dispatch.sv gate/rtl/parity/mdn_parity_xor.sv gate/rtl/parity/mdn_parity_write.sv gate/rtl/parity/mdn_parity_desc.sv gate/rtl/parity/mdn_parity.sv slot_rules.sv queue_slots.sv gate/rtl/macro/mdn_macro_tally_pkg.sv gate/rtl/macro/mdn_macro_sram.sv gate/rtl/macro/mdn_macro_regfile.sv gate/rtl/macro/fakeram7_256x256.sv gate/rtl/macro/fakeram7_64x256.sv gate/rtl/macro/fakeram7_128x64.sv gate/rtl/macro/fakeram7_256x32.sv gate/rtl/macro/fakeregfile_128x64.sv gate/rtl/macro/fakeregfile_64x64.sv gate/rtl/macro/fakeregfile_32x46.sv --top mdn_parity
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
select -set keep t:$dff c:*u_write.u_jobs.* c:*u_write.u_write_retries.* c:*u_write.u_responses.* c:*u_write.u_recon_jobs.* c:*rjob_again_data_q* %u %u %u %u %i
expose -evert-dff t:$dff @keep %d
expose w:job_none
delete -output o:* w:job_none %d
select -set keep_q @keep %co:+[Q] @keep %d
expose @keep_q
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

[file slot_rules.sv]
module mdn_parity_slot_rules
  import mdn_pkg::*;
(
    input logic       xor_valid_i,
    input xor_req_t   xor_i,
    input logic       rx_valid_i,
    input recon_xor_t rx_i
);
  always_comb begin
    if (xor_valid_i) begin
      assume ({1'b0, xor_i.slot} < (SlotW + 1)'(NumSlots));
    end
    if (rx_valid_i) begin
      assume ({1'b0, rx_i.qtr.slot} < (SlotW + 1)'(NumSlots));
    end
  end
endmodule

bind mdn_parity mdn_parity_slot_rules u_slot_rules (.*);

[file queue_slots.sv]
module mdn_parity_queue_slots
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input wr_job_t rjob_again_data_q
);
  function automatic logic slot_ok(input wr_job_t job);
    return {1'b0, job.slot} < (SlotW + 1)'(NumSlots);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < JobDepth; e++) begin
      assert (slot_ok(u_jobs.storage_q[e]));
    end
    for (int unsigned e = 0; e < ResponseDepth; e++) begin
      assert (slot_ok(u_write_retries.storage_q[e]));
      assert (slot_ok(u_responses.storage_q[e]));
    end
    for (int unsigned e = 0; e < ReconJobDepth; e++) begin
      assert (slot_ok(u_recon_jobs.storage_q[e]));
    end
    assert (slot_ok(rjob_again_data_q));
  end
endmodule

bind mdn_parity_write mdn_parity_queue_slots u_queue_slots (.*);
