package nrc_pkg;

  // build limits
  localparam int unsigned MAX_BEAMS = 8;

  // adc and analog front-end codes
  localparam int unsigned ADC_W = 8;
  localparam int unsigned ADC_LANES = 2;
  localparam int unsigned GAIN_W = 8;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned CUTOFF_W = 4;

  localparam logic [GAIN_W-1:0] GAIN_CODE_RESET = 8'd128;
  localparam logic [OFFSET_W-1:0] OFFSET_CODE_RESET = 8'd0;
  localparam logic [CUTOFF_W-1:0] CUTOFF_CODE_RESET = 4'd8;

  // pre-equalizer
  localparam int unsigned PEQ_TAPS = 33;
  localparam int unsigned PEQ_TAPS_4X = 17;
  localparam int unsigned PEQ_COEF_W = 10;
  localparam int unsigned PEQ_COEF_FRAC = 8;
  localparam int unsigned PEQ_W = 10;
  localparam int unsigned PEQ_LATENCY = 5;
  localparam int unsigned PEQ_TAP_IDX_W = $clog2(PEQ_TAPS);

  // nco and interpolator
  localparam int unsigned NCO_W = 24;
  localparam int unsigned NCO_FRAC = 21;
  localparam int unsigned MU_W = 8;
  localparam int unsigned FREQ_W = 20;
  localparam int unsigned STB_W = 10;

  // post-equalizer
  localparam int unsigned POSTEQ_TAPS = 11;
  localparam int unsigned POSTEQ_COEF_W = 16;
  localparam int unsigned EQ_W = 8;

  // detector
  localparam int unsigned TARGET_TAP_W = 4;
  localparam int unsigned LEVEL_SHIFT = 2;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned TENTATIVE_DEPTH = 8;
  localparam int unsigned SOVA_WR = 28;
  localparam int unsigned DETECT_LATENCY_MAX = 96;

  // crosstalk canceller of nrc_rdc4, XTC_TAPS odd from 3 to 7
  localparam int unsigned XTC_TAPS = 5;
  localparam int unsigned XTC_CENTRE = (XTC_TAPS - 1) / 2;
  localparam int unsigned XTC_NEIGHBOURS = 2;
  localparam int unsigned XTC_SKEW_MAX = 8;
  localparam int unsigned XTC_SKEW_W = 5;
  localparam int unsigned XTC_MAIN_DELAY = XTC_SKEW_MAX + XTC_CENTRE;
  localparam int unsigned XTC_EQ_DELAY = (POSTEQ_TAPS - 1) / 2;
  localparam int unsigned XTC_REF_DEPTH = 2 * XTC_SKEW_MAX + XTC_EQ_DELAY;
  localparam int unsigned XTC_CROSS_CYCLES = 2;
  localparam int unsigned XTC_ALIGN_CYCLES = 6;
  localparam int unsigned XTC_PIPE_DEPTH = 8;
  localparam int unsigned XTC_LATENCY = XTC_MAIN_DELAY + XTC_PIPE_DEPTH;
  localparam int unsigned XTC_STORE_DEPTH = 32;
  localparam int unsigned POSTEQ_STORE_DEPTH_XTC = 64;
  localparam int unsigned XTC_COEF_W = 16;
  localparam int unsigned XTC_COEF_FRAC = 14;
  localparam int unsigned XTC_TAP_SLOTS = 8;
  localparam int unsigned XTC_TAP_IDX_W = $clog2(XTC_TAP_SLOTS);
  localparam int unsigned XTC_NEIGHBOUR_IDX_W = $clog2(XTC_NEIGHBOURS);

  // framing and stream
  localparam int unsigned BEAT_BITS = 16;
  localparam int unsigned TDATA_W = 128;
  localparam int unsigned TUSER_W = 5;
  localparam int unsigned SYNC_W = 32;
  localparam int unsigned FRAME_BEATS_W = 8;
  localparam int unsigned FRAME_BEATS_MIN = 32;
  localparam int unsigned FRAME_BEATS_MAX = 128;
  localparam int unsigned OUTBUF_DEPTH = 256;
  localparam int unsigned OUTBUF_ADDR_W = $clog2(OUTBUF_DEPTH);

  // register interface
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned COUNT_W = 32;

  typedef logic [ADC_W-1:0] adc_sample_t;
  typedef adc_sample_t [ADC_LANES-1:0] adc_pair_t;
  typedef logic [PEQ_COEF_W-1:0] peq_coef_t;
  typedef logic [POSTEQ_COEF_W-1:0] posteq_coef_t;
  typedef logic [XTC_COEF_W-1:0] xtc_coef_t;
  typedef logic [LLR_W-1:0] llr_t;

  typedef enum logic {
    MODE_4X = 1'b0,
    MODE_8X = 1'b1
  } osr_mode_e;

  typedef enum logic [1:0] {
    SYNC_SEARCH   = 2'd0,
    SYNC_LOCKED   = 2'd1,
    SYNC_FLYWHEEL = 2'd2,
    SYNC_LOST     = 2'd3
  } sync_state_e;

  // tuser bit positions
  typedef enum int unsigned {
    TUSER_FRAME_START = 0,
    TUSER_SLIP        = 1,
    TUSER_UNSYNC      = 2,
    TUSER_TRUNCATED   = 3,
    TUSER_OVERFLOW    = 4
  } tuser_bit_e;

  // loop holds from front-end control and pre-equalizer
  typedef struct packed {
    logic defect;
    logic settle;
  } hold_t;

  // pre-equalized lanes, lane 0 earlier, lane 1 unused at 8x
  typedef struct packed {
    logic valid;
    logic defect;
    osr_mode_e mode;
    logic [ADC_LANES-1:0][PEQ_W-1:0] sample;
  } peq_lanes_t;

  // lanes and loop state a beam shows its neighbours' cancellers
  typedef struct packed {
    peq_lanes_t lanes;
    logic run;
    logic phase_lock;
    logic settle;
  } xtc_neighbour_t;

  // one interpolated sample per strobe
  typedef struct packed {
    logic valid;
    logic defect;
    logic [STB_W-1:0] sample;
  } strobe_t;

  // post-equalized sample per strobe
  typedef struct packed {
    logic valid;
    logic defect;
    logic [EQ_W-1:0] sample;
  } eq_sample_t;

  // tentative decision at depth 8, one per strobe in order
  typedef struct packed {
    logic valid;
    logic bit_value;
  } tentative_t;

  // detected bit with soft output, one per strobe
  typedef struct packed {
    logic valid;
    logic bit_value;
    llr_t llr;
    logic erasure;
    logic defect;
  } soft_bit_t;

  // packed beat towards the output buffer
  typedef struct packed {
    logic valid;
    logic last;
    logic [TUSER_W-1:0] user;
    logic [TDATA_W-1:0] data;
  } beat_t;

  // pre-equalizer coefficient port from the register bank
  typedef struct packed {
    logic write;
    logic [PEQ_TAP_IDX_W-1:0] index;
    peq_coef_t value;
  } peq_coef_write_t;

  // swap command with optional cutoff change
  typedef struct packed {
    logic request;
    logic [CUTOFF_W-1:0] cutoff;
  } peq_swap_t;

  // front-end control settings
  typedef struct packed {
    logic gain_en;
    logic offset_en;
    logic [7:0] agc_target;
    logic [3:0] gain_acq_shift;
    logic [3:0] gain_trk_shift;
    logic [3:0] offset_acq_shift;
    logic [3:0] offset_trk_shift;
    logic [2:0] loop_decim;
    logic [3:0] attack_shift;
    logic [3:0] decay_shift;
    logic [7:0] lock_window;
    logic [7:0] dropout_thr;
    logic [3:0] dropout_hyst;
    logic [2:0] dropout_win_shift;
    logic [7:0] offtrack_thr;
    logic [3:0] offtrack_hyst;
    logic [7:0] centre_win;
    logic [7:0] drift_win;
    logic [7:0] drift_hold_limit;
    logic [3:0] defect_mask;
    logic [3:0] snap_shift;
    logic [3:0] slow_avg_shift;
    logic [7:0] quiet_set;
    logic [7:0] quiet_clear;
  } fe_cfg_t;

  typedef struct packed {
    logic [GAIN_W-1:0]   gain_init;
    logic [OFFSET_W-1:0] offset_init;
  } fe_beam_cfg_t;

  typedef struct packed {
    logic [GAIN_W-1:0] gain_code;
    logic [OFFSET_W-1:0] offset_code;
    logic gain_lock;
    logic offset_lock;
    logic dropout;
    logic offtrack;
    logic defect;
    logic defect_start;
    logic drift_disable;
  } fe_status_t;

  // pre-equalizer settings
  typedef struct packed {
    logic [5:0] afe_latency;
    logic [9:0] settle_span;
  } peq_cfg_t;

  typedef struct packed {
    logic bank;
    osr_mode_e mode;
    logic swap_pending;
    logic [CUTOFF_W-1:0] cutoff;
  } peq_status_t;

  // timing loop settings
  typedef struct packed {
    logic timing_en;
    logic fd_en;
    logic [7:0] exp_phase;
    logic [7:0] pd_amp_thr;
    logic [4:0] kp_acq_shift;
    logic [4:0] kp_trk_shift;
    logic [4:0] ki_acq_shift;
    logic [4:0] ki_trk_shift;
    logic [3:0] fd_win_shift;
    logic [7:0] fd_lock_thr;
    logic [7:0] ph_lock_thr;
    logic [3:0] favg_shift;
    logic [7:0] ph_exit_thr;
    logic [3:0] ph_exit_shift;
    logic [7:0] fd_grid_thr;
    logic [5:0] reacq_level;
    logic reacq_confirm;
    logic settle_en;
    logic [3:0] settle_shift;
    logic [7:0] settle_thr;
  } timing_cfg_t;

  // head frequency settings and status of nrc_rdc4
  typedef struct packed {
    logic aid_en;
    logic [3:0] step_shift;
    logic [3:0] confirm_frames;
    logic [7:0] window;
    logic [7:0] aided_limit;
    logic [2:0][2:0] block;
    logic [1:0] shots;
    logic [4:0] shot_results;
    logic [3:0] win_shift;
  } hf_cfg_t;

  typedef struct packed {
    logic valid;
    logic confirmed;
    logic [1:0] shot;
    logic [MAX_BEAMS-1:0] confirmed_set;
    logic [MAX_BEAMS-1:0] shared_set;
    logic [MAX_BEAMS-1:0] alone_set;
    logic [FREQ_W-1:0] freq;
    logic [FREQ_W-1:0] shared_freq;
  } hf_status_t;

  // one beam's framing events for the head frequency
  typedef struct packed {
    logic active;
    logic strobe;
    logic mark;
    logic lost;
  } hf_frame_t;

  typedef struct packed {
    logic [FREQ_W-1:0] freq;
    logic [FREQ_W-1:0] freq_avg;
    logic freq_lock;
    logic phase_lock;
    logic coasting;
  } timing_status_t;

  // phase detector error for the quality monitor
  typedef struct packed {
    logic valid;
    logic [11:0] error;
  } phase_error_t;

  // post-equalizer settings
  typedef struct packed {
    logic lms_en;
    logic [4:0] mu_shift;
    logic [4:0] leak_shift;
    posteq_coef_t [POSTEQ_TAPS-1:0] coef_init;
  } lms_cfg_t;

  // lms error of one strobe, level from the tentative decisions less the sample
  localparam int unsigned LMS_ERR_W = 10;

  typedef struct packed {
    logic valid;
    logic signed [LMS_ERR_W-1:0] value;
  } lms_error_t;

  // crosstalk canceller settings, neighbour 0 is the beam below, 1 the beam above
  typedef struct packed {
    logic subtract;
    logic adapt;
    logic [4:0] mu_shift;
    logic [4:0] leak_shift;
    logic [XTC_NEIGHBOURS-1:0][XTC_SKEW_W-1:0] skew;
  } xtc_cfg_t;

  typedef struct packed {
    logic write;
    logic [XTC_NEIGHBOUR_IDX_W-1:0] neighbour;
    logic [XTC_TAP_IDX_W-1:0] index;
    xtc_coef_t value;
  } xtc_tap_write_t;

  typedef struct packed {
    logic [XTC_NEIGHBOURS-1:0] present;
    logic [XTC_NEIGHBOURS-1:0] clear;
  } xtc_status_t;

  // detector target
  typedef struct packed {
    logic [TARGET_TAP_W-1:0] tap_a;
    logic [TARGET_TAP_W-1:0] tap_b;
    logic [TARGET_TAP_W-1:0] tap_c;
    logic five_tap;
    logic min_run3;
  } target_cfg_t;

  // soft output settings
  typedef struct packed {
    logic [3:0] llr_scale;
    logic [5:0] guard_pre;
    logic [5:0] guard_post;
    logic [3:0] fade_rise;
    logic [5:0] fade_level;
  } sova_cfg_t;

  // framing settings
  typedef struct packed {
    logic enable;
    logic [SYNC_W-1:0] sync_pattern;
    logic [SYNC_W-1:0] sync_mask;
    logic [5:0] sync_len;
    logic [3:0] err_tol;
    logic [FRAME_BEATS_W-1:0] frame_beats;
    logic [2:0] window;
    logic [3:0] loss_limit;
  } frame_cfg_t;

  typedef struct packed {
    sync_state_e state;
    logic sync_found;
    logic sync_missed;
    logic sync_lost;
    logic realign;
    logic slip;
    logic window_mark;
    logic miss_counted;
    logic [4:0] dropped_bits;
  } frame_status_t;

  typedef struct packed {
    logic overflow;
    logic lost_beat;
    logic [OUTBUF_ADDR_W:0] level;
  } outbuf_status_t;

endpackage
