`ifndef NRC_TB_PATHS_SVH
`define NRC_TB_PATHS_SVH

// register bank access port, the observation point for executed writes
`define NRC_TB_REGBANK(dut) dut.u_core.u_regbank

`endif
