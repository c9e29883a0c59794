-f rtl/shared/nrc_shared.f
dv/unit/calseq/tb_calseq.sv
