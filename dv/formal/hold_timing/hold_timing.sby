[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/timing/nrc_timing.f dv/formal/hold_timing/nrc_hold_timing_formal.sv --top nrc_hold_timing_formal
prep -top nrc_hold_timing_formal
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
dv/formal/hold_timing/nrc_hold_timing_formal.sv dv/formal/hold_timing/nrc_hold_timing_formal.sv
