-f rtl/detect/nrc_detect.f
dv/unit/detector/tb_detector.sv
rtl/detect/nrc_posteq.sv
