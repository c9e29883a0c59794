-f rtl/timing/nrc_timing.f
dv/unit/timing/tb_timing.sv
