// One programmed NAND page

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_nand_page;

  // A failed page keeps the data that was meant for it, so that a parity
  // check can still use it, but never reads back. A blank one reads back as
  // erased, with no error.
  bit              failed;
  bit              blank;
  mdn_tb_unit_data sector        [4];
  longint unsigned program_cycle;

endclass
