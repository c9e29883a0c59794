[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -Irtl/include -f rtl/frame/nrc_outbuf.f dv/formal/outbuf_progress/nrc_outbuf_progress_formal.sv --top nrc_outbuf_progress_formal
prep -top nrc_outbuf_progress_formal
async2sync

[files]
rtl/include/nrc_assert.svh rtl/include/nrc_assert.svh
rtl/pkg/nrc_pkg.sv rtl/pkg/nrc_pkg.sv
rtl/frame/nrc_outbuf.f rtl/frame/nrc_outbuf.f
rtl/frame/nrc_frame_pkg.sv rtl/frame/nrc_frame_pkg.sv
rtl/lib/nrc_ram_1p.sv rtl/lib/nrc_ram_1p.sv
rtl/frame/nrc_outbuf.sv rtl/frame/nrc_outbuf.sv
dv/formal/outbuf_progress/nrc_outbuf_progress_formal.sv dv/formal/outbuf_progress/nrc_outbuf_progress_formal.sv
