[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/detect/nrc_posteq.f -f rtl/detect/nrc_xtc.f -f rtl/detect/nrc_detect.f dv/formal/detect_xtc/nrc_detect_xtc_formal.sv --top nrc_detect_xtc_formal
prep -top nrc_detect_xtc_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/timing/nrc_timing_pkg.sv rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_interp.sv rtl/timing/nrc_interp.sv
rtl/detect/nrc_posteq.f rtl/detect/nrc_posteq.f
rtl/detect/nrc_posteq.sv rtl/detect/nrc_posteq.sv
rtl/detect/nrc_xtc.f rtl/detect/nrc_xtc.f
rtl/detect/nrc_xtc.sv rtl/detect/nrc_xtc.sv
rtl/detect/nrc_detect.f rtl/detect/nrc_detect.f
rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_bm.sv rtl/detect/nrc_viterbi_bm.sv
rtl/detect/nrc_viterbi_acs.sv rtl/detect/nrc_viterbi_acs.sv
rtl/detect/nrc_viterbi_best.sv rtl/detect/nrc_viterbi_best.sv
rtl/detect/nrc_viterbi.sv rtl/detect/nrc_viterbi.sv
rtl/detect/nrc_sova_memory.sv rtl/detect/nrc_sova_memory.sv
rtl/detect/nrc_sova_output.sv rtl/detect/nrc_sova_output.sv
rtl/detect/nrc_sova.sv rtl/detect/nrc_sova.sv
dv/formal/detect_xtc/nrc_detect_xtc_formal.sv dv/formal/detect_xtc/nrc_detect_xtc_formal.sv
