// =============================================================================
// hwd_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef HWD_ASSERT_SVH
`define HWD_ASSERT_SVH

// Assertions are left out of synthesis and of the Yosys structural checks.
`ifndef SYNTHESIS

`define HWD_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%0t] %m: assertion %s failed", $time, `"name`");

`define HWD_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("[%0t] %m: %s is unknown", $time, `"name`");

`define HWD_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("[%0t] %m: %s is not one-hot", $time, `"name`");

// valid held with stable payload until ready
`define HWD_ASSERT_STABLE(name, valid, ready, data, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid) && $stable(data)) \
    else $error("[%0t] %m: %s dropped or changed before ready", $time, `"name`");

`define HWD_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define HWD_ASSERT(name, prop, clk, rst_n)
`define HWD_ASSERT_KNOWN(name, sig, clk, rst_n)
`define HWD_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define HWD_ASSERT_STABLE(name, valid, ready, data, clk, rst_n)
`define HWD_COVER(name, prop, clk, rst_n)

`endif

`endif
