-f rtl/top/nrc_apb.f
dv/unit/apb/tb_apb.sv
