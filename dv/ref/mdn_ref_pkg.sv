// Reference model of the host-visible behaviour

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package mdn_ref_pkg;

  import mdn_pkg::*;
  import mdn_tb_pkg::*;

  // Command status of a write or flush refused for want of space
  localparam int unsigned NoSpaceStatus = 6;

  `include "mdn_ref_cmd.svh"
  `include "mdn_ref_model.svh"
  `include "mdn_ref_layout.svh"
  `include "mdn_ref_gc.svh"
  `include "mdn_ref_recon.svh"

endpackage
