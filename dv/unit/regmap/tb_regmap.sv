module tb_regmap;
  import nrc_pkg::*;
  import nrc_reg_pkg::*;

  localparam int unsigned NUM_BEAMS = 4;

  import "DPI-C" function int nrc_header_count();
  import "DPI-C" function string nrc_header_name(input int index);
  import "DPI-C" function int unsigned nrc_header_value(input int index);
  import "DPI-C" function int nrc_header_index(input string name);

  int unsigned error_count = 0;
  bit checked[int];

  function automatic void fail(input string message);
    $error("%s", message);
    error_count++;
  endfunction

  function automatic int unsigned header(input string name);
    int index;
    index = nrc_header_index(name);
    if (index < 0) begin
      fail($sformatf("%s is not in the header", name));
      return 0;
    end
    checked[index] = 1'b1;
    return nrc_header_value(index);
  endfunction

  function automatic void expect_value(input string name, input longint unsigned value);
    int unsigned got;
    got = header(name);
    if (got != 32'(value))
      fail($sformatf("%s is %h in the header, %h in the RTL", name, got, value));
  endfunction

  function automatic longint unsigned mask_of(input int lsb, input int width);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  function automatic void expect_field(input string prefix, input int lsb, input int width);
    expect_value({prefix, "_SHIFT"}, lsb);
    expect_value({prefix, "_MASK"}, mask_of(lsb, width));
  endfunction

  function automatic void expect_bit(input string name, input int lsb);
    expect_value(name, mask_of(lsb, 1));
  endfunction

  // header against nrc_reg_pkg
  function automatic void check_constants();
    expect_value("NRC_WINDOW_SIZE", WINDOW_SIZE);
    expect_value("NRC_ID_VALUE", ID_VALUE);
    expect_value("NRC_BEAM_BASE(3)", 4 * WINDOW_SIZE);

    expect_value("NRC_ID_ADDR", ADDR_ID);
    expect_value("NRC_BUILD_ADDR", ADDR_BUILD);
    expect_value("NRC_CTRL_ADDR", ADDR_CTRL);
    expect_value("NRC_IRQ_STATUS_ADDR", ADDR_IRQ_STATUS);
    expect_value("NRC_FE_CTRL_ADDR", ADDR_FE_CTRL);
    expect_value("NRC_FE_GAIN_ADDR", ADDR_FE_GAIN);
    expect_value("NRC_FE_DROPOUT_ADDR", ADDR_FE_DROPOUT);
    expect_value("NRC_FE_OFFTRACK_ADDR", ADDR_FE_OFFTRACK);
    expect_value("NRC_FE_DEFECT_ADDR", ADDR_FE_DEFECT);
    expect_value("NRC_FE_QUIET_ADDR", ADDR_FE_QUIET);
    expect_value("NRC_TIM_CTRL_ADDR", ADDR_TIM_CTRL);
    expect_value("NRC_TIM_GAIN_ADDR", ADDR_TIM_GAIN);
    expect_value("NRC_TIM_LOCK_ADDR", ADDR_TIM_LOCK);
    expect_value("NRC_TIM_TRACK_ADDR", ADDR_TIM_TRACK);
    expect_value("NRC_PEQ_CFG_ADDR", ADDR_PEQ_CFG);
    expect_value("NRC_TIM_SETTLE_ADDR", ADDR_TIM_SETTLE);
    expect_value("NRC_TARGET_ADDR", ADDR_TARGET);
    expect_value("NRC_LMS_ADDR", ADDR_LMS);
    expect_value("NRC_SOVA_ADDR", ADDR_SOVA);
    expect_value("NRC_HF_CTRL_ADDR", ADDR_HF_CTRL);
    expect_value("NRC_HF_STATUS_ADDR", ADDR_HF_STATUS);
    expect_value("NRC_HF_FREQ_ADDR", ADDR_HF_FREQ);
    expect_value("NRC_HF_SHARED_ADDR", ADDR_HF_SHARED);
    expect_value("NRC_POSTEQ_INIT_ADDR(10)", ADDR_POSTEQ_INIT + 40);
    expect_value("NRC_POSTEQ_INIT_COUNT", POSTEQ_INIT_REGS);
    expect_value("NRC_SYNC_PATTERN_ADDR", ADDR_SYNC_PATTERN);
    expect_value("NRC_SYNC_MASK_ADDR", ADDR_SYNC_MASK);
    expect_value("NRC_FRAME_CTRL_ADDR", ADDR_FRAME_CTRL);
    expect_value("NRC_FRAME_LEN_ADDR", ADDR_FRAME_LEN);

    expect_value("NRC_CAL_CTRL_ADDR", ADDR_CAL_CTRL);
    expect_value("NRC_CAL_STATUS_ADDR", ADDR_CAL_STATUS);
    expect_value("NRC_CAL_TMO_GAIN_ADDR", ADDR_CAL_TMO_GAIN);
    expect_value("NRC_CAL_TMO_TIMING_ADDR", ADDR_CAL_TMO_TIMING);
    expect_value("NRC_CAL_TMO_LMS_ADDR", ADDR_CAL_TMO_LMS);
    expect_value("NRC_CAL_SETTLE_ADDR", ADDR_CAL_SETTLE);
    expect_value("NRC_CAL_SWEEP_ADDR", ADDR_CAL_SWEEP);
    expect_value("NRC_CAL_RESULT_ADDR(7)", ADDR_CAL_RESULT + 28);
    expect_value("NRC_QM_CTRL_ADDR", ADDR_QM_CTRL);
    expect_value("NRC_QM_STATUS_ADDR", ADDR_QM_STATUS);
    expect_value("NRC_QM_JITTER_ADDR", ADDR_QM_JITTER);
    expect_value("NRC_QM_HIST_SEL_ADDR", ADDR_QM_HIST_SEL);
    expect_value("NRC_QM_HIST_DATA_ADDR", ADDR_QM_HIST_DATA);
    expect_value("NRC_QM_BIT_ERRORS_ADDR", ADDR_QM_BIT_ERRORS);
    expect_value("NRC_QM_ERROR_EVENTS_ADDR", ADDR_QM_ERROR_EVENTS);
    expect_value("NRC_QM_BITS_ADDR", ADDR_QM_BITS);
    expect_value("NRC_PRESET_COEF_ADDR(7,32)", ADDR_PRESET_BASE + 7 * PRESET_STRIDE + 128);
    expect_value("NRC_PRESET_CUTOFF_ADDR(2)",
                 ADDR_PRESET_BASE + 2 * PRESET_STRIDE + PRESET_CUTOFF_OFFSET);
    expect_value("NRC_PRESET_COUNT", PRESETS);

    expect_bit("NRC_CAL_CTRL_START_MASK", CAL_CTRL_START_LSB);
    expect_bit("NRC_CAL_CTRL_ABORT_MASK", CAL_CTRL_ABORT_LSB);
    expect_bit("NRC_CAL_CTRL_ACQUIRE_MASK", CAL_CTRL_ACQUIRE_LSB);
    expect_bit("NRC_CAL_CTRL_SWEEP_MASK", CAL_CTRL_SWEEP_LSB);
    expect_field("NRC_CAL_CTRL_BEAM_MASK", CAL_CTRL_BEAM_MASK_LSB, CAL_CTRL_BEAM_MASK_W);
    expect_value("NRC_CAL_CTRL_RESET", CAL_CTRL_RESET);
    expect_bit("NRC_CAL_STATUS_BUSY_MASK", CAL_STATUS_BUSY_LSB);
    expect_bit("NRC_CAL_STATUS_DONE_MASK", CAL_STATUS_DONE_LSB);
    expect_bit("NRC_CAL_STATUS_FAIL_MASK", CAL_STATUS_FAIL_LSB);
    expect_field("NRC_CAL_STATUS_STEP", CAL_STATUS_STEP_LSB, CAL_STATUS_STEP_W);
    expect_field("NRC_CAL_STATUS_FAILED", CAL_STATUS_FAILED_LSB, CAL_STATUS_FAILED_W);
    expect_field("NRC_CAL_TMO_LOW", CAL_TMO_LOW_LSB, CAL_TMO_W);
    expect_field("NRC_CAL_TMO_HIGH", CAL_TMO_HIGH_LSB, CAL_TMO_W);
    expect_value("NRC_CAL_TMO_GAIN_RESET", CAL_TMO_GAIN_RESET);
    expect_value("NRC_CAL_TMO_TIMING_RESET", CAL_TMO_TIMING_RESET);
    expect_value("NRC_CAL_TMO_LMS_RESET", CAL_TMO_LMS_RESET);
    expect_value("NRC_CAL_SETTLE_RESET", CAL_SETTLE_RESET);
    expect_field("NRC_CAL_SWEEP_PRESET_MASK", CAL_SWEEP_PRESET_MASK_LSB, CAL_SWEEP_PRESET_MASK_W);
    expect_field("NRC_CAL_SWEEP_CUTOFF_MASK", CAL_SWEEP_CUTOFF_MASK_LSB, CAL_SWEEP_CUTOFF_MASK_W);
    expect_field("NRC_CAL_SWEEP_RETRIES", CAL_SWEEP_RETRIES_LSB, CAL_SWEEP_RETRIES_W);
    expect_value("NRC_CAL_SWEEP_RESET", CAL_SWEEP_RESET);
    expect_field("NRC_CAL_RESULT_PRESET", CAL_RESULT_PRESET_LSB, CAL_RESULT_PRESET_W);
    expect_bit("NRC_CAL_RESULT_VALID_MASK", CAL_RESULT_VALID_LSB);
    expect_field("NRC_CAL_RESULT_FAILED_STEP", CAL_RESULT_FAILED_STEP_LSB,
                 CAL_RESULT_FAILED_STEP_W);
    expect_field("NRC_CAL_RESULT_CUTOFF", CAL_RESULT_CUTOFF_LSB, CAL_RESULT_CUTOFF_W);
    expect_field("NRC_CAL_RESULT_JITTER", CAL_RESULT_JITTER_LSB, CAL_RESULT_JITTER_W);
    expect_bit("NRC_QM_CTRL_START_MASK", QM_CTRL_START_LSB);
    expect_field("NRC_QM_CTRL_SELECT", QM_CTRL_SELECT_LSB, QM_CTRL_SELECT_W);
    expect_field("NRC_QM_CTRL_SHIFT", QM_CTRL_SHIFT_LSB, QM_CTRL_SHIFT_W);
    expect_bit("NRC_QM_CTRL_PATTERN_EN_MASK", QM_CTRL_PATTERN_EN_LSB);
    expect_value("NRC_QM_CTRL_RESET", QM_CTRL_RESET);
    expect_bit("NRC_QM_STATUS_DONE_MASK", QM_STATUS_DONE_LSB);
    expect_bit("NRC_QM_STATUS_INVALID_MASK", QM_STATUS_INVALID_LSB);
    expect_bit("NRC_QM_STATUS_BUSY_MASK", QM_STATUS_BUSY_LSB);
    expect_field("NRC_QM_HIST_SEL_BIN", QM_HIST_SEL_BIN_LSB, QM_HIST_SEL_W);
    expect_value("NRC_QM_HIST_SEL_RESET", QM_HIST_SEL_RESET);
    expect_value("NRC_PRESET_COEF_RESET(0)", PRESET_COEF0_RESET);
    expect_value("NRC_PRESET_COEF_RESET(5)", 0);
    expect_value("NRC_PRESET_CUTOFF_RESET", PRESET_CUTOFF_RESET);

    expect_value("NRC_BEAM_STATUS", BEAM_STATUS);
    expect_value("NRC_BEAM_EVENT", BEAM_EVENT);
    expect_value("NRC_BEAM_EVENT_EN", BEAM_EVENT_EN);
    expect_value("NRC_BEAM_CODES", BEAM_CODES);
    expect_value("NRC_BEAM_FE_INIT", BEAM_FE_INIT);
    expect_value("NRC_BEAM_PEQ_SWAP", BEAM_PEQ_SWAP);
    expect_value("NRC_BEAM_FREQ", BEAM_FREQ);
    expect_value("NRC_BEAM_FREQ_AVG", BEAM_FREQ_AVG);
    expect_value("NRC_BEAM_CNT_SYNC_FOUND", BEAM_CNT_SYNC_FOUND);
    expect_value("NRC_BEAM_CNT_SYNC_MISSED", BEAM_CNT_SYNC_MISSED);
    expect_value("NRC_BEAM_CNT_SLIPS", BEAM_CNT_SLIPS);
    expect_value("NRC_BEAM_CNT_DROPPED_BITS", BEAM_CNT_DROPPED_BITS);
    expect_value("NRC_BEAM_CNT_LOST_BEATS", BEAM_CNT_LOST_BEATS);
    expect_value("NRC_BEAM_CNT_DEFECTS", BEAM_CNT_DEFECTS);
    expect_value("NRC_BEAM_CNT_CLEAR", BEAM_CNT_CLEAR);
    expect_value("NRC_BEAM_OUTBUF_LEVEL", BEAM_OUTBUF_LEVEL);
    expect_value("NRC_BEAM_PEQ_SHADOW(32)", BEAM_PEQ_SHADOW + 128);
    expect_value("NRC_BEAM_PEQ_ACTIVE(32)", BEAM_PEQ_ACTIVE + 128);
    expect_value("NRC_BEAM_POSTEQ_COEF(10)", BEAM_POSTEQ_COEF + 40);
    expect_value("NRC_PEQ_TAPS", PEQ_TAPS);
    expect_value("NRC_POSTEQ_TAPS", POSTEQ_TAPS);
    expect_value("NRC_BEAM_XTC_CTRL", BEAM_XTC_CTRL);
    expect_value("NRC_BEAM_XTC_SKEW", BEAM_XTC_SKEW);
    expect_value("NRC_BEAM_XTC_STATUS", BEAM_XTC_STATUS);
    expect_value("NRC_BEAM_XTC_TAP(1,4)", BEAM_XTC_TAP + XTC_TAP_NEIGHBOUR_STRIDE + 16);
    expect_value("NRC_XTC_TAPS", XTC_TAPS);
    expect_value("NRC_XTC_DETECT_LATENCY", XTC_DETECT_LATENCY);

    expect_field("NRC_BUILD_BEAMS", BUILD_BEAMS_LSB, BUILD_BEAMS_W);
    expect_field("NRC_BUILD_DETECT_LATENCY", BUILD_DETECT_LATENCY_LSB, BUILD_DETECT_LATENCY_W);
    expect_field("NRC_BUILD_FRAMER_DELAY", BUILD_FRAMER_DELAY_LSB, BUILD_FRAMER_DELAY_W);
    expect_field("NRC_CTRL_MODE", CTRL_MODE_LSB, CTRL_MODE_W);
    expect_field("NRC_CTRL_BEAM_EN", CTRL_BEAM_EN_LSB, CTRL_BEAM_EN_W);
    expect_value("NRC_CTRL_RESET", CTRL_RESET);
    expect_field("NRC_IRQ_STATUS_BEAM", IRQ_STATUS_BEAM_LSB, IRQ_STATUS_BEAM_W);

    expect_field("NRC_FE_CTRL_GAIN_EN", FE_CTRL_GAIN_EN_LSB, FE_CTRL_GAIN_EN_W);
    expect_field("NRC_FE_CTRL_OFFSET_EN", FE_CTRL_OFFSET_EN_LSB, FE_CTRL_OFFSET_EN_W);
    expect_field("NRC_FE_CTRL_LOOP_DECIM", FE_CTRL_LOOP_DECIM_LSB, FE_CTRL_LOOP_DECIM_W);
    expect_field("NRC_FE_CTRL_ATTACK_SHIFT", FE_CTRL_ATTACK_SHIFT_LSB, FE_CTRL_ATTACK_SHIFT_W);
    expect_field("NRC_FE_CTRL_DECAY_SHIFT", FE_CTRL_DECAY_SHIFT_LSB, FE_CTRL_DECAY_SHIFT_W);
    expect_field("NRC_FE_CTRL_AGC_TARGET", FE_CTRL_AGC_TARGET_LSB, FE_CTRL_AGC_TARGET_W);
    expect_field("NRC_FE_CTRL_LOCK_WINDOW", FE_CTRL_LOCK_WINDOW_LSB, FE_CTRL_LOCK_WINDOW_W);
    expect_value("NRC_FE_CTRL_RESET", FE_CTRL_RESET);

    expect_field("NRC_FE_GAIN_GAIN_ACQ_SHIFT", FE_GAIN_GAIN_ACQ_SHIFT_LSB,
                 FE_GAIN_GAIN_ACQ_SHIFT_W);
    expect_field("NRC_FE_GAIN_GAIN_TRK_SHIFT", FE_GAIN_GAIN_TRK_SHIFT_LSB,
                 FE_GAIN_GAIN_TRK_SHIFT_W);
    expect_field("NRC_FE_GAIN_OFFSET_ACQ_SHIFT", FE_GAIN_OFFSET_ACQ_SHIFT_LSB,
                 FE_GAIN_OFFSET_ACQ_SHIFT_W);
    expect_field("NRC_FE_GAIN_OFFSET_TRK_SHIFT", FE_GAIN_OFFSET_TRK_SHIFT_LSB,
                 FE_GAIN_OFFSET_TRK_SHIFT_W);
    expect_value("NRC_FE_GAIN_RESET", FE_GAIN_RESET);

    expect_field("NRC_FE_DROPOUT_THR", FE_DROPOUT_THR_LSB, FE_DROPOUT_THR_W);
    expect_field("NRC_FE_DROPOUT_HYST", FE_DROPOUT_HYST_LSB, FE_DROPOUT_HYST_W);
    expect_field("NRC_FE_DROPOUT_WIN_SHIFT", FE_DROPOUT_WIN_SHIFT_LSB, FE_DROPOUT_WIN_SHIFT_W);
    expect_value("NRC_FE_DROPOUT_RESET", FE_DROPOUT_RESET);

    expect_field("NRC_FE_OFFTRACK_THR", FE_OFFTRACK_THR_LSB, FE_OFFTRACK_THR_W);
    expect_field("NRC_FE_OFFTRACK_HYST", FE_OFFTRACK_HYST_LSB, FE_OFFTRACK_HYST_W);
    expect_field("NRC_FE_OFFTRACK_CENTRE_WIN", FE_OFFTRACK_CENTRE_WIN_LSB,
                 FE_OFFTRACK_CENTRE_WIN_W);
    expect_field("NRC_FE_OFFTRACK_DRIFT_WIN", FE_OFFTRACK_DRIFT_WIN_LSB, FE_OFFTRACK_DRIFT_WIN_W);
    expect_value("NRC_FE_OFFTRACK_RESET", FE_OFFTRACK_RESET);

    expect_field("NRC_FE_DEFECT_MASK", FE_DEFECT_MASK_LSB, FE_DEFECT_MASK_W);
    expect_field("NRC_FE_DEFECT_SNAP_SHIFT", FE_DEFECT_SNAP_SHIFT_LSB, FE_DEFECT_SNAP_SHIFT_W);
    expect_field("NRC_FE_DEFECT_SLOW_AVG_SHIFT", FE_DEFECT_SLOW_AVG_SHIFT_LSB,
                 FE_DEFECT_SLOW_AVG_SHIFT_W);
    expect_field("NRC_FE_DEFECT_DRIFT_HOLD_LIMIT", FE_DEFECT_DRIFT_HOLD_LIMIT_LSB,
                 FE_DEFECT_DRIFT_HOLD_LIMIT_W);
    expect_value("NRC_FE_DEFECT_RESET", FE_DEFECT_RESET);

    expect_field("NRC_FE_QUIET_SET", FE_QUIET_SET_LSB, FE_QUIET_SET_W);
    expect_field("NRC_FE_QUIET_CLEAR", FE_QUIET_CLEAR_LSB, FE_QUIET_CLEAR_W);
    expect_value("NRC_FE_QUIET_RESET", FE_QUIET_RESET);

    expect_field("NRC_TIM_CTRL_TIMING_EN", TIM_CTRL_TIMING_EN_LSB, TIM_CTRL_TIMING_EN_W);
    expect_field("NRC_TIM_CTRL_FD_EN", TIM_CTRL_FD_EN_LSB, TIM_CTRL_FD_EN_W);
    expect_field("NRC_TIM_CTRL_EXP_PHASE", TIM_CTRL_EXP_PHASE_LSB, TIM_CTRL_EXP_PHASE_W);
    expect_field("NRC_TIM_CTRL_PD_AMP_THR", TIM_CTRL_PD_AMP_THR_LSB, TIM_CTRL_PD_AMP_THR_W);
    expect_value("NRC_TIM_CTRL_RESET", TIM_CTRL_RESET);

    expect_field("NRC_TIM_GAIN_KP_ACQ_SHIFT", TIM_GAIN_KP_ACQ_SHIFT_LSB, TIM_GAIN_KP_ACQ_SHIFT_W);
    expect_field("NRC_TIM_GAIN_KP_TRK_SHIFT", TIM_GAIN_KP_TRK_SHIFT_LSB, TIM_GAIN_KP_TRK_SHIFT_W);
    expect_field("NRC_TIM_GAIN_KI_ACQ_SHIFT", TIM_GAIN_KI_ACQ_SHIFT_LSB, TIM_GAIN_KI_ACQ_SHIFT_W);
    expect_field("NRC_TIM_GAIN_KI_TRK_SHIFT", TIM_GAIN_KI_TRK_SHIFT_LSB, TIM_GAIN_KI_TRK_SHIFT_W);
    expect_value("NRC_TIM_GAIN_RESET", TIM_GAIN_RESET);

    expect_field("NRC_TIM_LOCK_FD_WIN_SHIFT", TIM_LOCK_FD_WIN_SHIFT_LSB, TIM_LOCK_FD_WIN_SHIFT_W);
    expect_field("NRC_TIM_LOCK_FD_LOCK_THR", TIM_LOCK_FD_LOCK_THR_LSB, TIM_LOCK_FD_LOCK_THR_W);
    expect_field("NRC_TIM_LOCK_PH_LOCK_THR", TIM_LOCK_PH_LOCK_THR_LSB, TIM_LOCK_PH_LOCK_THR_W);
    expect_field("NRC_TIM_LOCK_FAVG_SHIFT", TIM_LOCK_FAVG_SHIFT_LSB, TIM_LOCK_FAVG_SHIFT_W);
    expect_value("NRC_TIM_LOCK_RESET", TIM_LOCK_RESET);

    expect_field("NRC_TIM_TRACK_PH_EXIT_THR", TIM_TRACK_PH_EXIT_THR_LSB, TIM_TRACK_PH_EXIT_THR_W);
    expect_field("NRC_TIM_TRACK_PH_EXIT_SHIFT", TIM_TRACK_PH_EXIT_SHIFT_LSB,
                 TIM_TRACK_PH_EXIT_SHIFT_W);
    expect_field("NRC_TIM_TRACK_FD_GRID_THR", TIM_TRACK_FD_GRID_THR_LSB, TIM_TRACK_FD_GRID_THR_W);
    expect_field("NRC_TIM_TRACK_REACQ_LEVEL", TIM_TRACK_REACQ_LEVEL_LSB, TIM_TRACK_REACQ_LEVEL_W);
    expect_field("NRC_TIM_TRACK_REACQ_CONFIRM", TIM_TRACK_REACQ_CONFIRM_LSB, 1);
    expect_value("NRC_TIM_TRACK_RESET", TIM_TRACK_RESET);

    expect_field("NRC_TIM_SETTLE_EN", TIM_SETTLE_EN_LSB, 1);
    expect_field("NRC_TIM_SETTLE_SHIFT", TIM_SETTLE_SHIFT_LSB, TIM_SETTLE_SHIFT_W);
    expect_field("NRC_TIM_SETTLE_THR", TIM_SETTLE_THR_LSB, TIM_SETTLE_THR_W);
    expect_value("NRC_TIM_SETTLE_RESET", TIM_SETTLE_RESET);

    expect_field("NRC_HF_CTRL_AID_EN", HF_CTRL_AID_EN_LSB, 1);
    expect_field("NRC_HF_CTRL_STEP_SHIFT", HF_CTRL_STEP_SHIFT_LSB, HF_CTRL_STEP_SHIFT_W);
    expect_field("NRC_HF_CTRL_CONFIRM_FRAMES", HF_CTRL_CONFIRM_FRAMES_LSB,
                 HF_CTRL_CONFIRM_FRAMES_W);
    expect_field("NRC_HF_CTRL_WINDOW", HF_CTRL_WINDOW_LSB, HF_CTRL_WINDOW_W);
    expect_field("NRC_HF_CTRL_AIDED_LIMIT", HF_CTRL_AIDED_LIMIT_LSB, HF_CTRL_AIDED_LIMIT_W);
    expect_value("NRC_HF_CTRL_RESET", HF_CTRL_RESET);
    expect_field("NRC_HF_STATUS_VALID", HF_STATUS_VALID_LSB, 1);
    expect_field("NRC_HF_STATUS_CONFIRMED", HF_STATUS_CONFIRMED_LSB, 1);
    expect_field("NRC_HF_STATUS_CONFIRMED_SET", HF_STATUS_CONFIRMED_SET_LSB, HF_STATUS_SET_W);
    expect_field("NRC_HF_STATUS_SHARED_SET", HF_STATUS_SHARED_SET_LSB, HF_STATUS_SET_W);
    expect_field("NRC_HF_STATUS_ALONE_SET", HF_STATUS_ALONE_SET_LSB, HF_STATUS_SET_W);

    expect_field("NRC_PEQ_CFG_AFE_LATENCY", PEQ_CFG_AFE_LATENCY_LSB, PEQ_CFG_AFE_LATENCY_W);
    expect_field("NRC_PEQ_CFG_SETTLE_SPAN", PEQ_CFG_SETTLE_SPAN_LSB, PEQ_CFG_SETTLE_SPAN_W);
    expect_value("NRC_PEQ_CFG_RESET", PEQ_CFG_RESET);

    expect_field("NRC_TARGET_TAP_A", TARGET_TAP_A_LSB, TARGET_TAP_A_W);
    expect_field("NRC_TARGET_TAP_B", TARGET_TAP_B_LSB, TARGET_TAP_B_W);
    expect_field("NRC_TARGET_TAP_C", TARGET_TAP_C_LSB, TARGET_TAP_C_W);
    expect_field("NRC_TARGET_FIVE_TAP", TARGET_FIVE_TAP_LSB, TARGET_FIVE_TAP_W);
    expect_field("NRC_TARGET_MIN_RUN3", TARGET_MIN_RUN3_LSB, TARGET_MIN_RUN3_W);
    expect_value("NRC_TARGET_RESET", TARGET_RESET);

    expect_field("NRC_LMS_EN", LMS_EN_LSB, LMS_EN_W);
    expect_field("NRC_LMS_MU_SHIFT", LMS_MU_SHIFT_LSB, LMS_MU_SHIFT_W);
    expect_field("NRC_LMS_LEAK_SHIFT", LMS_LEAK_SHIFT_LSB, LMS_LEAK_SHIFT_W);
    expect_value("NRC_LMS_RESET", LMS_RESET);

    expect_field("NRC_SOVA_LLR_SCALE", SOVA_LLR_SCALE_LSB, SOVA_LLR_SCALE_W);
    expect_field("NRC_SOVA_GUARD_PRE", SOVA_GUARD_PRE_LSB, SOVA_GUARD_PRE_W);
    expect_field("NRC_SOVA_GUARD_POST", SOVA_GUARD_POST_LSB, SOVA_GUARD_POST_W);
    expect_field("NRC_SOVA_FADE_RISE", SOVA_FADE_RISE_LSB, SOVA_FADE_RISE_W);
    expect_field("NRC_SOVA_FADE_LEVEL", SOVA_FADE_LEVEL_LSB, SOVA_FADE_LEVEL_W);
    expect_value("NRC_SOVA_RESET", SOVA_RESET);

    expect_field("NRC_POSTEQ_INIT_COEF", POSTEQ_INIT_COEF_LSB, POSTEQ_INIT_COEF_W);
    expect_value("NRC_POSTEQ_INIT_CENTRE", POSTEQ_INIT_CENTRE);
    expect_value("NRC_POSTEQ_INIT_RESET(5)", POSTEQ_INIT_CENTRE_RESET);
    expect_value("NRC_POSTEQ_INIT_RESET(4)", POSTEQ_INIT_RESET);
    expect_value("NRC_SYNC_PATTERN_RESET", SYNC_PATTERN_RESET);
    expect_value("NRC_SYNC_MASK_RESET", SYNC_MASK_RESET);

    expect_field("NRC_FRAME_CTRL_ENABLE", FRAME_CTRL_ENABLE_LSB, FRAME_CTRL_ENABLE_W);
    expect_field("NRC_FRAME_CTRL_SYNC_LEN", FRAME_CTRL_SYNC_LEN_LSB, FRAME_CTRL_SYNC_LEN_W);
    expect_field("NRC_FRAME_CTRL_ERR_TOL", FRAME_CTRL_ERR_TOL_LSB, FRAME_CTRL_ERR_TOL_W);
    expect_field("NRC_FRAME_CTRL_WINDOW", FRAME_CTRL_WINDOW_LSB, FRAME_CTRL_WINDOW_W);
    expect_field("NRC_FRAME_CTRL_LOSS_LIMIT", FRAME_CTRL_LOSS_LIMIT_LSB, FRAME_CTRL_LOSS_LIMIT_W);
    expect_value("NRC_FRAME_CTRL_RESET", FRAME_CTRL_RESET);
    expect_field("NRC_FRAME_LEN_FRAME_BEATS", FRAME_LEN_FRAME_BEATS_LSB, FRAME_LEN_FRAME_BEATS_W);
    expect_value("NRC_FRAME_LEN_RESET", FRAME_LEN_RESET);

    expect_bit("NRC_STATUS_GAIN_LOCK_MASK", STATUS_GAIN_LOCK_LSB);
    expect_bit("NRC_STATUS_OFFSET_LOCK_MASK", STATUS_OFFSET_LOCK_LSB);
    expect_bit("NRC_STATUS_FREQ_LOCK_MASK", STATUS_FREQ_LOCK_LSB);
    expect_bit("NRC_STATUS_PHASE_LOCK_MASK", STATUS_PHASE_LOCK_LSB);
    expect_field("NRC_STATUS_SYNC_STATE", STATUS_SYNC_STATE_LSB, STATUS_SYNC_STATE_W);
    expect_bit("NRC_STATUS_DEFECT_MASK", STATUS_DEFECT_LSB);
    expect_bit("NRC_STATUS_DROPOUT_MASK", STATUS_DROPOUT_LSB);
    expect_bit("NRC_STATUS_OFFTRACK_MASK", STATUS_OFFTRACK_LSB);
    expect_bit("NRC_STATUS_COASTING_MASK", STATUS_COASTING_LSB);
    expect_bit("NRC_STATUS_MODE_MASK", STATUS_MODE_LSB);
    expect_bit("NRC_STATUS_BANK_MASK", STATUS_BANK_LSB);
    expect_bit("NRC_STATUS_SWAP_PENDING_MASK", STATUS_SWAP_PENDING_LSB);

    expect_bit("NRC_EVENT_OVERFLOW_MASK", EVENT_OVERFLOW);
    expect_bit("NRC_EVENT_SYNC_LOST_MASK", EVENT_SYNC_LOST);
    expect_bit("NRC_EVENT_REALIGN_MASK", EVENT_REALIGN);
    expect_bit("NRC_EVENT_SLIP_MASK", EVENT_SLIP);
    expect_bit("NRC_EVENT_DEFECT_START_MASK", EVENT_DEFECT_START);
    expect_bit("NRC_EVENT_DRIFT_DISABLE_MASK", EVENT_DRIFT_DISABLE);
    expect_value("NRC_EVENT_ALL_MASK", EVENT_MASK);
    expect_value("NRC_EVENT_EN_RESET", EVENT_EN_RESET);

    expect_field("NRC_CODES_GAIN", CODES_GAIN_LSB, CODES_GAIN_W);
    expect_field("NRC_CODES_OFFSET", CODES_OFFSET_LSB, CODES_OFFSET_W);
    expect_field("NRC_CODES_CUTOFF", CODES_CUTOFF_LSB, CODES_CUTOFF_W);
    expect_field("NRC_FE_INIT_GAIN", FE_INIT_GAIN_LSB, FE_INIT_GAIN_W);
    expect_field("NRC_FE_INIT_OFFSET", FE_INIT_OFFSET_LSB, FE_INIT_OFFSET_W);
    expect_value("NRC_FE_INIT_RESET", FE_INIT_RESET);
    expect_bit("NRC_PEQ_SWAP_SWAP_MASK", PEQ_SWAP_SWAP_LSB);
    expect_field("NRC_PEQ_SWAP_CUTOFF", PEQ_SWAP_CUTOFF_LSB, PEQ_SWAP_CUTOFF_W);
    expect_value("NRC_PEQ_SWAP_RESET", PEQ_SWAP_RESET);

    expect_value("NRC_FREQ_MASK", mask_of(FREQ_FIELD_LSB, FREQ_FIELD_W));
    expect_value("NRC_OUTBUF_LEVEL_MASK", mask_of(OUTBUF_LEVEL_LSB, OUTBUF_LEVEL_W));
    expect_value("NRC_PEQ_COEF_MASK", mask_of(PEQ_COEF_FIELD_LSB, PEQ_COEF_FIELD_W));
    expect_value("NRC_PEQ_COEF_UNITY", 1 << PEQ_COEF_FRAC);
    expect_value("NRC_POSTEQ_COEF_MASK", mask_of(POSTEQ_COEF_FIELD_LSB, POSTEQ_COEF_FIELD_W));

    expect_bit("NRC_XTC_CTRL_SUBTRACT_MASK", XTC_CTRL_SUBTRACT_LSB);
    expect_bit("NRC_XTC_CTRL_ADAPT_MASK", XTC_CTRL_ADAPT_LSB);
    expect_field("NRC_XTC_CTRL_MU_SHIFT", XTC_CTRL_MU_SHIFT_LSB, XTC_CTRL_MU_SHIFT_W);
    expect_field("NRC_XTC_CTRL_LEAK_SHIFT", XTC_CTRL_LEAK_SHIFT_LSB, XTC_CTRL_LEAK_SHIFT_W);
    expect_value("NRC_XTC_CTRL_RESET", XTC_CTRL_RESET);
    expect_field("NRC_XTC_SKEW_LOWER", XTC_SKEW_LOWER_LSB, XTC_SKEW_FIELD_W);
    expect_field("NRC_XTC_SKEW_UPPER", XTC_SKEW_UPPER_LSB, XTC_SKEW_FIELD_W);
    expect_value("NRC_XTC_SKEW_RESET", XTC_SKEW_RESET);
    expect_bit("NRC_XTC_STATUS_PRESENT_LOWER_MASK", XTC_STATUS_PRESENT_LSB);
    expect_bit("NRC_XTC_STATUS_PRESENT_UPPER_MASK", XTC_STATUS_PRESENT_LSB + 1);
    expect_bit("NRC_XTC_STATUS_CLEAR_LOWER_MASK", XTC_STATUS_CLEAR_LSB);
    expect_bit("NRC_XTC_STATUS_CLEAR_UPPER_MASK", XTC_STATUS_CLEAR_LSB + 1);
    expect_value("NRC_XTC_TAP_MASK", mask_of(XTC_TAP_FIELD_LSB, XTC_TAP_FIELD_W));
    expect_value("NRC_XTC_TAP_UNITY", 1 << XTC_COEF_FRAC);

    expect_bit("NRC_CNT_CLEAR_SYNC_FOUND_MASK", CNT_SYNC_FOUND);
    expect_bit("NRC_CNT_CLEAR_SYNC_MISSED_MASK", CNT_SYNC_MISSED);
    expect_bit("NRC_CNT_CLEAR_SLIPS_MASK", CNT_SLIPS);
    expect_bit("NRC_CNT_CLEAR_DROPPED_BITS_MASK", CNT_DROPPED_BITS);
    expect_bit("NRC_CNT_CLEAR_LOST_BEATS_MASK", CNT_LOST_BEATS);
    expect_bit("NRC_CNT_CLEAR_DEFECTS_MASK", CNT_DEFECTS);
    expect_value("NRC_CNT_CLEAR_ALL_MASK", mask_of(CNT_CLEAR_LSB, CNT_CLEAR_W));
  endfunction

  // register bank, driven at its access port
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  logic                                                              access;
  logic                                                              write;
  logic                             [         15:0]                  addr;
  logic                             [         31:0]                  wdata;
  logic                             [          3:0]                  strb;
  logic                                                              done;
  logic                             [         31:0]                  rdata;
  logic                                                              error;
  osr_mode_e                                                         mode;
  logic                             [NUM_BEAMS-1:0]                  beam_enable;
  fe_cfg_t                                                           fe_cfg;
  peq_cfg_t                                                          peq_cfg;
  timing_cfg_t                                                       timing_cfg;
  lms_cfg_t                                                          lms_cfg;
  target_cfg_t                                                       target_cfg;
  sova_cfg_t                                                         sova_cfg;
  frame_cfg_t                                                        frame_cfg;
  fe_beam_cfg_t                     [NUM_BEAMS-1:0]                  fe_beam_cfg;
  peq_coef_write_t                  [NUM_BEAMS-1:0]                  peq_coef_write;
  peq_swap_t                        [NUM_BEAMS-1:0]                  peq_swap;
  fe_status_t                       [NUM_BEAMS-1:0]                  fe_status;
  peq_status_t                      [NUM_BEAMS-1:0]                  peq_status;
  timing_status_t                   [NUM_BEAMS-1:0]                  timing_status;
  frame_status_t                    [NUM_BEAMS-1:0]                  frame_status;
  outbuf_status_t                   [NUM_BEAMS-1:0]                  outbuf_status;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_shadow_coef;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_active_coef;
  posteq_coef_t                     [NUM_BEAMS-1:0][POSTEQ_TAPS-1:0] posteq_coef;
  xtc_cfg_t                         [NUM_BEAMS-1:0]                  xtc_cfg;
  xtc_tap_write_t                   [NUM_BEAMS-1:0]                  xtc_tap_write;
  hf_cfg_t                                                           hf_cfg;
  hf_status_t                                                        hf_status;
  logic                                                              irq;
  nrc_shared_pkg::shared_settings_t                                  shared_settings;
  nrc_shared_pkg::shared_status_t                                    shared_status;

  nrc_regbank #(
      .NUM_BEAMS(NUM_BEAMS),
      .HF_EN    (1'b1)
  ) u_regbank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .access_i         (access),
      .write_i          (write),
      .addr_i           (addr),
      .wdata_i          (wdata),
      .strb_i           (strb),
      .done_o           (done),
      .rdata_o          (rdata),
      .error_o          (error),
      .mode_o           (mode),
      .beam_enable_o    (beam_enable),
      .fe_cfg_o         (fe_cfg),
      .peq_cfg_o        (peq_cfg),
      .timing_cfg_o     (timing_cfg),
      .lms_cfg_o        (lms_cfg),
      .target_cfg_o     (target_cfg),
      .sova_cfg_o       (sova_cfg),
      .frame_cfg_o      (frame_cfg),
      .hf_cfg_o         (hf_cfg),
      .fe_beam_cfg_o    (fe_beam_cfg),
      .peq_coef_write_o (peq_coef_write),
      .peq_swap_o       (peq_swap),
      .xtc_cfg_o        (xtc_cfg),
      .xtc_tap_write_o  (xtc_tap_write),
      .xtc_set_i        (1'b0),
      .fe_status_i      (fe_status),
      .peq_status_i     (peq_status),
      .timing_status_i  (timing_status),
      .frame_status_i   (frame_status),
      .outbuf_status_i  (outbuf_status),
      .peq_shadow_coef_i(peq_shadow_coef),
      .peq_active_coef_i(peq_active_coef),
      .posteq_coef_i    (posteq_coef),
      .xtc_coef_i       ('0),
      .xtc_status_i     ('0),
      .shared_o         (shared_settings),
      .shared_i         (shared_status),
      .hf_status_i      (hf_status),
      .irq_o            (irq)
  );

  task automatic bank_access(input bit is_write, input logic [15:0] address,
                             input logic [31:0] data, output logic [31:0] result,
                             output bit is_error);
    int cycles;
    @(negedge clk_i);
    access = 1'b1;
    write  = is_write;
    addr   = address;
    wdata  = data;
    strb   = is_write ? 4'hF : 4'h0;
    @(negedge clk_i);
    access = 1'b0;
    cycles = 0;
    while (!done) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > 8) $fatal(1, "register bank gave no response to %h", address);
    end
    result   = rdata;
    is_error = error;
  endtask

  function automatic void expect_read(input string what, input logic [31:0] got, input bit is_error,
                                      input int unsigned expected);
    if (is_error) fail($sformatf("%s: PSLVERR", what));
    else if (got != expected) fail($sformatf("%s reads %h, header says %h", what, got, expected));
  endfunction

  // reset values through the bank against the header
  task automatic check_reset_values();
    logic [31:0] value;
    bit is_error;
    string pairs[][2] = '{
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_RESET"},
        '{"NRC_FE_GAIN_ADDR", "NRC_FE_GAIN_RESET"},
        '{"NRC_FE_DROPOUT_ADDR", "NRC_FE_DROPOUT_RESET"},
        '{"NRC_FE_OFFTRACK_ADDR", "NRC_FE_OFFTRACK_RESET"},
        '{"NRC_FE_DEFECT_ADDR", "NRC_FE_DEFECT_RESET"},
        '{"NRC_FE_QUIET_ADDR", "NRC_FE_QUIET_RESET"},
        '{"NRC_TIM_CTRL_ADDR", "NRC_TIM_CTRL_RESET"},
        '{"NRC_TIM_GAIN_ADDR", "NRC_TIM_GAIN_RESET"},
        '{"NRC_TIM_LOCK_ADDR", "NRC_TIM_LOCK_RESET"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_RESET"},
        '{"NRC_TIM_SETTLE_ADDR", "NRC_TIM_SETTLE_RESET"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_RESET"},
        '{"NRC_PEQ_CFG_ADDR", "NRC_PEQ_CFG_RESET"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_RESET"},
        '{"NRC_LMS_ADDR", "NRC_LMS_RESET"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_RESET"},
        '{"NRC_SYNC_PATTERN_ADDR", "NRC_SYNC_PATTERN_RESET"},
        '{"NRC_SYNC_MASK_ADDR", "NRC_SYNC_MASK_RESET"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_RESET"},
        '{"NRC_FRAME_LEN_ADDR", "NRC_FRAME_LEN_RESET"},
        '{"NRC_ID_ADDR", "NRC_ID_VALUE"},
        '{"NRC_CTRL_ADDR", "NRC_CTRL_RESET"},
        '{"NRC_CAL_CTRL_ADDR", "NRC_CAL_CTRL_RESET"},
        '{"NRC_CAL_TMO_GAIN_ADDR", "NRC_CAL_TMO_GAIN_RESET"},
        '{"NRC_CAL_TMO_TIMING_ADDR", "NRC_CAL_TMO_TIMING_RESET"},
        '{"NRC_CAL_TMO_LMS_ADDR", "NRC_CAL_TMO_LMS_RESET"},
        '{"NRC_CAL_SETTLE_ADDR", "NRC_CAL_SETTLE_RESET"},
        '{"NRC_CAL_SWEEP_ADDR", "NRC_CAL_SWEEP_RESET"},
        '{"NRC_QM_CTRL_ADDR", "NRC_QM_CTRL_RESET"},
        '{"NRC_QM_HIST_SEL_ADDR", "NRC_QM_HIST_SEL_RESET"}
    };
    foreach (pairs[i]) begin
      bank_access(1'b0, 16'(header(pairs[i][0])), '0, value, is_error);
      expect_read(pairs[i][0], value, is_error, header(pairs[i][1]));
    end
    for (int k = 0; k < POSTEQ_TAPS; k++) begin
      bank_access(1'b0, 16'(header("NRC_POSTEQ_INIT_ADDR(10)") - 4 * (10 - k)), '0, value,
                  is_error);
      expect_read($sformatf("POSTEQ_INIT[%0d]", k), value, is_error, header(
                  k == 5 ? "NRC_POSTEQ_INIT_RESET(5)" : "NRC_POSTEQ_INIT_RESET(4)"));
    end
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic [15:0] base;
      base = 16'(header("NRC_BEAM_BASE(3)") / 4 * (b + 1));
      bank_access(1'b0, base + 16'(header("NRC_BEAM_EVENT_EN")), '0, value, is_error);
      expect_read("EVENT_EN", value, is_error, header("NRC_EVENT_EN_RESET"));
      bank_access(1'b0, base + 16'(header("NRC_BEAM_FE_INIT")), '0, value, is_error);
      expect_read("FE_INIT", value, is_error, header("NRC_FE_INIT_RESET"));
      bank_access(1'b0, base + 16'(header("NRC_BEAM_PEQ_SWAP")), '0, value, is_error);
      expect_read("PEQ_SWAP", value, is_error, header("NRC_PEQ_SWAP_RESET"));
    end
    bank_access(1'b0, 16'(header("NRC_BUILD_ADDR")), '0, value, is_error);
    if ((value & header(
            "NRC_BUILD_BEAMS_MASK"
        )) >> header(
            "NRC_BUILD_BEAMS_SHIFT"
        ) != NUM_BEAMS) begin
      fail($sformatf("BUILD %h", value));
    end
  endtask

  // every global field lands in its settings struct field
  function automatic longint unsigned struct_field(input string name);
    case (name)
      "NRC_CTRL_MODE": return mode;
      "NRC_CTRL_BEAM_EN": return beam_enable;
      "NRC_FE_CTRL_GAIN_EN": return fe_cfg.gain_en;
      "NRC_FE_CTRL_OFFSET_EN": return fe_cfg.offset_en;
      "NRC_FE_CTRL_LOOP_DECIM": return fe_cfg.loop_decim;
      "NRC_FE_CTRL_ATTACK_SHIFT": return fe_cfg.attack_shift;
      "NRC_FE_CTRL_DECAY_SHIFT": return fe_cfg.decay_shift;
      "NRC_FE_CTRL_AGC_TARGET": return fe_cfg.agc_target;
      "NRC_FE_CTRL_LOCK_WINDOW": return fe_cfg.lock_window;
      "NRC_FE_GAIN_GAIN_ACQ_SHIFT": return fe_cfg.gain_acq_shift;
      "NRC_FE_GAIN_GAIN_TRK_SHIFT": return fe_cfg.gain_trk_shift;
      "NRC_FE_GAIN_OFFSET_ACQ_SHIFT": return fe_cfg.offset_acq_shift;
      "NRC_FE_GAIN_OFFSET_TRK_SHIFT": return fe_cfg.offset_trk_shift;
      "NRC_FE_DROPOUT_THR": return fe_cfg.dropout_thr;
      "NRC_FE_DROPOUT_HYST": return fe_cfg.dropout_hyst;
      "NRC_FE_DROPOUT_WIN_SHIFT": return fe_cfg.dropout_win_shift;
      "NRC_FE_OFFTRACK_THR": return fe_cfg.offtrack_thr;
      "NRC_FE_OFFTRACK_HYST": return fe_cfg.offtrack_hyst;
      "NRC_FE_OFFTRACK_CENTRE_WIN": return fe_cfg.centre_win;
      "NRC_FE_OFFTRACK_DRIFT_WIN": return fe_cfg.drift_win;
      "NRC_FE_DEFECT_MASK": return fe_cfg.defect_mask;
      "NRC_FE_DEFECT_SNAP_SHIFT": return fe_cfg.snap_shift;
      "NRC_FE_DEFECT_SLOW_AVG_SHIFT": return fe_cfg.slow_avg_shift;
      "NRC_FE_DEFECT_DRIFT_HOLD_LIMIT": return fe_cfg.drift_hold_limit;
      "NRC_FE_QUIET_SET": return fe_cfg.quiet_set;
      "NRC_FE_QUIET_CLEAR": return fe_cfg.quiet_clear;
      "NRC_CAL_CTRL_BEAM_MASK": return shared_settings.cal_ctrl.beam_mask;
      "NRC_CAL_SWEEP_PRESET_MASK": return shared_settings.cal_cfg.preset_mask;
      "NRC_CAL_SWEEP_CUTOFF_MASK": return shared_settings.cal_cfg.cutoff_mask;
      "NRC_CAL_SWEEP_RETRIES": return shared_settings.cal_cfg.retries;
      "NRC_QM_CTRL_SELECT": return shared_settings.qm_select;
      "NRC_QM_CTRL_SHIFT": return shared_settings.qm_shift;
      "NRC_QM_HIST_SEL_BIN": return shared_settings.qm_hist_bin;
      "NRC_TIM_CTRL_TIMING_EN": return timing_cfg.timing_en;
      "NRC_TIM_CTRL_FD_EN": return timing_cfg.fd_en;
      "NRC_TIM_CTRL_EXP_PHASE": return timing_cfg.exp_phase;
      "NRC_TIM_CTRL_PD_AMP_THR": return timing_cfg.pd_amp_thr;
      "NRC_TIM_GAIN_KP_ACQ_SHIFT": return timing_cfg.kp_acq_shift;
      "NRC_TIM_GAIN_KP_TRK_SHIFT": return timing_cfg.kp_trk_shift;
      "NRC_TIM_GAIN_KI_ACQ_SHIFT": return timing_cfg.ki_acq_shift;
      "NRC_TIM_GAIN_KI_TRK_SHIFT": return timing_cfg.ki_trk_shift;
      "NRC_TIM_LOCK_FD_WIN_SHIFT": return timing_cfg.fd_win_shift;
      "NRC_TIM_LOCK_FD_LOCK_THR": return timing_cfg.fd_lock_thr;
      "NRC_TIM_LOCK_PH_LOCK_THR": return timing_cfg.ph_lock_thr;
      "NRC_TIM_LOCK_FAVG_SHIFT": return timing_cfg.favg_shift;
      "NRC_TIM_TRACK_PH_EXIT_THR": return timing_cfg.ph_exit_thr;
      "NRC_TIM_TRACK_PH_EXIT_SHIFT": return timing_cfg.ph_exit_shift;
      "NRC_TIM_TRACK_FD_GRID_THR": return timing_cfg.fd_grid_thr;
      "NRC_TIM_TRACK_REACQ_LEVEL": return timing_cfg.reacq_level;
      "NRC_TIM_TRACK_REACQ_CONFIRM": return timing_cfg.reacq_confirm;
      "NRC_TIM_SETTLE_EN": return timing_cfg.settle_en;
      "NRC_TIM_SETTLE_SHIFT": return timing_cfg.settle_shift;
      "NRC_TIM_SETTLE_THR": return timing_cfg.settle_thr;
      "NRC_HF_CTRL_AID_EN": return hf_cfg.aid_en;
      "NRC_HF_CTRL_STEP_SHIFT": return hf_cfg.step_shift;
      "NRC_HF_CTRL_CONFIRM_FRAMES": return hf_cfg.confirm_frames;
      "NRC_HF_CTRL_WINDOW": return hf_cfg.window;
      "NRC_HF_CTRL_AIDED_LIMIT": return hf_cfg.aided_limit;
      "NRC_PEQ_CFG_AFE_LATENCY": return peq_cfg.afe_latency;
      "NRC_PEQ_CFG_SETTLE_SPAN": return peq_cfg.settle_span;
      "NRC_TARGET_TAP_A": return target_cfg.tap_a;
      "NRC_TARGET_TAP_B": return target_cfg.tap_b;
      "NRC_TARGET_TAP_C": return target_cfg.tap_c;
      "NRC_TARGET_FIVE_TAP": return target_cfg.five_tap;
      "NRC_TARGET_MIN_RUN3": return target_cfg.min_run3;
      "NRC_LMS_EN": return lms_cfg.lms_en;
      "NRC_LMS_MU_SHIFT": return lms_cfg.mu_shift;
      "NRC_LMS_LEAK_SHIFT": return lms_cfg.leak_shift;
      "NRC_SOVA_LLR_SCALE": return sova_cfg.llr_scale;
      "NRC_SOVA_GUARD_PRE": return sova_cfg.guard_pre;
      "NRC_SOVA_GUARD_POST": return sova_cfg.guard_post;
      "NRC_SOVA_FADE_RISE": return sova_cfg.fade_rise;
      "NRC_SOVA_FADE_LEVEL": return sova_cfg.fade_level;
      "NRC_FRAME_CTRL_ENABLE": return frame_cfg.enable;
      "NRC_FRAME_CTRL_SYNC_LEN": return frame_cfg.sync_len;
      "NRC_FRAME_CTRL_ERR_TOL": return frame_cfg.err_tol;
      "NRC_FRAME_CTRL_WINDOW": return frame_cfg.window;
      "NRC_FRAME_CTRL_LOSS_LIMIT": return frame_cfg.loss_limit;
      "NRC_FRAME_LEN_FRAME_BEATS": return frame_cfg.frame_beats;
      default: begin
        fail($sformatf("no settings field for %s", name));
        return 0;
      end
    endcase
  endfunction

  task automatic check_fields();
    logic [31:0] value;
    bit is_error;
    string fields[][2] = '{
        '{"NRC_CTRL_ADDR", "NRC_CTRL_MODE"},
        '{"NRC_CTRL_ADDR", "NRC_CTRL_BEAM_EN"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_GAIN_EN"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_OFFSET_EN"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_LOOP_DECIM"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_ATTACK_SHIFT"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_DECAY_SHIFT"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_AGC_TARGET"},
        '{"NRC_FE_CTRL_ADDR", "NRC_FE_CTRL_LOCK_WINDOW"},
        '{"NRC_FE_GAIN_ADDR", "NRC_FE_GAIN_GAIN_ACQ_SHIFT"},
        '{"NRC_FE_GAIN_ADDR", "NRC_FE_GAIN_GAIN_TRK_SHIFT"},
        '{"NRC_FE_GAIN_ADDR", "NRC_FE_GAIN_OFFSET_ACQ_SHIFT"},
        '{"NRC_FE_GAIN_ADDR", "NRC_FE_GAIN_OFFSET_TRK_SHIFT"},
        '{"NRC_FE_DROPOUT_ADDR", "NRC_FE_DROPOUT_THR"},
        '{"NRC_FE_DROPOUT_ADDR", "NRC_FE_DROPOUT_HYST"},
        '{"NRC_FE_DROPOUT_ADDR", "NRC_FE_DROPOUT_WIN_SHIFT"},
        '{"NRC_FE_OFFTRACK_ADDR", "NRC_FE_OFFTRACK_THR"},
        '{"NRC_FE_OFFTRACK_ADDR", "NRC_FE_OFFTRACK_HYST"},
        '{"NRC_FE_OFFTRACK_ADDR", "NRC_FE_OFFTRACK_CENTRE_WIN"},
        '{"NRC_FE_OFFTRACK_ADDR", "NRC_FE_OFFTRACK_DRIFT_WIN"},
        '{"NRC_FE_DEFECT_ADDR", "NRC_FE_DEFECT_MASK"},
        '{"NRC_FE_DEFECT_ADDR", "NRC_FE_DEFECT_SNAP_SHIFT"},
        '{"NRC_FE_DEFECT_ADDR", "NRC_FE_DEFECT_SLOW_AVG_SHIFT"},
        '{"NRC_FE_DEFECT_ADDR", "NRC_FE_DEFECT_DRIFT_HOLD_LIMIT"},
        '{"NRC_FE_QUIET_ADDR", "NRC_FE_QUIET_SET"},
        '{"NRC_FE_QUIET_ADDR", "NRC_FE_QUIET_CLEAR"},
        '{"NRC_TIM_CTRL_ADDR", "NRC_TIM_CTRL_TIMING_EN"},
        '{"NRC_TIM_CTRL_ADDR", "NRC_TIM_CTRL_FD_EN"},
        '{"NRC_TIM_CTRL_ADDR", "NRC_TIM_CTRL_EXP_PHASE"},
        '{"NRC_TIM_CTRL_ADDR", "NRC_TIM_CTRL_PD_AMP_THR"},
        '{"NRC_TIM_GAIN_ADDR", "NRC_TIM_GAIN_KP_ACQ_SHIFT"},
        '{"NRC_TIM_GAIN_ADDR", "NRC_TIM_GAIN_KP_TRK_SHIFT"},
        '{"NRC_TIM_GAIN_ADDR", "NRC_TIM_GAIN_KI_ACQ_SHIFT"},
        '{"NRC_TIM_GAIN_ADDR", "NRC_TIM_GAIN_KI_TRK_SHIFT"},
        '{"NRC_TIM_LOCK_ADDR", "NRC_TIM_LOCK_FD_WIN_SHIFT"},
        '{"NRC_TIM_LOCK_ADDR", "NRC_TIM_LOCK_FD_LOCK_THR"},
        '{"NRC_TIM_LOCK_ADDR", "NRC_TIM_LOCK_PH_LOCK_THR"},
        '{"NRC_TIM_LOCK_ADDR", "NRC_TIM_LOCK_FAVG_SHIFT"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_PH_EXIT_THR"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_PH_EXIT_SHIFT"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_FD_GRID_THR"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_REACQ_LEVEL"},
        '{"NRC_TIM_TRACK_ADDR", "NRC_TIM_TRACK_REACQ_CONFIRM"},
        '{"NRC_TIM_SETTLE_ADDR", "NRC_TIM_SETTLE_EN"},
        '{"NRC_TIM_SETTLE_ADDR", "NRC_TIM_SETTLE_SHIFT"},
        '{"NRC_TIM_SETTLE_ADDR", "NRC_TIM_SETTLE_THR"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_AID_EN"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_STEP_SHIFT"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_CONFIRM_FRAMES"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_WINDOW"},
        '{"NRC_HF_CTRL_ADDR", "NRC_HF_CTRL_AIDED_LIMIT"},
        '{"NRC_PEQ_CFG_ADDR", "NRC_PEQ_CFG_AFE_LATENCY"},
        '{"NRC_PEQ_CFG_ADDR", "NRC_PEQ_CFG_SETTLE_SPAN"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_TAP_A"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_TAP_B"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_TAP_C"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_FIVE_TAP"},
        '{"NRC_TARGET_ADDR", "NRC_TARGET_MIN_RUN3"},
        '{"NRC_LMS_ADDR", "NRC_LMS_EN"},
        '{"NRC_LMS_ADDR", "NRC_LMS_MU_SHIFT"},
        '{"NRC_LMS_ADDR", "NRC_LMS_LEAK_SHIFT"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_LLR_SCALE"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_GUARD_PRE"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_GUARD_POST"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_FADE_RISE"},
        '{"NRC_SOVA_ADDR", "NRC_SOVA_FADE_LEVEL"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_ENABLE"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_SYNC_LEN"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_ERR_TOL"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_WINDOW"},
        '{"NRC_FRAME_CTRL_ADDR", "NRC_FRAME_CTRL_LOSS_LIMIT"},
        '{"NRC_FRAME_LEN_ADDR", "NRC_FRAME_LEN_FRAME_BEATS"},
        '{"NRC_CAL_CTRL_ADDR", "NRC_CAL_CTRL_BEAM_MASK"},
        '{"NRC_CAL_SWEEP_ADDR", "NRC_CAL_SWEEP_PRESET_MASK"},
        '{"NRC_CAL_SWEEP_ADDR", "NRC_CAL_SWEEP_CUTOFF_MASK"},
        '{"NRC_CAL_SWEEP_ADDR", "NRC_CAL_SWEEP_RETRIES"},
        '{"NRC_QM_CTRL_ADDR", "NRC_QM_CTRL_SELECT"},
        '{"NRC_QM_CTRL_ADDR", "NRC_QM_CTRL_SHIFT"},
        '{"NRC_QM_HIST_SEL_ADDR", "NRC_QM_HIST_SEL_BIN"}
    };
    foreach (fields[i]) begin
      int unsigned mask;
      int unsigned shift;
      longint unsigned ones;
      logic [15:0] address;
      address = 16'(header(fields[i][0]));
      mask = header({fields[i][1], "_MASK"});
      shift = header({fields[i][1], "_SHIFT"});
      ones = 64'(mask >> shift);
      if (fields[i][1] == "NRC_CTRL_BEAM_EN" || fields[i][1] == "NRC_CAL_CTRL_BEAM_MASK") begin
        ones = (64'd1 << NUM_BEAMS) - 1;
      end
      bank_access(1'b1, address, mask, value, is_error);
      @(negedge clk_i);
      if (is_error || struct_field(fields[i][1]) != ones) begin
        fail($sformatf(
             "%s: field reads %h after writing its mask", fields[i][1], struct_field(fields[i][1])
             ));
      end
      bank_access(1'b1, address, ~mask, value, is_error);
      @(negedge clk_i);
      if (is_error || struct_field(fields[i][1]) != 0) begin
        fail($sformatf(
             "%s: field reads %h after writing the other bits",
             fields[i][1],
             struct_field(
                 fields[i][1]
             )
             ));
      end
    end
    bank_access(1'b1, 16'(header("NRC_POSTEQ_INIT_ADDR(10)")), 32'hFFFF_A5C3, value, is_error);
    @(negedge clk_i);
    if (lms_cfg.coef_init[10] != 16'hA5C3) fail("POSTEQ_INIT[10] not in coef_init[10]");
  endtask

  // head frequency status, its 20-bit frequency fields read as BEAM_FREQ does (bits 31:20 clear),
  // the aiding set, and HF_CTRL refused while the sequencer runs
  task automatic check_head_freq();
    logic [31:0] value;
    bit is_error;
    logic [31:0] expected;
    hf_status = '0;
    hf_status.valid = 1'b1;
    hf_status.confirmed_set = 8'h05;
    hf_status.shared_set = 8'h0A;
    hf_status.alone_set = 8'h02;
    hf_status.freq = 20'h8_1234;
    hf_status.shared_freq = 20'h0_0F0F;
    bank_access(1'b0, 16'(header("NRC_HF_STATUS_ADDR")), '0, value, is_error);
    expected = header("NRC_HF_STATUS_VALID_MASK") |
        (32'h05 << header("NRC_HF_STATUS_CONFIRMED_SET_SHIFT")) |
        (32'h0A << header("NRC_HF_STATUS_SHARED_SET_SHIFT")) |
        (32'h02 << header("NRC_HF_STATUS_ALONE_SET_SHIFT"));
    expect_read("HF_STATUS", value, is_error, expected);
    hf_status.valid = 1'b0;
    hf_status.confirmed = 1'b1;
    bank_access(1'b0, 16'(header("NRC_HF_STATUS_ADDR")), '0, value, is_error);
    expect_read("HF_STATUS confirmed", value, is_error, (expected & ~header(
                "NRC_HF_STATUS_VALID_MASK")) | header("NRC_HF_STATUS_CONFIRMED_MASK"));
    bank_access(1'b0, 16'(header("NRC_HF_FREQ_ADDR")), '0, value, is_error);
    expect_read("HF_FREQ", value, is_error, 32'h0008_1234 & header("NRC_FREQ_MASK"));
    bank_access(1'b0, 16'(header("NRC_HF_SHARED_ADDR")), '0, value, is_error);
    expect_read("HF_SHARED", value, is_error, 32'h0000_0F0F);
    foreach (hf_read_only[i]) begin
      bank_access(1'b1, 16'(header(hf_read_only[i])), '1, value, is_error);
      if (!is_error) fail($sformatf("write of %s accepted", hf_read_only[i]));
    end

    bank_access(1'b1, 16'(header("NRC_HF_CTRL_ADDR")), header("NRC_HF_CTRL_RESET"), value,
                is_error);
    shared_status.cal_status.busy = 1'b1;
    bank_access(1'b1, 16'(header("NRC_HF_CTRL_ADDR")), 32'hFFFF_FFFF, value, is_error);
    if (!is_error) fail("write of HF_CTRL accepted while the sequencer is busy");
    bank_access(1'b0, 16'(header("NRC_HF_CTRL_ADDR")), '0, value, is_error);
    expect_read("HF_CTRL after the refused write", value, is_error, header("NRC_HF_CTRL_RESET"));
    shared_status.cal_status.busy = 1'b0;
    bank_access(1'b1, 16'(header("NRC_HF_CTRL_ADDR")), header("NRC_HF_CTRL_RESET"), value,
                is_error);
    if (is_error || hf_cfg.aid_en) fail("HF_CTRL write after the run");
    hf_status = '0;
  endtask

  string hf_read_only[] = '{"NRC_HF_STATUS_ADDR", "NRC_HF_FREQ_ADDR", "NRC_HF_SHARED_ADDR"};

  initial begin
    access = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    strb = '0;
    fe_status = '0;
    peq_status = '0;
    timing_status = '0;
    frame_status = '0;
    outbuf_status = '0;
    peq_shadow_coef = '0;
    peq_active_coef = '0;
    posteq_coef = '0;
    shared_status = '0;
    hf_status = '0;
    #1 rst_ni = 1'b0;
    #20 rst_ni = 1'b1;
    fork
      begin
        #1ms;
        $fatal(1, "simulation watchdog");
      end
    join_none

    check_constants();
    check_reset_values();
    check_fields();
    check_head_freq();

    for (int i = 0; i < nrc_header_count(); i++) begin
      if (!checked.exists(i)) fail($sformatf("%s is not checked", nrc_header_name(i)));
    end
    $display("header entries %0d, checked %0d", nrc_header_count(), checked.num());
    if (error_count != 0) $fatal(1, "TEST FAILED with %0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
