+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_bm.sv
rtl/detect/nrc_viterbi_acs.sv
rtl/detect/nrc_viterbi_best.sv
rtl/detect/nrc_viterbi.sv
rtl/detect/nrc_sova_memory.sv
rtl/detect/nrc_sova_output.sv
rtl/detect/nrc_sova.sv
