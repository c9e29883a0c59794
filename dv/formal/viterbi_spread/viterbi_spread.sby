[options]
mode bmc
timeout 300
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
prep -top nrc_viterbi_spread_formal

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_acs.sv rtl/detect/nrc_viterbi_acs.sv
dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv
