package nrc_reg_pkg;

  localparam int unsigned REG_W = 32;
  localparam int unsigned ADDR_W = 16;

  // windows
  localparam int unsigned WINDOW_SHIFT = 12;
  localparam int unsigned WINDOW_SIZE = 32'h1000;
  localparam int unsigned WINDOW_OFFSET_W = WINDOW_SHIFT;

  // build figures reported in BUILD, set from the unit specifications
  localparam int unsigned DETECT_LATENCY = 64;
  localparam int unsigned FRAMER_DELAY = 47;
  localparam int unsigned XTC_DETECT_LATENCY = DETECT_LATENCY + nrc_pkg::XTC_LATENCY;

  // global window addresses
  localparam logic [ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [ADDR_W-1:0] ADDR_FE_CTRL = 16'h0020;
  localparam logic [ADDR_W-1:0] ADDR_FE_GAIN = 16'h0024;
  localparam logic [ADDR_W-1:0] ADDR_FE_DROPOUT = 16'h0028;
  localparam logic [ADDR_W-1:0] ADDR_FE_OFFTRACK = 16'h002C;
  localparam logic [ADDR_W-1:0] ADDR_FE_DEFECT = 16'h0030;
  localparam logic [ADDR_W-1:0] ADDR_FE_QUIET = 16'h0034;
  localparam logic [ADDR_W-1:0] ADDR_TIM_CTRL = 16'h0040;
  localparam logic [ADDR_W-1:0] ADDR_TIM_GAIN = 16'h0044;
  localparam logic [ADDR_W-1:0] ADDR_TIM_LOCK = 16'h0048;
  localparam logic [ADDR_W-1:0] ADDR_TIM_TRACK = 16'h004C;
  localparam logic [ADDR_W-1:0] ADDR_PEQ_CFG = 16'h0050;
  localparam logic [ADDR_W-1:0] ADDR_TIM_SETTLE = 16'h0054;
  localparam logic [ADDR_W-1:0] ADDR_TARGET = 16'h0060;
  localparam logic [ADDR_W-1:0] ADDR_LMS = 16'h0064;
  localparam logic [ADDR_W-1:0] ADDR_SOVA = 16'h0068;
  localparam logic [ADDR_W-1:0] ADDR_HF_PULL = 16'h006C;
  localparam logic [ADDR_W-1:0] ADDR_HF_CTRL = 16'h0070;
  localparam logic [ADDR_W-1:0] ADDR_HF_STATUS = 16'h0074;
  localparam logic [ADDR_W-1:0] ADDR_HF_FREQ = 16'h0078;
  localparam logic [ADDR_W-1:0] ADDR_HF_SHARED = 16'h007C;
  localparam logic [ADDR_W-1:0] ADDR_POSTEQ_INIT = 16'h0080;
  localparam logic [ADDR_W-1:0] ADDR_SYNC_PATTERN = 16'h00C0;
  localparam logic [ADDR_W-1:0] ADDR_SYNC_MASK = 16'h00C4;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_CTRL = 16'h00C8;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_LEN = 16'h00CC;

  // shared unit ranges
  localparam logic [ADDR_W-1:0] ADDR_CAL_BASE = 16'h0100;
  localparam logic [ADDR_W-1:0] ADDR_CAL_LAST = 16'h013F;
  localparam logic [ADDR_W-1:0] ADDR_QM_BASE = 16'h0140;
  localparam logic [ADDR_W-1:0] ADDR_QM_LAST = 16'h017F;
  localparam logic [ADDR_W-1:0] ADDR_PRESET_BASE = 16'h0800;
  localparam logic [ADDR_W-1:0] ADDR_PRESET_LAST = 16'h0FFF;

  localparam logic [ADDR_W-1:0] ADDR_CAL_CTRL = 16'h0100;
  localparam logic [ADDR_W-1:0] ADDR_CAL_STATUS = 16'h0104;
  localparam logic [ADDR_W-1:0] ADDR_CAL_TMO_GAIN = 16'h0108;
  localparam logic [ADDR_W-1:0] ADDR_CAL_TMO_TIMING = 16'h010C;
  localparam logic [ADDR_W-1:0] ADDR_CAL_TMO_LMS = 16'h0110;
  localparam logic [ADDR_W-1:0] ADDR_CAL_SETTLE = 16'h0114;
  localparam logic [ADDR_W-1:0] ADDR_CAL_SWEEP = 16'h0118;
  localparam logic [ADDR_W-1:0] ADDR_CAL_RESULT = 16'h0120;
  localparam logic [ADDR_W-1:0] ADDR_QM_CTRL = 16'h0140;
  localparam logic [ADDR_W-1:0] ADDR_QM_STATUS = 16'h0144;
  localparam logic [ADDR_W-1:0] ADDR_QM_JITTER = 16'h0148;
  localparam logic [ADDR_W-1:0] ADDR_QM_HIST_SEL = 16'h014C;
  localparam logic [ADDR_W-1:0] ADDR_QM_HIST_DATA = 16'h0150;
  localparam logic [ADDR_W-1:0] ADDR_QM_BIT_ERRORS = 16'h0154;
  localparam logic [ADDR_W-1:0] ADDR_QM_ERROR_EVENTS = 16'h0158;
  localparam logic [ADDR_W-1:0] ADDR_QM_BITS = 16'h015C;
  localparam int unsigned PRESET_STRIDE = 32'h100;
  localparam int unsigned PRESET_CUTOFF_OFFSET = 32'h90;
  localparam int unsigned PRESETS = 8;

  // beam window offsets
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_STATUS = 12'h000;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_EVENT = 12'h004;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_EVENT_EN = 12'h008;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CODES = 12'h00C;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_FE_INIT = 12'h010;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_PEQ_SWAP = 12'h014;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_FREQ = 12'h018;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_FREQ_AVG = 12'h01C;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_SYNC_FOUND = 12'h020;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_SYNC_MISSED = 12'h024;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_SLIPS = 12'h028;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_DROPPED_BITS = 12'h02C;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_LOST_BEATS = 12'h030;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_DEFECTS = 12'h034;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_CNT_CLEAR = 12'h03C;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_OUTBUF_LEVEL = 12'h040;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_PEQ_SHADOW = 12'h100;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_PEQ_ACTIVE = 12'h200;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_POSTEQ_COEF = 12'h300;

  // canceller offsets, nrc_rdc4 only
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_XTC_CTRL = 12'h400;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_XTC_SKEW = 12'h404;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_XTC_STATUS = 12'h408;
  localparam logic [WINDOW_OFFSET_W-1:0] BEAM_XTC_TAP = 12'h500;
  localparam int unsigned XTC_TAP_NEIGHBOUR_STRIDE = 32'h20;

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned POSTEQ_INIT_REGS = 11;

  // counter index, also the CNT_CLEAR bit
  localparam int unsigned CNT_SYNC_FOUND = 0;
  localparam int unsigned CNT_SYNC_MISSED = 1;
  localparam int unsigned CNT_SLIPS = 2;
  localparam int unsigned CNT_DROPPED_BITS = 3;
  localparam int unsigned CNT_LOST_BEATS = 4;
  localparam int unsigned CNT_DEFECTS = 5;

  // ID and BUILD
  localparam logic [REG_W-1:0] ID_VALUE = 32'h4E52_4443;
  localparam int unsigned BUILD_BEAMS_LSB = 0;
  localparam int unsigned BUILD_BEAMS_W = 4;
  localparam int unsigned BUILD_DETECT_LATENCY_LSB = 8;
  localparam int unsigned BUILD_DETECT_LATENCY_W = 8;
  localparam int unsigned BUILD_FRAMER_DELAY_LSB = 16;
  localparam int unsigned BUILD_FRAMER_DELAY_W = 8;

  // CTRL
  localparam int unsigned CTRL_MODE_LSB = 0;
  localparam int unsigned CTRL_MODE_W = 1;
  localparam int unsigned CTRL_BEAM_EN_LSB = 8;
  localparam int unsigned CTRL_BEAM_EN_W = 8;

  // IRQ_STATUS
  localparam int unsigned IRQ_STATUS_BEAM_LSB = 0;
  localparam int unsigned IRQ_STATUS_BEAM_W = 8;

  // FE_CTRL
  localparam int unsigned FE_CTRL_GAIN_EN_LSB = 0;
  localparam int unsigned FE_CTRL_GAIN_EN_W = 1;
  localparam int unsigned FE_CTRL_OFFSET_EN_LSB = 1;
  localparam int unsigned FE_CTRL_OFFSET_EN_W = 1;
  localparam int unsigned FE_CTRL_LOOP_DECIM_LSB = 4;
  localparam int unsigned FE_CTRL_LOOP_DECIM_W = 3;
  localparam int unsigned FE_CTRL_ATTACK_SHIFT_LSB = 8;
  localparam int unsigned FE_CTRL_ATTACK_SHIFT_W = 4;
  localparam int unsigned FE_CTRL_DECAY_SHIFT_LSB = 12;
  localparam int unsigned FE_CTRL_DECAY_SHIFT_W = 4;
  localparam int unsigned FE_CTRL_AGC_TARGET_LSB = 16;
  localparam int unsigned FE_CTRL_AGC_TARGET_W = 8;
  localparam int unsigned FE_CTRL_LOCK_WINDOW_LSB = 24;
  localparam int unsigned FE_CTRL_LOCK_WINDOW_W = 8;

  // FE_GAIN
  localparam int unsigned FE_GAIN_GAIN_ACQ_SHIFT_LSB = 0;
  localparam int unsigned FE_GAIN_GAIN_ACQ_SHIFT_W = 4;
  localparam int unsigned FE_GAIN_GAIN_TRK_SHIFT_LSB = 4;
  localparam int unsigned FE_GAIN_GAIN_TRK_SHIFT_W = 4;
  localparam int unsigned FE_GAIN_OFFSET_ACQ_SHIFT_LSB = 8;
  localparam int unsigned FE_GAIN_OFFSET_ACQ_SHIFT_W = 4;
  localparam int unsigned FE_GAIN_OFFSET_TRK_SHIFT_LSB = 12;
  localparam int unsigned FE_GAIN_OFFSET_TRK_SHIFT_W = 4;

  // FE_DROPOUT
  localparam int unsigned FE_DROPOUT_THR_LSB = 0;
  localparam int unsigned FE_DROPOUT_THR_W = 8;
  localparam int unsigned FE_DROPOUT_HYST_LSB = 8;
  localparam int unsigned FE_DROPOUT_HYST_W = 4;
  localparam int unsigned FE_DROPOUT_WIN_SHIFT_LSB = 12;
  localparam int unsigned FE_DROPOUT_WIN_SHIFT_W = 3;

  // FE_OFFTRACK
  localparam int unsigned FE_OFFTRACK_THR_LSB = 0;
  localparam int unsigned FE_OFFTRACK_THR_W = 8;
  localparam int unsigned FE_OFFTRACK_HYST_LSB = 8;
  localparam int unsigned FE_OFFTRACK_HYST_W = 4;
  localparam int unsigned FE_OFFTRACK_CENTRE_WIN_LSB = 16;
  localparam int unsigned FE_OFFTRACK_CENTRE_WIN_W = 8;
  localparam int unsigned FE_OFFTRACK_DRIFT_WIN_LSB = 24;
  localparam int unsigned FE_OFFTRACK_DRIFT_WIN_W = 8;

  // FE_DEFECT
  localparam int unsigned FE_DEFECT_MASK_LSB = 0;
  localparam int unsigned FE_DEFECT_MASK_W = 4;
  localparam int unsigned FE_DEFECT_SNAP_SHIFT_LSB = 4;
  localparam int unsigned FE_DEFECT_SNAP_SHIFT_W = 4;
  localparam int unsigned FE_DEFECT_SLOW_AVG_SHIFT_LSB = 8;
  localparam int unsigned FE_DEFECT_SLOW_AVG_SHIFT_W = 4;
  localparam int unsigned FE_DEFECT_DRIFT_HOLD_LIMIT_LSB = 16;
  localparam int unsigned FE_DEFECT_DRIFT_HOLD_LIMIT_W = 8;

  // FE_QUIET
  localparam int unsigned FE_QUIET_SET_LSB = 0;
  localparam int unsigned FE_QUIET_SET_W = 8;
  localparam int unsigned FE_QUIET_CLEAR_LSB = 8;
  localparam int unsigned FE_QUIET_CLEAR_W = 8;

  // TIM_CTRL
  localparam int unsigned TIM_CTRL_TIMING_EN_LSB = 0;
  localparam int unsigned TIM_CTRL_TIMING_EN_W = 1;
  localparam int unsigned TIM_CTRL_FD_EN_LSB = 1;
  localparam int unsigned TIM_CTRL_FD_EN_W = 1;
  localparam int unsigned TIM_CTRL_EXP_PHASE_LSB = 8;
  localparam int unsigned TIM_CTRL_EXP_PHASE_W = 8;
  localparam int unsigned TIM_CTRL_PD_AMP_THR_LSB = 16;
  localparam int unsigned TIM_CTRL_PD_AMP_THR_W = 8;

  // TIM_GAIN
  localparam int unsigned TIM_GAIN_KP_ACQ_SHIFT_LSB = 0;
  localparam int unsigned TIM_GAIN_KP_ACQ_SHIFT_W = 5;
  localparam int unsigned TIM_GAIN_KP_TRK_SHIFT_LSB = 8;
  localparam int unsigned TIM_GAIN_KP_TRK_SHIFT_W = 5;
  localparam int unsigned TIM_GAIN_KI_ACQ_SHIFT_LSB = 16;
  localparam int unsigned TIM_GAIN_KI_ACQ_SHIFT_W = 5;
  localparam int unsigned TIM_GAIN_KI_TRK_SHIFT_LSB = 24;
  localparam int unsigned TIM_GAIN_KI_TRK_SHIFT_W = 5;

  // TIM_LOCK
  localparam int unsigned TIM_LOCK_FD_WIN_SHIFT_LSB = 0;
  localparam int unsigned TIM_LOCK_FD_WIN_SHIFT_W = 4;
  localparam int unsigned TIM_LOCK_FD_LOCK_THR_LSB = 8;
  localparam int unsigned TIM_LOCK_FD_LOCK_THR_W = 8;
  localparam int unsigned TIM_LOCK_PH_LOCK_THR_LSB = 16;
  localparam int unsigned TIM_LOCK_PH_LOCK_THR_W = 8;
  localparam int unsigned TIM_LOCK_FAVG_SHIFT_LSB = 24;
  localparam int unsigned TIM_LOCK_FAVG_SHIFT_W = 4;

  // TIM_TRACK
  localparam int unsigned TIM_TRACK_PH_EXIT_THR_LSB = 0;
  localparam int unsigned TIM_TRACK_PH_EXIT_THR_W = 8;
  localparam int unsigned TIM_TRACK_PH_EXIT_SHIFT_LSB = 8;
  localparam int unsigned TIM_TRACK_PH_EXIT_SHIFT_W = 4;
  localparam int unsigned TIM_TRACK_FD_GRID_THR_LSB = 16;
  localparam int unsigned TIM_TRACK_FD_GRID_THR_W = 8;
  localparam int unsigned TIM_TRACK_REACQ_LEVEL_LSB = 24;
  localparam int unsigned TIM_TRACK_REACQ_LEVEL_W = 6;
  localparam int unsigned TIM_TRACK_REACQ_CONFIRM_LSB = 12;

  // TIM_SETTLE
  localparam int unsigned TIM_SETTLE_EN_LSB = 0;
  localparam int unsigned TIM_SETTLE_SHIFT_LSB = 4;
  localparam int unsigned TIM_SETTLE_SHIFT_W = 4;
  localparam int unsigned TIM_SETTLE_THR_LSB = 8;
  localparam int unsigned TIM_SETTLE_THR_W = 8;

  // HF_PULL, HF_CTRL, HF_STATUS, HF_FREQ and HF_SHARED of nrc_rdc4
  localparam int unsigned HF_PULL_BLOCK0_LSB = 0;
  localparam int unsigned HF_PULL_BLOCK1_LSB = 4;
  localparam int unsigned HF_PULL_BLOCK2_LSB = 8;
  localparam int unsigned HF_PULL_BLOCK_W = 3;
  localparam int unsigned HF_PULL_SHOTS_LSB = 12;
  localparam int unsigned HF_PULL_SHOTS_W = 2;
  localparam int unsigned HF_PULL_SHOT_RESULTS_LSB = 16;
  localparam int unsigned HF_PULL_SHOT_RESULTS_W = 5;
  localparam int unsigned HF_PULL_WIN_SHIFT_LSB = 24;
  localparam int unsigned HF_PULL_WIN_SHIFT_W = 4;
  localparam int unsigned HF_CTRL_AID_EN_LSB = 0;
  localparam int unsigned HF_CTRL_STEP_SHIFT_LSB = 4;
  localparam int unsigned HF_CTRL_STEP_SHIFT_W = 4;
  localparam int unsigned HF_CTRL_CONFIRM_FRAMES_LSB = 8;
  localparam int unsigned HF_CTRL_CONFIRM_FRAMES_W = 4;
  localparam int unsigned HF_CTRL_WINDOW_LSB = 16;
  localparam int unsigned HF_CTRL_WINDOW_W = 8;
  localparam int unsigned HF_CTRL_AIDED_LIMIT_LSB = 24;
  localparam int unsigned HF_CTRL_AIDED_LIMIT_W = 8;
  localparam int unsigned HF_STATUS_VALID_LSB = 0;
  localparam int unsigned HF_STATUS_CONFIRMED_LSB = 1;
  localparam int unsigned HF_STATUS_SHOT_LSB = 4;
  localparam int unsigned HF_STATUS_SHOT_W = 2;
  localparam int unsigned HF_STATUS_CONFIRMED_SET_LSB = 8;
  localparam int unsigned HF_STATUS_SHARED_SET_LSB = 16;
  localparam int unsigned HF_STATUS_ALONE_SET_LSB = 24;
  localparam int unsigned HF_STATUS_SET_W = 8;

  // PEQ_CFG
  localparam int unsigned PEQ_CFG_AFE_LATENCY_LSB = 0;
  localparam int unsigned PEQ_CFG_AFE_LATENCY_W = 6;
  localparam int unsigned PEQ_CFG_SETTLE_SPAN_LSB = 16;
  localparam int unsigned PEQ_CFG_SETTLE_SPAN_W = 10;

  // TARGET
  localparam int unsigned TARGET_TAP_A_LSB = 0;
  localparam int unsigned TARGET_TAP_A_W = 4;
  localparam int unsigned TARGET_TAP_B_LSB = 4;
  localparam int unsigned TARGET_TAP_B_W = 4;
  localparam int unsigned TARGET_TAP_C_LSB = 8;
  localparam int unsigned TARGET_TAP_C_W = 4;
  localparam int unsigned TARGET_FIVE_TAP_LSB = 16;
  localparam int unsigned TARGET_FIVE_TAP_W = 1;
  localparam int unsigned TARGET_MIN_RUN3_LSB = 17;
  localparam int unsigned TARGET_MIN_RUN3_W = 1;

  // LMS
  localparam int unsigned LMS_EN_LSB = 0;
  localparam int unsigned LMS_EN_W = 1;
  localparam int unsigned LMS_MU_SHIFT_LSB = 8;
  localparam int unsigned LMS_MU_SHIFT_W = 5;
  localparam int unsigned LMS_LEAK_SHIFT_LSB = 16;
  localparam int unsigned LMS_LEAK_SHIFT_W = 5;

  // SOVA
  localparam int unsigned SOVA_LLR_SCALE_LSB = 0;
  localparam int unsigned SOVA_LLR_SCALE_W = 4;
  localparam int unsigned SOVA_GUARD_PRE_LSB = 8;
  localparam int unsigned SOVA_GUARD_PRE_W = 6;
  localparam int unsigned SOVA_GUARD_POST_LSB = 16;
  localparam int unsigned SOVA_GUARD_POST_W = 6;
  localparam int unsigned SOVA_FADE_RISE_LSB = 4;
  localparam int unsigned SOVA_FADE_RISE_W = 4;
  localparam int unsigned SOVA_FADE_LEVEL_LSB = 24;
  localparam int unsigned SOVA_FADE_LEVEL_W = 6;

  // POSTEQ_INIT
  localparam int unsigned POSTEQ_INIT_COEF_LSB = 0;
  localparam int unsigned POSTEQ_INIT_COEF_W = 16;

  // XTC_CTRL, XTC_SKEW, XTC_STATUS and XTC_TAP
  localparam int unsigned XTC_CTRL_SUBTRACT_LSB = 0;
  localparam int unsigned XTC_CTRL_SUBTRACT_W = 1;
  localparam int unsigned XTC_CTRL_ADAPT_LSB = 1;
  localparam int unsigned XTC_CTRL_ADAPT_W = 1;
  localparam int unsigned XTC_CTRL_MU_SHIFT_LSB = 8;
  localparam int unsigned XTC_CTRL_MU_SHIFT_W = 5;
  localparam int unsigned XTC_CTRL_LEAK_SHIFT_LSB = 16;
  localparam int unsigned XTC_CTRL_LEAK_SHIFT_W = 5;
  localparam int unsigned XTC_SKEW_LOWER_LSB = 0;
  localparam int unsigned XTC_SKEW_UPPER_LSB = 8;
  localparam int unsigned XTC_SKEW_FIELD_W = 5;
  localparam int unsigned XTC_STATUS_PRESENT_LSB = 0;
  localparam int unsigned XTC_STATUS_PRESENT_W = 2;
  localparam int unsigned XTC_STATUS_CLEAR_LSB = 4;
  localparam int unsigned XTC_STATUS_CLEAR_W = 2;
  localparam int unsigned XTC_TAP_FIELD_LSB = 0;
  localparam int unsigned XTC_TAP_FIELD_W = 16;

  // FRAME_CTRL
  localparam int unsigned FRAME_CTRL_ENABLE_LSB = 0;
  localparam int unsigned FRAME_CTRL_ENABLE_W = 1;
  localparam int unsigned FRAME_CTRL_SYNC_LEN_LSB = 8;
  localparam int unsigned FRAME_CTRL_SYNC_LEN_W = 6;
  localparam int unsigned FRAME_CTRL_ERR_TOL_LSB = 16;
  localparam int unsigned FRAME_CTRL_ERR_TOL_W = 4;
  localparam int unsigned FRAME_CTRL_WINDOW_LSB = 20;
  localparam int unsigned FRAME_CTRL_WINDOW_W = 3;
  localparam int unsigned FRAME_CTRL_LOSS_LIMIT_LSB = 24;
  localparam int unsigned FRAME_CTRL_LOSS_LIMIT_W = 4;

  // FRAME_LEN
  localparam int unsigned FRAME_LEN_FRAME_BEATS_LSB = 0;
  localparam int unsigned FRAME_LEN_FRAME_BEATS_W = 8;

  // beam STATUS
  localparam int unsigned STATUS_GAIN_LOCK_LSB = 0;
  localparam int unsigned STATUS_OFFSET_LOCK_LSB = 1;
  localparam int unsigned STATUS_FREQ_LOCK_LSB = 2;
  localparam int unsigned STATUS_PHASE_LOCK_LSB = 3;
  localparam int unsigned STATUS_SYNC_STATE_LSB = 4;
  localparam int unsigned STATUS_SYNC_STATE_W = 2;
  localparam int unsigned STATUS_DEFECT_LSB = 6;
  localparam int unsigned STATUS_DROPOUT_LSB = 7;
  localparam int unsigned STATUS_OFFTRACK_LSB = 8;
  localparam int unsigned STATUS_COASTING_LSB = 9;
  localparam int unsigned STATUS_MODE_LSB = 12;
  localparam int unsigned STATUS_BANK_LSB = 13;
  localparam int unsigned STATUS_SWAP_PENDING_LSB = 14;

  // beam EVENT and EVENT_EN
  localparam int unsigned EVENTS = 6;
  localparam int unsigned EVENT_OVERFLOW = 0;
  localparam int unsigned EVENT_SYNC_LOST = 1;
  localparam int unsigned EVENT_REALIGN = 2;
  localparam int unsigned EVENT_SLIP = 3;
  localparam int unsigned EVENT_DEFECT_START = 4;
  localparam int unsigned EVENT_DRIFT_DISABLE = 5;

  // beam CODES
  localparam int unsigned CODES_GAIN_LSB = 0;
  localparam int unsigned CODES_GAIN_W = 8;
  localparam int unsigned CODES_OFFSET_LSB = 8;
  localparam int unsigned CODES_OFFSET_W = 8;
  localparam int unsigned CODES_CUTOFF_LSB = 16;
  localparam int unsigned CODES_CUTOFF_W = 4;

  // beam FE_INIT
  localparam int unsigned FE_INIT_GAIN_LSB = 0;
  localparam int unsigned FE_INIT_GAIN_W = 8;
  localparam int unsigned FE_INIT_OFFSET_LSB = 8;
  localparam int unsigned FE_INIT_OFFSET_W = 8;

  // beam PEQ_SWAP
  localparam int unsigned PEQ_SWAP_SWAP_LSB = 0;
  localparam int unsigned PEQ_SWAP_CUTOFF_LSB = 8;
  localparam int unsigned PEQ_SWAP_CUTOFF_W = 4;

  // beam readback widths
  localparam int unsigned FREQ_FIELD_LSB = 0;
  localparam int unsigned FREQ_FIELD_W = 20;
  localparam int unsigned OUTBUF_LEVEL_LSB = 0;
  localparam int unsigned OUTBUF_LEVEL_W = 9;
  localparam int unsigned PEQ_COEF_FIELD_LSB = 0;
  localparam int unsigned PEQ_COEF_FIELD_W = 10;
  localparam int unsigned POSTEQ_COEF_FIELD_LSB = 0;
  localparam int unsigned POSTEQ_COEF_FIELD_W = 16;
  localparam int unsigned CNT_CLEAR_LSB = 0;
  localparam int unsigned CNT_CLEAR_W = COUNTERS;

  // reset values
  localparam logic [REG_W-1:0] CTRL_RESET = 32'h0000_0000;
  localparam logic [REG_W-1:0] FE_CTRL_RESET = 32'h1860_8223;
  localparam logic [REG_W-1:0] FE_GAIN_RESET = 32'h0000_7262;
  localparam logic [REG_W-1:0] FE_DROPOUT_RESET = 32'h0000_1C2B;
  localparam logic [REG_W-1:0] FE_OFFTRACK_RESET = 32'h2030_04A0;
  localparam logic [REG_W-1:0] FE_DEFECT_RESET = 32'h0020_082F;
  localparam logic [REG_W-1:0] FE_QUIET_RESET = 32'h0000_5040;
  localparam logic [REG_W-1:0] TIM_CTRL_RESET = 32'h0004_0003;
  localparam logic [REG_W-1:0] TIM_GAIN_RESET = 32'h0C09_0502;
  localparam logic [REG_W-1:0] TIM_LOCK_RESET = 32'h0D80_8006;
  localparam logic [REG_W-1:0] TIM_TRACK_RESET = 32'h0080_0580;
  localparam logic [REG_W-1:0] TIM_SETTLE_RESET = 32'h0000_2060;
  localparam logic [REG_W-1:0] HF_CTRL_RESET = 32'h1083_02C0;
  localparam logic [REG_W-1:0] HF_PULL_RESET = 32'h0701_3653;
  localparam logic [REG_W-1:0] PEQ_CFG_RESET = 32'h0080_0018;
  localparam logic [REG_W-1:0] TARGET_RESET = 32'h0002_0043;
  localparam logic [REG_W-1:0] LMS_RESET = 32'h0014_0401;
  localparam logic [REG_W-1:0] SOVA_RESET = 32'h1C08_10A2;
  localparam logic [REG_W-1:0] POSTEQ_INIT_RESET = 32'h0000_0000;
  localparam logic [REG_W-1:0] POSTEQ_INIT_CENTRE_RESET = 32'h0000_4000;
  localparam int unsigned POSTEQ_INIT_CENTRE = 5;
  localparam logic [REG_W-1:0] SYNC_PATTERN_RESET = 32'hFF1C_7C3C;
  localparam logic [REG_W-1:0] SYNC_MASK_RESET = 32'hFFFF_FFFF;
  localparam logic [REG_W-1:0] FRAME_CTRL_RESET = 32'h0443_2001;
  localparam logic [REG_W-1:0] FRAME_LEN_RESET = 32'h0000_0040;
  localparam logic [REG_W-1:0] EVENT_EN_RESET = 32'h0000_0000;
  localparam logic [REG_W-1:0] FE_INIT_RESET = 32'h0000_0080;
  localparam logic [REG_W-1:0] PEQ_SWAP_RESET = 32'h0000_0800;
  localparam logic [REG_W-1:0] XTC_CTRL_RESET = 32'h0014_0400;
  localparam logic [REG_W-1:0] XTC_SKEW_RESET = 32'h0000_0000;
  localparam logic [REG_W-1:0] XTC_TAP_RESET = 32'h0000_0000;

  // writable bits
  localparam logic [REG_W-1:0] FE_CTRL_MASK = 32'hFFFF_FF73;
  localparam logic [REG_W-1:0] FE_GAIN_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] FE_DROPOUT_MASK = 32'h0000_7FFF;
  localparam logic [REG_W-1:0] FE_OFFTRACK_MASK = 32'hFFFF_0FFF;
  localparam logic [REG_W-1:0] FE_DEFECT_MASK = 32'h00FF_0FFF;
  localparam logic [REG_W-1:0] FE_QUIET_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] TIM_CTRL_MASK = 32'h00FF_FF03;
  localparam logic [REG_W-1:0] TIM_GAIN_MASK = 32'h1F1F_1F1F;
  localparam logic [REG_W-1:0] TIM_LOCK_MASK = 32'h0FFF_FF0F;
  localparam logic [REG_W-1:0] TIM_TRACK_MASK = 32'h3FFF_1FFF;
  localparam logic [REG_W-1:0] TIM_SETTLE_MASK = 32'h0000_FFF1;
  localparam logic [REG_W-1:0] HF_CTRL_MASK = 32'hFFFF_0FF1;
  localparam logic [REG_W-1:0] HF_PULL_MASK = 32'h0F1F_3777;
  localparam logic [REG_W-1:0] PEQ_CFG_MASK = 32'h03FF_003F;
  localparam logic [REG_W-1:0] TARGET_MASK = 32'h0003_0FFF;
  localparam logic [REG_W-1:0] LMS_MASK = 32'h001F_1F01;
  localparam logic [REG_W-1:0] SOVA_MASK = 32'h3F3F_3FFF;
  localparam logic [REG_W-1:0] POSTEQ_INIT_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] SYNC_PATTERN_MASK = 32'hFFFF_FFFF;
  localparam logic [REG_W-1:0] SYNC_MASK_MASK = 32'hFFFF_FFFF;
  localparam logic [REG_W-1:0] FRAME_CTRL_MASK = 32'h0F7F_3F01;
  localparam logic [REG_W-1:0] FRAME_LEN_MASK = 32'h0000_00FF;
  localparam logic [REG_W-1:0] EVENT_MASK = 32'h0000_003F;
  localparam logic [REG_W-1:0] XTC_CTRL_MASK = 32'h001F_1F03;
  localparam logic [REG_W-1:0] XTC_SKEW_MASK = 32'h0000_1F1F;
  localparam logic [REG_W-1:0] XTC_TAP_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] FE_INIT_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] PEQ_SWAP_MASK = 32'h0000_0F01;

  // every built beam enabled, 4x
  // calibration sequencer
  localparam int unsigned CAL_CTRL_START_LSB = 0;
  localparam int unsigned CAL_CTRL_ABORT_LSB = 1;
  localparam int unsigned CAL_CTRL_ACQUIRE_LSB = 2;
  localparam int unsigned CAL_CTRL_SWEEP_LSB = 3;
  localparam int unsigned CAL_CTRL_BEAM_MASK_LSB = 8;
  localparam int unsigned CAL_CTRL_BEAM_MASK_W = 8;
  localparam int unsigned CAL_STATUS_BUSY_LSB = 0;
  localparam int unsigned CAL_STATUS_DONE_LSB = 1;
  localparam int unsigned CAL_STATUS_FAIL_LSB = 2;
  localparam int unsigned CAL_STATUS_STEP_LSB = 4;
  localparam int unsigned CAL_STATUS_STEP_W = 3;
  localparam int unsigned CAL_STATUS_FAILED_LSB = 8;
  localparam int unsigned CAL_STATUS_FAILED_W = 8;
  localparam int unsigned CAL_TMO_LOW_LSB = 0;
  localparam int unsigned CAL_TMO_HIGH_LSB = 16;
  localparam int unsigned CAL_TMO_W = 16;
  localparam int unsigned CAL_SWEEP_PRESET_MASK_LSB = 0;
  localparam int unsigned CAL_SWEEP_PRESET_MASK_W = 8;
  localparam int unsigned CAL_SWEEP_CUTOFF_MASK_LSB = 8;
  localparam int unsigned CAL_SWEEP_CUTOFF_MASK_W = 16;
  localparam int unsigned CAL_SWEEP_RETRIES_LSB = 24;
  localparam int unsigned CAL_SWEEP_RETRIES_W = 4;
  localparam int unsigned CAL_RESULT_PRESET_LSB = 0;
  localparam int unsigned CAL_RESULT_PRESET_W = 3;
  localparam int unsigned CAL_RESULT_VALID_LSB = 3;
  localparam int unsigned CAL_RESULT_FAILED_STEP_LSB = 4;
  localparam int unsigned CAL_RESULT_FAILED_STEP_W = 3;
  localparam int unsigned CAL_RESULT_CUTOFF_LSB = 8;
  localparam int unsigned CAL_RESULT_CUTOFF_W = 4;
  localparam int unsigned CAL_RESULT_JITTER_LSB = 16;
  localparam int unsigned CAL_RESULT_JITTER_W = 16;
  localparam int unsigned CAL_RESULTS = 8;

  localparam logic [REG_W-1:0] CAL_TMO_MASK = 32'hFFFF_FFFF;
  localparam logic [REG_W-1:0] CAL_SETTLE_MASK = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] CAL_SWEEP_MASK = 32'h0FFF_FFFF;
  localparam logic [REG_W-1:0] CAL_CTRL_RESET = 32'h0000_0000;
  localparam logic [REG_W-1:0] CAL_TMO_GAIN_RESET = 32'h0080_00C0;
  localparam logic [REG_W-1:0] CAL_TMO_TIMING_RESET = 32'h00B4_0140;
  localparam logic [REG_W-1:0] CAL_TMO_LMS_RESET = 32'h4000_0884;
  localparam logic [REG_W-1:0] CAL_SETTLE_RESET = 32'h0000_0200;
  localparam logic [REG_W-1:0] CAL_SWEEP_RESET = 32'h0200_0001;

  // quality monitor
  localparam int unsigned QM_CTRL_START_LSB = 0;
  localparam int unsigned QM_CTRL_SELECT_LSB = 4;
  localparam int unsigned QM_CTRL_SELECT_W = 3;
  localparam int unsigned QM_CTRL_SHIFT_LSB = 8;
  localparam int unsigned QM_CTRL_SHIFT_W = 4;
  localparam int unsigned QM_CTRL_PATTERN_EN_LSB = 16;
  localparam int unsigned QM_STATUS_DONE_LSB = 0;
  localparam int unsigned QM_STATUS_INVALID_LSB = 1;
  localparam int unsigned QM_STATUS_BUSY_LSB = 2;
  localparam int unsigned QM_HIST_SEL_BIN_LSB = 0;
  localparam int unsigned QM_HIST_SEL_W = 6;
  localparam logic [REG_W-1:0] QM_CTRL_MASK = 32'h0001_0F70;
  localparam logic [REG_W-1:0] QM_HIST_SEL_MASK = 32'h0000_003F;
  localparam logic [REG_W-1:0] QM_CTRL_RESET = 32'h0000_0A00;
  localparam logic [REG_W-1:0] QM_HIST_SEL_RESET = 32'h0000_0000;

  // preset table
  localparam int unsigned PRESET_COEF_WORDS = 33;
  localparam logic [REG_W-1:0] PRESET_COEF0_RESET = 32'h0000_0100;
  localparam logic [REG_W-1:0] PRESET_CUTOFF_RESET = 32'h0000_0008;
  localparam int unsigned PRESET_CUTOFF_WORD = PRESET_CUTOFF_OFFSET / 4;

  // writable CTRL bits, the mode and the enables of built beams
  function automatic logic [REG_W-1:0] ctrl_mask(input int unsigned beams);
    logic [REG_W-1:0] value;
    value = '0;
    value[CTRL_MODE_LSB] = 1'b1;
    for (int b = 0; b < beams; b++) begin
      value[CTRL_BEAM_EN_LSB+b] = 1'b1;
    end
    return value;
  endfunction

  // byte strobes to a bit mask
  function automatic logic [REG_W-1:0] strobe_mask(input logic [REG_W/8-1:0] strb);
    logic [REG_W-1:0] mask;
    for (int i = 0; i < REG_W / 8; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  // byte-masked update of the writable bits
  function automatic logic [REG_W-1:0] merge_write(
      input logic [REG_W-1:0] old_value, input logic [REG_W-1:0] wdata,
      input logic [REG_W/8-1:0] strb, input logic [REG_W-1:0] writable);
    logic [REG_W-1:0] mask;
    mask = strobe_mask(strb) & writable;
    return (old_value & ~mask) | (wdata & mask);
  endfunction

endpackage
