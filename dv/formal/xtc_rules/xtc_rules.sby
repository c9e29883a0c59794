[tasks]
bypass
latency
frozen
hold
inactive0
inactive1
clear

[options]
mode prove
bypass: depth 24
frozen: depth 6
hold: depth 6
clear: depth 6
inactive0: depth 4
inactive1: depth 4

[engines]
bypass: abc pdr
bypass: smtbmc yices
latency: abc pdr
frozen: smtbmc yices
hold: smtbmc yices
clear: smtbmc yices
inactive0: smtbmc yices
inactive1: smtbmc yices

[script]
bypass: read_slang -DSYNTHESIS -Irtl/include -G RULE=0 -G TAPS=3 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
latency: read_slang -DSYNTHESIS -Irtl/include -G RULE=1 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
frozen: read_slang -DSYNTHESIS -Irtl/include -G RULE=2 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
hold: read_slang -DSYNTHESIS -Irtl/include -G RULE=3 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
inactive0: read_slang -DSYNTHESIS -Irtl/include -G RULE=4 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
inactive1: read_slang -DSYNTHESIS -Irtl/include -G RULE=5 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
clear: read_slang -DSYNTHESIS -Irtl/include -G RULE=6 -f rtl/detect/nrc_xtc.f dv/formal/xtc_rules/nrc_xtc_rules_formal.sv --top nrc_xtc_rules_formal
prep -top nrc_xtc_rules_formal
bypass: cutpoint w:*.partial_high_q* w:*.partial_low_q*
hold: cutpoint w:*.partial_high_q* w:*.partial_low_q* w:*.error_partial_high_q* w:*.error_partial_low_q*
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_interp.sv rtl/timing/nrc_interp.sv
rtl/detect/nrc_xtc.f rtl/detect/nrc_xtc.f
rtl/detect/nrc_xtc.sv rtl/detect/nrc_xtc.sv
dv/formal/xtc_rules/nrc_xtc_rules_formal.sv dv/formal/xtc_rules/nrc_xtc_rules_formal.sv
