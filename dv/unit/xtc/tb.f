-f rtl/timing/nrc_timing.f
rtl/detect/nrc_xtc.sv
dv/unit/xtc/tb_xtc.sv
