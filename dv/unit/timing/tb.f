-f rtl/timing/nrc_timing.f
dv/unit/timing/tb_timing.sv
dv/unit/timing/nrc_timing_progress_checker.sv
