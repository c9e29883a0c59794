-f rtl/shared/nrc_shared.f
dv/unit/qmon/tb_qmon.sv
