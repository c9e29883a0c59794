+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/frame/nrc_frame_pkg.sv
rtl/lib/nrc_ram_1p.sv
rtl/frame/nrc_outbuf.sv
