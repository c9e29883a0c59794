`ifndef NRC_TB_PATHS_SVH
`define NRC_TB_PATHS_SVH

// internal observation points named in the unit specifications
`define NRC_TB_NCO_REMAINDER(dut) dut.remainder_q
`define NRC_TB_NCO_MU(dut) dut.mu_q
`define NRC_TB_STROBE_VALID(dut) dut.strobe_valid
`define NRC_TB_SOFT_VALID(dut) dut.soft_valid
`define NRC_TB_REG_WRITE(dut) dut.reg_write
`define NRC_TB_REG_ADDR(dut) dut.reg_addr
`define NRC_TB_REG_DATA(dut) dut.reg_wdata

`endif
