-f rtl/nrc_rdc4.f
+incdir+dv/top
dv/top/nrc_tb_if.sv
dv/top/nrc_tb_pkg.sv
dv/top/nrc_axis_checker.sv
dv/top/nrc_afe_model.sv
dv/top/nrc_regs_dpi.c
dv/accuracy/tb_xtalk.sv
