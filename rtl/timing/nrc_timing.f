+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_phasor_pkg.sv
rtl/timing/nrc_nco.sv
rtl/timing/nrc_interp.sv
rtl/timing/nrc_timing_fd.sv
rtl/timing/nrc_timing_lock.sv
rtl/timing/nrc_timing_avg.sv
rtl/timing/nrc_timing_phasor.sv
rtl/timing/nrc_timing.sv
