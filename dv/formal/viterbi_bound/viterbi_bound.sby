[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv dv/formal/viterbi_bound/nrc_viterbi_bound_formal.sv --top nrc_viterbi_bound_formal
prep -top nrc_viterbi_bound_formal

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_detect_pkg.sv
dv/formal/viterbi_bound/nrc_viterbi_bound_formal.sv dv/formal/viterbi_bound/nrc_viterbi_bound_formal.sv
