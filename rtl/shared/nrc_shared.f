rtl/pkg/nrc_pkg.sv
rtl/shared/nrc_shared_pkg.sv
+incdir+rtl/include
rtl/shared/nrc_qmon_hist.sv
rtl/shared/nrc_qmon_pattern.sv
rtl/shared/nrc_qmon.sv
rtl/shared/nrc_preset_table.sv
rtl/shared/nrc_calseq.sv
