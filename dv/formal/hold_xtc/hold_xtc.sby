[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/detect/nrc_posteq.f -f rtl/detect/nrc_xtc.f dv/formal/hold_xtc/nrc_hold_xtc_formal.sv --top nrc_hold_xtc_formal
prep -top nrc_hold_xtc_formal
cutpoint w:*.partial_high_q* w:*.partial_low_q* w:*.error_partial_high_q* w:*.error_partial_low_q*
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_interp.sv rtl/timing/nrc_interp.sv
rtl/detect/nrc_posteq.f rtl/detect/nrc_posteq.f
rtl/detect/nrc_posteq.sv rtl/detect/nrc_posteq.sv
rtl/detect/nrc_xtc.f rtl/detect/nrc_xtc.f
rtl/detect/nrc_xtc.sv rtl/detect/nrc_xtc.sv
dv/formal/hold_xtc/nrc_hold_xtc_formal.sv dv/formal/hold_xtc/nrc_hold_xtc_formal.sv
