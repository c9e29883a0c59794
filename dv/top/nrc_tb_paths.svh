`ifndef NRC_TB_PATHS_SVH
`define NRC_TB_PATHS_SVH

// core-side register writes, defined once the register bank names its write port
// `define NRC_TB_REG_WRITE(dut) dut.reg_write
// `define NRC_TB_REG_ADDR(dut) dut.reg_addr
// `define NRC_TB_REG_DATA(dut) dut.reg_wdata

`endif
