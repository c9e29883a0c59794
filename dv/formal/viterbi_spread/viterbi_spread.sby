[tasks]
state0
state1
state2
state3
state4
state5
state6
state7
state8
state9

[options]
mode bmc
depth 3

[engines]
smtbmc yices

[script]
state0: read_slang -DSYNTHESIS -Irtl/include -G STATE=0 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state1: read_slang -DSYNTHESIS -Irtl/include -G STATE=1 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state2: read_slang -DSYNTHESIS -Irtl/include -G STATE=2 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state3: read_slang -DSYNTHESIS -Irtl/include -G STATE=3 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state4: read_slang -DSYNTHESIS -Irtl/include -G STATE=4 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state5: read_slang -DSYNTHESIS -Irtl/include -G STATE=5 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state6: read_slang -DSYNTHESIS -Irtl/include -G STATE=6 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state7: read_slang -DSYNTHESIS -Irtl/include -G STATE=7 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state8: read_slang -DSYNTHESIS -Irtl/include -G STATE=8 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
state9: read_slang -DSYNTHESIS -Irtl/include -G STATE=9 rtl/pkg/nrc_pkg.sv rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_viterbi_acs.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv --top nrc_viterbi_spread_formal
prep -top nrc_viterbi_spread_formal

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_acs.sv rtl/detect/nrc_viterbi_acs.sv
dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv dv/formal/viterbi_spread/nrc_viterbi_spread_formal.sv
