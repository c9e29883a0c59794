+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_phasor_pkg.sv
rtl/shared/nrc_phasor_angle.sv
rtl/shared/nrc_head_freq.sv
dv/unit/head_freq/tb_head_freq.sv
