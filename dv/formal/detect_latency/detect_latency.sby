[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/detect/nrc_detect.f dv/formal/detect_harness/nrc_detect_harness_formal.sv dv/formal/detect_latency/nrc_detect_latency_formal.sv --top nrc_detect_latency_formal
prep -top nrc_detect_latency_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/detect/nrc_detect.f rtl/detect/nrc_detect.f
rtl/detect/nrc_detect_pkg.sv rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_bm.sv rtl/detect/nrc_viterbi_bm.sv
rtl/detect/nrc_viterbi_acs.sv rtl/detect/nrc_viterbi_acs.sv
rtl/detect/nrc_viterbi_best.sv rtl/detect/nrc_viterbi_best.sv
rtl/detect/nrc_viterbi.sv rtl/detect/nrc_viterbi.sv
rtl/detect/nrc_sova_memory.sv rtl/detect/nrc_sova_memory.sv
rtl/detect/nrc_sova_output.sv rtl/detect/nrc_sova_output.sv
rtl/detect/nrc_sova.sv rtl/detect/nrc_sova.sv
dv/formal/detect_harness/nrc_detect_harness_formal.sv dv/formal/detect_harness/nrc_detect_harness_formal.sv
dv/formal/detect_latency/nrc_detect_latency_formal.sv dv/formal/detect_latency/nrc_detect_latency_formal.sv
