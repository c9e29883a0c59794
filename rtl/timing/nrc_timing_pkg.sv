// each of the three modules uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
package nrc_timing_pkg;

  import nrc_pkg::*;

  // nco grid constants in nco lsb
  localparam int unsigned NCO_ONE = 1 << NCO_FRAC;
  localparam int unsigned NCO_NOMINAL = 4 << NCO_FRAC;
  localparam int CORR_MAX = (1 << (NCO_FRAC - 1)) - 1;
  localparam int CORR_MIN = -(1 << (NCO_FRAC - 1));

  // interpolator
  localparam int unsigned INTERP_LATENCY = 12;
  localparam int unsigned INV24_COEF = 10923;
  localparam int unsigned INV24_SHIFT = 18;

  // timing loop
  localparam int unsigned ACC_W = 32;
  localparam int unsigned ACC_FRAC = 12;
  localparam int unsigned FD_SUM_W = 42;
  localparam int unsigned FD_CLEAN_WINDOWS = 4;
  localparam int unsigned PULL_IN_RANGE = 1 << 18;
  localparam int unsigned LOCK_ENTRY_SHIFT = 5;
  localparam int unsigned LOCK_EXIT_SHIFT_MIN = 5;
  localparam int unsigned LOCK_EXIT_SHIFT_MAX = 10;
  localparam int unsigned LOCK_COUNT_W = LOCK_EXIT_SHIFT_MAX;
  localparam int unsigned EST_PHASE_W = 38;
  localparam int unsigned EST_COUNT_W = 16;
  localparam int unsigned EST_FIRST_SHIFT = 6;
  localparam int unsigned EST_SETTLED = 64;
  localparam int unsigned DEFECT_TAIL = 32;
  localparam int unsigned TIMING_LOOP_LATENCY = 11;
  localparam int unsigned FD_STEP_W = NCO_FRAC;
  localparam int unsigned GRID_W = NCO_W + 3;

  // head frequency of nrc_rdc4: window clamp and settle test units in integrator lsb
  localparam int unsigned HF_WINDOW_SHIFT = ACC_FRAC + 8;
  localparam int unsigned SETTLE_THR_SHIFT = ACC_FRAC + 8;

  // phasor pull-in of nrc_rdc4: shot fields, block sums, terms and window sums
  localparam int unsigned HF_BLOCK_W = 3;
  localparam int unsigned HF_WINDOW_W = 4;
  localparam int unsigned HF_BLOCK_MIN = 2;
  localparam int unsigned HF_WINDOW_MAX = 12;
  localparam int unsigned PH_ACC_W = 18;
  localparam int unsigned PH_BLOCK_W = 12;
  localparam int unsigned PH_TERM_W = 23;
  localparam int unsigned PH_SUM_W = 33;
  localparam int unsigned PH_INDEX_LSB = NCO_FRAC - 5;
  localparam int unsigned PH_INDEX_W = 7;

  typedef struct packed {
    logic valid;
    logic base;
    logic [MU_W-1:0] mu;
  } nco_strobe_t;

  typedef enum logic [1:0] {
    LOOP_PULL_IN = 2'd0,
    LOOP_ACQUIRE = 2'd1,
    LOOP_TRACK   = 2'd2
  } loop_state_e;

  // one beam's timing loop to the head frequency unit
  typedef struct packed {
    logic pull_in;
    logic held;
    logic at_edge;
    loop_state_e state;
    logic result;
    logic result_good;
    logic signed [FD_STEP_W-1:0] step;
    logic signed [ACC_W-1:0] acc;
    logic phasor;
    logic signed [PH_SUM_W-1:0] phasor_re;
    logic signed [PH_SUM_W-1:0] phasor_im;
  } hf_beam_t;

  // head frequency unit to one beam's timing loop
  typedef struct packed {
    logic aid;
    logic valid;
    logic member;
    logic restart;
    logic signed [ACC_W-1:0] freq;
    logic signed [ACC_W-1:0] low;
    logic signed [ACC_W-1:0] high;
    logic signed [ACC_W-1:0] shared;
    logic pull;
    logic start;
    logic [HF_BLOCK_W-1:0] block;
    logic [HF_WINDOW_W-1:0] window;
  } hf_aid_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
