-f rtl/frame/nrc_outbuf.f
dv/unit/outbuf/tb_outbuf.sv
