// Assertion macros, compiled out for synthesis
`ifndef TDR_ASSERT_SVH
`define TDR_ASSERT_SVH

`ifdef SYNTHESIS
`define TDR_ASSERT(name, prop, clk, rst_n)
`define TDR_ASSERT_NEVER(name, expr, clk, rst_n)
`define TDR_ASSERT_KNOWN(name, expr, clk, rst_n)
`define TDR_COVER(name, prop, clk, rst_n)
`else
`define TDR_ASSERT(name, prop, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
      else $error("%m: %s failed", `"name`");
`define TDR_ASSERT_NEVER(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr)) \
      else $error("%m: %s failed", `"name`");
`define TDR_ASSERT_KNOWN(name, expr, clk, rst_n) \
    name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(expr)) \
      else $error("%m: %s failed", `"name`");
`define TDR_COVER(name, prop, clk, rst_n) \
    name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`endif

`endif
