// Content of one 4 KiB unit

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_unit_data;

  localparam int unsigned BeatsPerUnit = 256;
  localparam logic [63:0] ZeroSeed = 64'h0;
  localparam logic [63:0] ErasedSeed = 64'hFFFF_FFFF_FFFF_FFFF;

  // A unit is either a pattern (seed alone) or raw beats
  bit           is_pattern;
  logic [ 63:0] seed;
  logic [127:0] words      [];

  static function mdn_tb_unit_data from_seed(logic [63:0] seed);
    mdn_tb_unit_data unit;
    unit = new();
    unit.is_pattern = 1'b1;
    unit.seed = seed;
    return unit;
  endfunction

  // Keep raw beats only when they are not a pattern
  static function mdn_tb_unit_data from_words(const ref logic [127:0] words[]);
    mdn_tb_unit_data unit;
    logic [63:0] seed;
    unit = new();
    if (mdn_tb_pattern::decode(words, seed)) begin
      unit.is_pattern = 1'b1;
      unit.seed = seed;
    end else begin
      unit.is_pattern = 1'b0;
      unit.words = new[BeatsPerUnit];
      foreach (words[index]) begin
        unit.words[index] = words[index];
      end
    end
    return unit;
  endfunction

  static function mdn_tb_unit_data erased();
    return from_seed(ErasedSeed);
  endfunction

  static function mdn_tb_unit_data zeros();
    return from_seed(ZeroSeed);
  endfunction

  function logic [127:0] beat(int unsigned index);
    if (is_pattern) begin
      return mdn_tb_pattern::beat(seed, index);
    end
    return words[index];
  endfunction

  function mdn_tb_unit_data copy();
    mdn_tb_unit_data unit;
    unit = new();
    unit.is_pattern = is_pattern;
    unit.seed = seed;
    if (!is_pattern) begin
      unit.words = new[BeatsPerUnit];
      foreach (words[index]) begin
        unit.words[index] = words[index];
      end
    end
    return unit;
  endfunction

  function mdn_tb_unit_data xor_with(mdn_tb_unit_data other);
    logic [127:0] result[];
    if (is_pattern && other.is_pattern) begin
      return from_seed(seed ^ other.seed);
    end
    result = new[BeatsPerUnit];
    for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
      result[index] = beat(index) ^ other.beat(index);
    end
    return from_words(result);
  endfunction

  function bit equals(mdn_tb_unit_data other);
    if (other == null) begin
      return 1'b0;
    end
    if (is_pattern && other.is_pattern) begin
      return seed == other.seed;
    end
    for (int unsigned index = 0; index < BeatsPerUnit; index++) begin
      if (beat(index) !== other.beat(index)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function bit is_seed(logic [63:0] expected);
    return is_pattern && seed == expected;
  endfunction

  function string describe();
    if (is_pattern) begin
      if (seed == ZeroSeed) begin
        return "zeros";
      end
      if (seed == ErasedSeed) begin
        return "erased";
      end
      return $sformatf("pattern %016h", seed);
    end
    return $sformatf("raw data, beat 0 %032h", words[0]);
  endfunction

endclass
