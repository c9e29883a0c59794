+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/frame/nrc_frame_pkg.sv
rtl/frame/nrc_framer.sv
