// Assertion macros shared by every module

`ifndef ASU_ASSERT_SVH
`define ASU_ASSERT_SVH

`ifndef SYNTHESIS

// Property that must hold on every clock out of reset
`define ASU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Condition that must hold whenever it is evaluated, outside reset
`define ASU_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(cond)) \
    else $error("%m: assertion %s failed", `"name`");

// Valid held and payload stable until the handshake
`define ASU_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: assertion %s failed", `"name`");

// Signal is never unknown out of reset
`define ASU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: assertion %s failed", `"name`");

// Coverage point
`define ASU_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define ASU_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define ASU_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define ASU_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define ASU_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define ASU_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
