-f rtl/timing/nrc_timing.f
+incdir+dv/unit/xtc
rtl/detect/nrc_xtc.sv
dv/unit/xtc/tb_xtc.sv
