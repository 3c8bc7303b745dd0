// One AXI burst in a slave

// Bench arithmetic mixes widths freely, so width lint is off
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

class mdn_tb_axi_burst;

  logic            [  5:0] id;
  logic            [ 39:0] addr;
  int unsigned             len;
  logic            [  1:0] resp;
  logic            [  1:0] beat_resp[];
  logic            [127:0] data    [];
  logic            [ 15:0] strb    [];
  int unsigned             index;
  longint unsigned         start;
  longint unsigned         due;
  longint unsigned         serial;
  bit                      applied;

endclass
