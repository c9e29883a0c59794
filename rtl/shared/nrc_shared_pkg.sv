// constants serve the monitor and the sequencer, each uses a part
/* verilator lint_off UNUSEDPARAM */
package nrc_shared_pkg;

  import nrc_pkg::*;

  // quality monitor
  localparam int unsigned QM_SELECT_W = 3;
  localparam int unsigned QM_SHIFT_W = 4;
  localparam int unsigned QM_JITTER_W = 16;
  localparam int unsigned QM_HIST_BINS = 64;
  localparam int unsigned QM_HIST_BIN_W = $clog2(QM_HIST_BINS);
  localparam int unsigned QM_HIST_W = 24;
  localparam int unsigned QM_COUNT_W = 32;
  localparam int unsigned QM_SYNC_LEN_W = 6;
  localparam int unsigned QM_ERROR_W = 12;
  localparam int unsigned QM_ACC_W = 38;
  localparam int unsigned QM_ROOT_W = 20;
  localparam int unsigned QM_RADICAND_W = 2 * QM_ROOT_W;
  localparam int unsigned QM_CROSS_W = 16;
  localparam int unsigned QM_DONE_DELAY = 26;

  // test pattern
  localparam int unsigned PATTERN_LFSR_W = 7;
  localparam logic [PATTERN_LFSR_W-1:0] PATTERN_SEED = 7'h7E;
  localparam int unsigned EVENT_GAP = 8;

  // calibration sequencer
  localparam int unsigned CAL_TMO_W = 16;
  localparam int unsigned CAL_RETRY_W = 4;
  localparam int unsigned CAL_STEP_W = 3;
  localparam int unsigned PRESETS = 8;
  localparam int unsigned PRESET_INDEX_W = $clog2(PRESETS);
  localparam int unsigned PRESET_WORD_W = 6;
  localparam int unsigned PRESET_CUTOFF_WORD = 36;
  localparam int unsigned CUTOFF_CODES = 1 << CUTOFF_W;
  localparam int unsigned CAL_POINT_W = PRESET_INDEX_W + CUTOFF_W;
  localparam int unsigned CAL_FLUSH_CYCLES = 4;
  localparam int unsigned CAL_SWAP_TIMEOUT = 127;

  typedef enum logic [CAL_STEP_W-1:0] {
    CAL_STEP_IDLE   = 3'd0,
    CAL_STEP_GAIN   = 3'd1,
    CAL_STEP_OFFSET = 3'd2,
    CAL_STEP_FREQ   = 3'd3,
    CAL_STEP_PHASE  = 3'd4,
    CAL_STEP_LMS    = 3'd5,
    CAL_STEP_SWEEP  = 3'd6
  } cal_step_e;

  typedef struct packed {
    logic busy;
    logic done;
    logic invalid;
  } qm_status_t;

  typedef struct packed {
    logic acquire;
    logic sweep;
    logic [MAX_BEAMS-1:0] beam_mask;
  } cal_ctrl_t;

  typedef struct packed {
    logic [CAL_TMO_W-1:0] tmo_gain;
    logic [CAL_TMO_W-1:0] tmo_offset;
    logic [CAL_TMO_W-1:0] tmo_freq;
    logic [CAL_TMO_W-1:0] tmo_phase;
    logic [CAL_TMO_W-1:0] tmo_lms;
    logic [CAL_TMO_W-1:0] tmo_measure;
    logic [CAL_TMO_W-1:0] settle;
    logic [PRESETS-1:0] preset_mask;
    logic [CUTOFF_CODES-1:0] cutoff_mask;
    logic [CAL_RETRY_W-1:0] retries;
  } cal_cfg_t;

  typedef struct packed {
    logic gain_en;
    logic offset_en;
    logic timing_en;
    logic fd_en;
    logic lms_en;
  } cal_loop_en_t;

  // canceller enables of one beam, owned while the sequencer runs
  typedef struct packed {
    logic subtract;
    logic adapt;
  } cal_xtc_en_t;

  typedef struct packed {
    logic busy;
    logic done;
    logic fail;
    cal_step_e step;
    logic [MAX_BEAMS-1:0] failed;
  } cal_status_t;

  typedef struct packed {
    logic [QM_JITTER_W-1:0] jitter;
    logic [CUTOFF_W-1:0] cutoff;
    cal_step_e failed_step;
    logic valid;
    logic [PRESET_INDEX_W-1:0] preset;
  } cal_result_t;

  // register bank side of the shared units
  typedef struct packed {
    logic cal_start;
    logic cal_abort;
    cal_ctrl_t cal_ctrl;
    cal_cfg_t cal_cfg;
    logic qm_start;
    logic [QM_SELECT_W-1:0] qm_select;
    logic [QM_SHIFT_W-1:0] qm_shift;
    logic qm_pattern_en;
    logic [QM_HIST_BIN_W-1:0] qm_hist_bin;
    peq_coef_t preset_coef;
    logic [CUTOFF_W-1:0] preset_cutoff;
  } shared_settings_t;

  typedef struct packed {
    cal_status_t cal_status;
    cal_result_t [MAX_BEAMS-1:0] cal_result;
    qm_status_t qm_status;
    logic [QM_JITTER_W-1:0] qm_jitter;
    logic [QM_HIST_W-1:0] qm_hist_count;
    logic [QM_COUNT_W-1:0] qm_bits;
    logic [QM_COUNT_W-1:0] qm_bit_errors;
    logic [QM_COUNT_W-1:0] qm_error_events;
    logic [PRESET_INDEX_W-1:0] preset_index;
    logic [PEQ_TAP_IDX_W-1:0] coef_index;
  } shared_status_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
