-f rtl/detect/nrc_detect.f
dv/unit/detector/tb_detector.sv
