[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include rtl/pkg/nrc_pkg.sv rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_phasor_pkg.sv rtl/shared/nrc_phasor_angle.sv rtl/shared/nrc_head_freq.sv dv/formal/head_freq/nrc_head_freq_formal.sv --top nrc_head_freq_formal -G BEAMS=2
prep -top nrc_head_freq_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_phasor_pkg.sv rtl/timing/nrc_phasor_pkg.sv
rtl/shared/nrc_phasor_angle.sv rtl/shared/nrc_phasor_angle.sv
rtl/shared/nrc_head_freq.sv rtl/shared/nrc_head_freq.sv
dv/formal/head_freq/nrc_head_freq_formal.sv dv/formal/head_freq/nrc_head_freq_formal.sv
