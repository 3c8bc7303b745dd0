// Checks of the whole bench

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package mdn_tb_check_pkg;

  import mdn_pkg::*;
  import mdn_tb_pkg::*;
  import mdn_ref_pkg::*;

  `include "mdn_tb_checker.svh"
  `include "mdn_tb_stripe_check.svh"

endpackage
