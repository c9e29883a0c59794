[options]
mode bmc
depth 52
multiclock on

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -Irtl/include -Idv/formal/apb_harness rtl/pkg/nrc_pkg.sv rtl/lib/nrc_sync.sv rtl/lib/nrc_rst_sync.sv rtl/top/nrc_apb_bridge.sv rtl/top/nrc_apb_receiver.sv dv/formal/apb_reset/nrc_apb_reset_formal.sv --top nrc_apb_reset_formal
prep -top nrc_apb_reset_formal

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/lib/nrc_sync.sv rtl/lib/nrc_sync.sv
rtl/lib/nrc_rst_sync.sv rtl/lib/nrc_rst_sync.sv
rtl/top/nrc_apb_bridge.sv rtl/top/nrc_apb_bridge.sv
rtl/top/nrc_apb_receiver.sv rtl/top/nrc_apb_receiver.sv
dv/formal/apb_harness/nrc_apb_harness.svh dv/formal/apb_harness/nrc_apb_harness.svh
dv/formal/apb_reset/nrc_apb_reset_formal.sv dv/formal/apb_reset/nrc_apb_reset_formal.sv
