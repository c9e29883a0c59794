-f rtl/preeq/nrc_preeq.f
dv/unit/preeq/tb_preeq_pkg.sv
dv/unit/preeq/tb_preeq.sv
