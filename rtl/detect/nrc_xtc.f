+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_interp.sv
rtl/detect/nrc_xtc.sv
