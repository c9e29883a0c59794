+define+NRC_TB_GATE
+incdir+dv/top
dv/top/nrc_tb_if.sv
dv/top/nrc_tb_pkg.sv
dv/top/nrc_tb_probes.sv
dv/top/nrc_axis_checker.sv
dv/top/nrc_axis_reset_checker.sv
dv/top/nrc_afe_model.sv
dv/top/nrc_regs_dpi.c
dv/top/tb_nrc_rdc1.sv
dv/gate/fakeram_256x128.sv
