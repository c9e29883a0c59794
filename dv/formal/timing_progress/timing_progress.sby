[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 12
reach: mode cover
reach: depth 50

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/timing/nrc_timing.f rtl/shared/nrc_phasor_angle.sv rtl/shared/nrc_head_freq.sv dv/formal/timing_progress/nrc_timing_progress_formal.sv --top nrc_timing_progress_formal
prep -top nrc_timing_progress_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing.f rtl/timing/nrc_timing.f
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_phasor_pkg.sv rtl/timing/nrc_phasor_pkg.sv
rtl/timing/nrc_nco.sv rtl/timing/nrc_nco.sv
rtl/timing/nrc_interp.sv rtl/timing/nrc_interp.sv
rtl/timing/nrc_timing_fd.sv rtl/timing/nrc_timing_fd.sv
rtl/timing/nrc_timing_lock.sv rtl/timing/nrc_timing_lock.sv
rtl/timing/nrc_timing_avg.sv rtl/timing/nrc_timing_avg.sv
rtl/timing/nrc_timing_phasor.sv rtl/timing/nrc_timing_phasor.sv
rtl/timing/nrc_timing.sv rtl/timing/nrc_timing.sv
rtl/shared/nrc_phasor_angle.sv rtl/shared/nrc_phasor_angle.sv
rtl/shared/nrc_head_freq.sv rtl/shared/nrc_head_freq.sv
dv/formal/timing_progress/nrc_timing_progress_formal.sv dv/formal/timing_progress/nrc_timing_progress_formal.sv
