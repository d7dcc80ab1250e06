// Assertion macros

`ifndef BSP_ASSERT_SVH
`define BSP_ASSERT_SVH

`ifndef SYNTHESIS
`define BSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define BSP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define BSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define BSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");
`else
`define BSP_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BSP_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define BSP_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define BSP_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

// A valid/ready source holds its payload until taken
`define BSP_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `BSP_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`endif
