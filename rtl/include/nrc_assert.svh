`ifndef NRC_ASSERT_SVH
`define NRC_ASSERT_SVH

// concurrent checks are compiled for simulation only
`ifndef SYNTHESIS
`define NRC_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

`define NRC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s has unknown bits", `"name`");

`define NRC_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`else
`define NRC_ASSERT(name, prop, clk, rst_n)
`define NRC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define NRC_COVER(name, prop, clk, rst_n)
`endif

`endif
