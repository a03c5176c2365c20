// Assertion macros

`ifndef CTM_ASSERT_SVH
`define CTM_ASSERT_SVH

`ifdef SYNTHESIS
`define CTM_ASSERT(name, clk, rst_n, prop)
`define CTM_ASSERT_ASYNC(name, clk, prop)
`define CTM_ASSUME(name, clk, rst_n, prop)
`define CTM_COVER(name, clk, rst_n, prop)
`define CTM_ASSERT_INIT(name, cond)
`else
`define CTM_ASSERT(name, clk, rst_n, prop) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed in %m", `"name`");
`define CTM_ASSERT_ASYNC(name, clk, prop) \
  name: assert property (@(posedge clk) (prop)) \
    else $error("assertion %s failed in %m", `"name`");
`define CTM_ASSUME(name, clk, rst_n, prop) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed in %m", `"name`");
`define CTM_COVER(name, clk, rst_n, prop) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define CTM_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "parameter check %s failed in %m", `"name`"); \
  end
`endif

`endif
