[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/fe/nrc_fe_ctrl.f dv/formal/hold_fe/nrc_hold_fe_formal.sv --top nrc_hold_fe_formal
prep -top nrc_hold_fe_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/fe/nrc_fe_ctrl.f rtl/fe/nrc_fe_ctrl.f
rtl/fe/nrc_fe_db_pkg.sv rtl/fe/nrc_fe_db_pkg.sv
rtl/fe/nrc_fe_env.sv rtl/fe/nrc_fe_env.sv
rtl/fe/nrc_fe_loop.sv rtl/fe/nrc_fe_loop.sv
rtl/fe/nrc_fe_ctrl.sv rtl/fe/nrc_fe_ctrl.sv
dv/formal/hold_fe/nrc_hold_fe_formal.sv dv/formal/hold_fe/nrc_hold_fe_formal.sv
