# Mutant 94: the reset value of img_beat_q in rtl/meta/mdn_meta_dram.sv is all
# ones instead of zero. The count moves only on an image read beat, and a load
# start clears it before the first image read address is sent.
#
# The proof assumes the read channel rule that the module asserts in
# simulation (the image case of mdn_meta_r_expected): a beat with the image
# read ID comes only in the load state or while the load's count pass runs,
# because DRAM answers only the reads it was sent. The count pass takes its
# own beats, which do not move the beat count. The file below binds the rule
# into both copies as an immediate assumption.
#
# Every flip-flop but the beat count and the image state is cut into an input
# (its value) and an output (its next value), shared by both copies. The
# outputs that the count does not reach are the same logic in both copies and
# are dropped, so PDR only tracks the kept registers.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/lib/mdn_fifo.sv gold/rtl/lib/mdn_rr_arb.sv gold/rtl/meta/mdn_meta_pkg.sv gold/rtl/meta/mdn_meta_count.sv gold/rtl/meta/mdn_meta_dram.sv image_rule.sv --top mdn_meta_dram
hierarchy -top mdn_meta_dram
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:img_beat_q* c:img_mode_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:img_beat_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_meta_dram gold
design -stash gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/lib/mdn_fifo.sv gate/rtl/lib/mdn_rr_arb.sv gate/rtl/meta/mdn_meta_pkg.sv gate/rtl/meta/mdn_meta_count.sv gate/rtl/meta/mdn_meta_dram.sv image_rule.sv --top mdn_meta_dram
hierarchy -top mdn_meta_dram
proc
flatten
async2sync
dffunmap
autoname
select -set keep t:$dff c:img_beat_q* c:img_mode_q* %u %i
expose -evert-dff t:$dff @keep %d
select -set reach w:img_beat_q %co*
delete -output o:* @reach %d
opt_clean
rename mdn_meta_dram gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -init -zero

[files]
gold
gate

[file image_rule.sv]
module mdn_meta_image_rule
  import mdn_pkg::*;
  import mdn_meta_pkg::*;
(
    input logic      dram_r_valid_i,
    input logic      dram_r_ready_o,
    input axi_r_t    dram_r_i,
    input img_mode_e img_mode_q,
    input logic      count_busy
);
  always_comb begin
    if (dram_r_valid_i && dram_r_ready_o && dram_r_i.id == RidImage) begin
      assume ((img_mode_q == I_LOAD) || count_busy);
    end
  end
endmodule

bind mdn_meta_dram mdn_meta_image_rule u_image_rule (.*);
