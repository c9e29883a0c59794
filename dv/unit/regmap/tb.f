-f rtl/top/nrc_apb.f
dv/unit/regmap/regmap_dpi.c
dv/unit/regmap/tb_regmap.sv
