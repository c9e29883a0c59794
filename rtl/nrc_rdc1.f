+incdir+rtl/include
-f rtl/fe/nrc_fe_ctrl.f
-f rtl/preeq/nrc_preeq.f
-f rtl/timing/nrc_timing.f
-f rtl/detect/nrc_posteq.f
-f rtl/detect/nrc_detect.f
-f rtl/frame/nrc_framer.f
-f rtl/frame/nrc_outbuf.f
-f rtl/top/nrc_beam.f
-f rtl/top/nrc_apb.f
rtl/top/nrc_rdc_core.sv
rtl/top/nrc_rdc1.sv
