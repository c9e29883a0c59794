rtl/pkg/nrc_pkg.sv
+incdir+rtl/include
rtl/detect/nrc_posteq.sv
