`ifndef NRC_TB_PATHS_SVH
`define NRC_TB_PATHS_SVH

// register bank access port, the observation point for executed writes
`define NRC_TB_REGBANK(dut) dut.u_core.u_regbank

// The synthesized netlist flattens the core but keeps the register bank, so its instance name
// is an escaped identifier that needs a space before the port name.
`ifdef NRC_TB_GATE
`define NRC_TB_REGBANK_PORT(dut, port) dut.\u_core.u_regbank .port
`else
`define NRC_TB_REGBANK_PORT(dut, port) `NRC_TB_REGBANK(dut).port
`endif

`endif
