+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/pkg/nrc_reg_pkg.sv
rtl/shared/nrc_shared_pkg.sv
rtl/lib/nrc_sync.sv
rtl/lib/nrc_rst_sync.sv
rtl/top/nrc_apb_bridge.sv
rtl/top/nrc_apb_receiver.sv
rtl/top/nrc_regbank_beam.sv
rtl/shared/nrc_preset_table.sv
rtl/top/nrc_regbank_cal.sv
rtl/top/nrc_regbank.sv
