rtl/pkg/nrc_pkg.sv
rtl/fe/nrc_fe_db_pkg.sv
+incdir+rtl/include
rtl/fe/nrc_fe_env.sv
rtl/fe/nrc_fe_loop.sv
rtl/fe/nrc_fe_ctrl.sv
