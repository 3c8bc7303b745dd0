// RAM wrapper macro choice

package mdn_ram_pkg;

  localparam int unsigned MaxMacroKinds = 8;
  localparam int unsigned MacroDimW = 32;

  // Words or widths of the macro kinds, kind 0 in the lowest field
  typedef logic [MaxMacroKinds-1:0][MacroDimW-1:0] macro_dims_t;

  // Count the tiles of one macro kind that cover a words x width array
  function automatic int unsigned macro_tiles(input int unsigned words, input int unsigned width,
                                              input int unsigned macro_words,
                                              input int unsigned macro_width);
    return ((words + macro_words - 1) / macro_words) * ((width + macro_width - 1) / macro_width);
  endfunction

  // Count the bits those tiles hold
  function automatic longint unsigned macro_tile_bits(
      input int unsigned words, input int unsigned width, input int unsigned macro_words,
      input int unsigned macro_width);
    return longint'(macro_tiles(words, width, macro_words, macro_width)) * macro_words *
        macro_width;
  endfunction

  // Choose the kind that leaves the fewest bits unused, then the fewest tiles
  function automatic int unsigned pick_macro(
      input int unsigned words, input int unsigned width, input int unsigned kinds,
      input macro_dims_t macro_words, input macro_dims_t macro_width);
    int unsigned best = 0;
    longint unsigned best_bits = macro_tile_bits(words, width, macro_words[0], macro_width[0]);
    int unsigned best_tiles = macro_tiles(words, width, macro_words[0], macro_width[0]);
    for (int unsigned kind = 1; kind < kinds; kind++) begin
      longint unsigned bits = macro_tile_bits(words, width, macro_words[kind], macro_width[kind]);
      int unsigned count = macro_tiles(words, width, macro_words[kind], macro_width[kind]);
      if (bits < best_bits || (bits == best_bits && count < best_tiles)) begin
        best = kind;
        best_bits = bits;
        best_tiles = count;
      end
    end
    return best;
  endfunction

endpackage
