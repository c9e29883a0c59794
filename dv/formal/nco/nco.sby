[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -Irtl/include rtl/pkg/nrc_pkg.sv rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_nco.sv dv/formal/nco/nrc_nco_formal.sv --top nrc_nco_formal
prep -top nrc_nco_formal

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_nco.sv rtl/timing/nrc_nco.sv
dv/formal/nco/nrc_nco_formal.sv dv/formal/nco/nrc_nco_formal.sv
