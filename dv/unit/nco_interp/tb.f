-f rtl/timing/nrc_timing.f
dv/unit/nco_interp/tb_nco_interp.sv
