-f rtl/nrc_rdc4.f
+incdir+dv/top
+incdir+dv/top4
dv/top/nrc_tb_if.sv
dv/top/nrc_tb_pkg.sv
dv/top/nrc_axis_checker.sv
dv/top/nrc_axis_reset_checker.sv
dv/top/nrc_apb_progress_checker.sv
dv/top/nrc_afe_model.sv
dv/top4/nrc_beam_snapshot_checker.sv
dv/formal/head_freq/nrc_head_freq_checker.sv
dv/top/nrc_regs_dpi.c
dv/top4/nrc_tb4_probes.sv
dv/top4/tb_nrc_rdc4.sv
