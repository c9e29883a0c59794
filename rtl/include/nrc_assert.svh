`ifndef NRC_ASSERT_SVH
`define NRC_ASSERT_SVH

// concurrent checks are compiled for simulation only
`ifndef SYNTHESIS

// disable iff reads the reset through an assign to keep it out of the SYNCASYNCNET check.
// the check judges a net by its first clocked reader only, so a waiver on that reader would
// also hide a real synchronous use of the same reset.
`define NRC_ASSERT(name, prop, clk, rst_n) \
  logic name``_off; \
  assign name``_off = !(rst_n); \
  name: assert property (@(posedge clk) disable iff (name``_off) (prop)) \
    else $error("%m: %s failed", `"name`");

`define NRC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  logic name``_off; \
  assign name``_off = !(rst_n); \
  name: assert property (@(posedge clk) disable iff (name``_off) !$isunknown(sig)) \
    else $error("%m: %s has unknown bits", `"name`");

`define NRC_COVER(name, prop, clk, rst_n) \
  logic name``_off; \
  assign name``_off = !(rst_n); \
  name: cover property (@(posedge clk) disable iff (name``_off) (prop));
`else
`define NRC_ASSERT(name, prop, clk, rst_n)
`define NRC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define NRC_COVER(name, prop, clk, rst_n)
`endif

`endif
