// SRAM macro tally for simulation

package mdn_macro_tally_pkg;

  longint unsigned macro_bits = 0;
  int unsigned macro_count = 0;
  int unsigned shape_count[string];

  // Count one macro instance at time zero
  function automatic void add(input int unsigned words, input int unsigned width);
    macro_bits += longint'(words) * width;
    macro_count++;
    shape_count[$sformatf("%0dx%0d", words, width)]++;
  endfunction

endpackage
