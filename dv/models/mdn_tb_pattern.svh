// Unit data pattern

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_pattern;

  localparam int unsigned BeatsPerUnit = 256;

  static function logic [63:0] rotate(logic [63:0] value, int unsigned amount);
    int unsigned shift;
    shift = amount % 64;
    if (shift == 0) begin
      return value;
    end
    return (value << shift) | (value >> (64 - shift));
  endfunction

  // Build each beat from rotations of the seed only. Every beat is then linear
  // in the seed, so the XOR of two patterns is the pattern of the XOR of their
  // seeds, and a parity page of patterns is itself a pattern.
  static function logic [127:0] beat(logic [63:0] seed, int unsigned index);
    logic [63:0] low;
    logic [63:0] high;
    if (index == 0) begin
      return {rotate(seed, 29), seed};
    end
    low = rotate(seed, index) ^ rotate(seed, index * 7 + 19) ^ rotate(seed, index * 5 + 2);
    high = rotate(seed, index * 3 + 5) ^ rotate(seed, index * 11 + 40) ^
        rotate(seed, index * 7 + 7);
    return {high, low};
  endfunction

  // Recover the seed of a unit, when the unit is a pattern
  static function bit decode(const ref logic [127:0] words[], output logic [63:0] seed);
    seed = words[0][63:0];
    if (words.size() != BeatsPerUnit) begin
      return 1'b0;
    end
    for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
      if (words[index] !== beat(seed, index)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endclass
