# Mutant 75: the reset value of every entry of parts_q in
# rtl/parity/mdn_parity_retire.sv is all ones instead of zero. An entry is
# loaded when it is pushed, and the head reads its count only while the ring
# is not empty, so only entries pushed since the reset are read.
#
# The proof assumes the port rules that the module asserts in simulation
# (mdn_parity_retire_push_room, mdn_parity_retire_mark_outstanding,
# mdn_parity_retire_hold_outstanding, mdn_parity_retire_mark_apart,
# mdn_parity_retire_hold_apart and mdn_parity_retire_one_event).
#
# PDR on the plain miter needs the invariant that every entry between the
# pointers was pushed since the reset, over 64 entries, and had no answer
# after 300 s. Here the pointers and counts of each copy are brought out as
# ports, and the miter below states that invariant, so k-induction proves it
# along with the outputs.
# Run from the folder that dv/mutants/equiv/run.sh prepares.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I gold/rtl/pkg gold/rtl/pkg/mdn_pkg.sv gold/rtl/parity/mdn_parity_pkg.sv --empty-blackboxes miter.sv --top mdn_retire_miter
delete =mdn_parity_retire_gold =mdn_parity_retire_gate
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gold/rtl/pkg -I gold/rtl/lib gold/rtl/pkg/mdn_pkg.sv gold/rtl/parity/mdn_parity_pkg.sv gold/rtl/parity/mdn_parity_retire.sv --top mdn_parity_retire
proc mdn_parity_retire
opt_clean mdn_parity_retire
expose mdn_parity_retire/w:parts_q mdn_parity_retire/w:head_q mdn_parity_retire/w:tail_q
rename mdn_parity_retire mdn_parity_retire_gold
read_slang --ignore-initial -D SYNTHESIS -D MDN_CHANNELS=2 -D MDN_WAYS=2 -D MDN_GROUP_WIDTH=4 -D MDN_BLOCKS=8 -D MDN_PAGES=8 -D MDN_CACHE_LINES=64 -I gate/rtl/pkg -I gate/rtl/lib gate/rtl/pkg/mdn_pkg.sv gate/rtl/parity/mdn_parity_pkg.sv gate/rtl/parity/mdn_parity_retire.sv --top mdn_parity_retire
proc mdn_parity_retire
opt_clean mdn_parity_retire
expose mdn_parity_retire/w:parts_q mdn_parity_retire/w:head_q mdn_parity_retire/w:tail_q
rename mdn_parity_retire mdn_parity_retire_gate
hierarchy -top mdn_retire_miter
proc
flatten
async2sync
setundef -init -zero

[files]
gold
gate

[file miter.sv]
module mdn_retire_miter
  import mdn_pkg::*;
  import mdn_parity_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_valid_i,
    input logic               push_done_i,
    input logic [XorSeqW-1:0] push_seq_i,
    input logic               mark_valid_i,
    input logic [XorSeqW-1:0] mark_seq_i,
    input logic               hold_valid_i,
    input logic [XorSeqW-1:0] hold_seq_i
);

  localparam int unsigned PartsBits = PartsW * RetireDepth;

  logic [1:0] room;
  logic [1:0][XorSeqW-1:0] retired;
  logic [1:0] empty;
  logic [1:0][PartsBits-1:0] parts;
  logic [1:0][XorSeqW-1:0] head;
  logic [1:0][XorSeqW-1:0] tail;

  mdn_parity_retire_gold u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_done_i (push_done_i),
      .push_seq_i  (push_seq_i),
      .room_o      (room[0]),
      .mark_valid_i(mark_valid_i),
      .mark_seq_i  (mark_seq_i),
      .hold_valid_i(hold_valid_i),
      .hold_seq_i  (hold_seq_i),
      .retired_o   (retired[0]),
      .empty_o     (empty[0]),
      .parts_q     (parts[0]),
      .head_q      (head[0]),
      .tail_q      (tail[0])
  );

  mdn_parity_retire_gate u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_done_i (push_done_i),
      .push_seq_i  (push_seq_i),
      .room_o      (room[1]),
      .mark_valid_i(mark_valid_i),
      .mark_seq_i  (mark_seq_i),
      .hold_valid_i(hold_valid_i),
      .hold_seq_i  (hold_seq_i),
      .retired_o   (retired[1]),
      .empty_o     (empty[1]),
      .parts_q     (parts[1]),
      .head_q      (head[1]),
      .tail_q      (tail[1])
  );

  // Read an entry of the gold copy. The flattened array holds entry 0 in its top bits.
  function automatic logic [PartsW-1:0] gold_parts(input logic [XorSeqW-1:0] seq);
    return parts[0][PartsW*(RetireDepth-1-32'(seq[RetireIdxW-1:0]))+:PartsW];
  endfunction

  logic [XorSeqW-1:0] count;
  assign count = tail[0] - head[0];

  // Keep the port rules of the ring outside reset
  always_comb begin
    if (rst_ni) begin
      if (push_valid_i) begin
        assume (room[0] && push_seq_i == tail[0]);
      end
      if (mark_valid_i) begin
        assume (XorSeqW'(mark_seq_i - head[0]) < count && gold_parts(mark_seq_i) != '0);
      end
      if (hold_valid_i) begin
        assume (XorSeqW'(hold_seq_i - head[0]) < count && gold_parts(hold_seq_i) != '1);
      end
      if (mark_valid_i && push_valid_i) begin
        assume (mark_seq_i[RetireIdxW-1:0] != tail[0][RetireIdxW-1:0]);
      end
      if (hold_valid_i && push_valid_i) begin
        assume (hold_seq_i[RetireIdxW-1:0] != tail[0][RetireIdxW-1:0]);
      end
      assume (!(hold_valid_i && mark_valid_i));
    end
  end

  // Compare the outputs, and the entries between the pointers
  always_comb begin
    assert (room[0] == room[1]);
    assert (retired[0] == retired[1]);
    assert (empty[0] == empty[1]);
    assert (head[0] == head[1]);
    assert (tail[0] == tail[1]);
    assert (count <= XorSeqW'(RetireDepth));
    for (int unsigned e = 0; e < RetireDepth; e++) begin
      if (RetireIdxW'(RetireIdxW'(e) - head[0][RetireIdxW-1:0]) < count) begin
        assert (parts[0][PartsW*(RetireDepth-1-e)+:PartsW]
                == parts[1][PartsW*(RetireDepth-1-e)+:PartsW]);
      end
    end
  end

endmodule

// Port lists of the two copies, replaced by the copies themselves
module mdn_parity_retire_gold (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         push_valid_i,
    input  logic         push_done_i,
    input  logic [  7:0] push_seq_i,
    output logic         room_o,
    input  logic         mark_valid_i,
    input  logic [  7:0] mark_seq_i,
    input  logic         hold_valid_i,
    input  logic [  7:0] hold_seq_i,
    output logic [  7:0] retired_o,
    output logic         empty_o,
    output logic [319:0] parts_q,
    output logic [  7:0] head_q,
    output logic [  7:0] tail_q
);
endmodule

module mdn_parity_retire_gate (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         push_valid_i,
    input  logic         push_done_i,
    input  logic [  7:0] push_seq_i,
    output logic         room_o,
    input  logic         mark_valid_i,
    input  logic [  7:0] mark_seq_i,
    input  logic         hold_valid_i,
    input  logic [  7:0] hold_seq_i,
    output logic [  7:0] retired_o,
    output logic         empty_o,
    output logic [319:0] parts_q,
    output logic [  7:0] head_q,
    output logic [  7:0] tail_q
);
endmodule
