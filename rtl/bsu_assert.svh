// Assertion macros shared by every module
`ifndef BSU_ASSERT_SVH
`define BSU_ASSERT_SVH

`ifdef SYNTHESIS
`define BSU_ASSERTIONS_OFF
`endif
`ifdef BSU_NO_ASSERT
`define BSU_ASSERTIONS_OFF
`endif

`ifndef BSU_ASSERTIONS_OFF

`define BSU_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define BSU_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %s failed: unknown value", `"name`");

`define BSU_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define BSU_ASSERT(name, prop, clk, rst_n)
`define BSU_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BSU_COVER(name, prop, clk, rst_n)

`endif

`endif
