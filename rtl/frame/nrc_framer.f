+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/frame/nrc_frame_pkg.sv
rtl/frame/nrc_framer_search.sv
rtl/frame/nrc_framer_grid.sv
rtl/frame/nrc_framer_packer.sv
rtl/frame/nrc_framer.sv
