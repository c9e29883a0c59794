+incdir+rtl/include
rtl/pkg/nrc_pkg.sv
rtl/pkg/nrc_reg_pkg.sv
rtl/shared/nrc_shared_pkg.sv
rtl/fe/nrc_fe_db_pkg.sv
rtl/fe/nrc_fe_env.sv
rtl/fe/nrc_fe_loop.sv
rtl/fe/nrc_fe_ctrl.sv
rtl/preeq/nrc_preeq_pkg.sv
rtl/preeq/nrc_booth_pp.sv
rtl/preeq/nrc_csa_tree.sv
rtl/preeq/nrc_preeq_ctrl.sv
rtl/preeq/nrc_preeq.sv
rtl/timing/nrc_timing_pkg.sv
rtl/timing/nrc_phasor_pkg.sv
rtl/timing/nrc_nco.sv
rtl/timing/nrc_interp.sv
rtl/timing/nrc_timing_fd.sv
rtl/timing/nrc_timing_lock.sv
rtl/timing/nrc_timing_avg.sv
rtl/timing/nrc_timing_phasor.sv
rtl/timing/nrc_timing.sv
rtl/detect/nrc_posteq.sv
rtl/detect/nrc_detect_pkg.sv
rtl/detect/nrc_viterbi_bm.sv
rtl/detect/nrc_viterbi_acs.sv
rtl/detect/nrc_viterbi_best.sv
rtl/detect/nrc_viterbi.sv
rtl/detect/nrc_sova_memory.sv
rtl/detect/nrc_sova_output.sv
rtl/detect/nrc_sova.sv
rtl/frame/nrc_frame_pkg.sv
rtl/frame/nrc_framer_search.sv
rtl/frame/nrc_framer_grid.sv
rtl/frame/nrc_framer_packer.sv
rtl/frame/nrc_framer.sv
rtl/frame/nrc_outbuf.sv
rtl/lib/nrc_ram_1p.sv
rtl/lib/nrc_sync.sv
rtl/lib/nrc_rst_sync.sv
rtl/lib/nrc_rst_stage.sv
rtl/top/nrc_beam_fade.sv
rtl/top/nrc_beam.sv
rtl/top/nrc_apb_bridge.sv
rtl/top/nrc_apb_receiver.sv
rtl/top/nrc_regbank.sv
rtl/top/nrc_regbank_beam.sv
rtl/top/nrc_regbank_cal.sv
rtl/shared/nrc_preset_table.sv
rtl/shared/nrc_qmon_hist.sv
rtl/shared/nrc_qmon_pattern.sv
rtl/shared/nrc_qmon.sv
rtl/shared/nrc_calseq.sv
rtl/top/nrc_rdc_core.sv
rtl/top/nrc_rdc1.sv
