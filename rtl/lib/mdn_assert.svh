// Assertion macros

`ifndef MDN_ASSERT_SVH
`define MDN_ASSERT_SVH

// Synthesis and the formal front end see none of these
`ifndef SYNTHESIS
`define MDN_ASSERTIONS_ON
`endif

`ifdef MDN_ASSERTIONS_ON

// Concurrent property checked on every clock outside reset
`define MDN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("mdn assertion %s failed", `"name`");

// Valid held and payload stable until ready
`define MDN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> (valid)) \
    else $error("mdn assertion %s_hold failed", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> $stable(payload)) \
    else $error("mdn assertion %s_stable failed", `"name`");

// Signal never unknown outside reset
`define MDN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("mdn assertion %s failed", `"name`");

// Immediate check at elaboration or in a process
`define MDN_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "mdn parameter check %s failed", `"name`"); \
  end

`define MDN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define MDN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define MDN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define MDN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define MDN_ASSERT_INIT(name, cond)
`define MDN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
