[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/detect/nrc_posteq.f dv/formal/hold_posteq/nrc_hold_posteq_formal.sv --top nrc_hold_posteq_formal
prep -top nrc_hold_posteq_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_posteq.f rtl/detect/nrc_posteq.f
rtl/detect/nrc_posteq.sv rtl/detect/nrc_posteq.sv
dv/formal/hold_posteq/nrc_hold_posteq_formal.sv dv/formal/hold_posteq/nrc_hold_posteq_formal.sv
