// constants shared by the Viterbi and soft-output modules
/* verilator lint_off UNUSEDPARAM */
package nrc_detect_pkg;

  import nrc_pkg::*;

  // trellis
  localparam int unsigned NUM_STATES = 10;
  localparam int unsigned STATE_W = 4;
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned NUM_PAIRS = 3;
  localparam int unsigned NUM_BRANCHES = 16;
  localparam int unsigned NUM_TAPS = 5;

  // latency
  localparam int unsigned PATH_DEPTH = 48;
  localparam int unsigned PIPE_DEPTH = 15;
  localparam int unsigned DETECT_LATENCY = PATH_DEPTH + PIPE_DEPTH + 1;
  localparam int unsigned TENT_MEM_DEPTH = TENTATIVE_DEPTH + 2;
  localparam int unsigned PATH_STEP_FILL = PATH_DEPTH / 2 - 1;
  localparam int unsigned TENT_STEP_FILL = TENTATIVE_DEPTH / 2;

  // metrics
  localparam int unsigned LEVEL_W = 10;
  localparam int unsigned ERR_W = 10;
  localparam int unsigned ERR_CLIP = 63;
  localparam int unsigned MAG_W = 6;
  localparam int unsigned BM_SHIFT = 3;
  localparam int unsigned BM_W = 9;
  localparam int unsigned BM4_W = 10;
  localparam int unsigned DBM_W = 11;
  localparam int unsigned PM_W = 14;
  localparam int unsigned SPREAD_MAX = 3968;

  // reliabilities and output
  localparam int unsigned REL_W = 8;
  localparam logic [REL_W-1:0] REL_MAX = '1;
  localparam int unsigned LLR_PROD_W = REL_W + 4;
  localparam int unsigned LLR_SHIFT = 4;
  localparam int unsigned GUARD_MAX = 63;
  localparam int unsigned DEFECT_HIST = DETECT_LATENCY + GUARD_MAX + 1;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);

  typedef logic [PM_W-1:0] pm_t;
  typedef logic [STATE_W-1:0] state_index_t;
  typedef logic [REL_W-1:0] rel_t;

  // one radix-4 step, diff[s][pair] is the higher slot candidate minus the lower one
  typedef struct packed {
    logic valid;
    logic [NUM_STATES-1:0][1:0] decision;
    logic [NUM_STATES-1:0][NUM_PAIRS-1:0][PM_W-1:0] diff;
  } acs_step_t;

  typedef struct packed {
    logic valid;
    state_index_t index;
  } best_state_t;

  // state bits, oldest bit first
  localparam logic [STATE_W-1:0] STATE_VALUE[NUM_STATES] = '{
      4'b0000,
      4'b0001,
      4'b0011,
      4'b0110,
      4'b0111,
      4'b1000,
      4'b1001,
      4'b1100,
      4'b1110,
      4'b1111
  };

  localparam int unsigned PRED[NUM_STATES][NUM_SLOTS] = '{
      '{0, 5, 7},
      '{0, 5, 7},
      '{0, 5, 7},
      '{1, 6, 0},
      '{1, 6, 0},
      '{3, 8, 0},
      '{3, 8, 0},
      '{2, 4, 9},
      '{2, 4, 9},
      '{2, 4, 9}
  };

  localparam logic [NUM_SLOTS-1:0] SLOT_EXISTS[NUM_STATES] = '{
      3'b111,
      3'b111,
      3'b111,
      3'b011,
      3'b011,
      3'b011,
      3'b011,
      3'b111,
      3'b111,
      3'b111
  };

  // slots removed by minimum run 3, including every slot of states 0110 and 1001
  localparam logic [NUM_SLOTS-1:0] SLOT_RUN3_OFF[NUM_STATES] = '{
      3'b000,
      3'b000,
      3'b100,
      3'b111,
      3'b010,
      3'b001,
      3'b111,
      3'b001,
      3'b000,
      3'b000
  };

  localparam logic [NUM_STATES-1:0] STATE_RUN3_OFF = 10'b00_0100_1000;

  localparam logic [4:0] BRANCH_PATTERN[NUM_BRANCHES] = '{
      5'b00000,
      5'b00001,
      5'b00011,
      5'b00110,
      5'b00111,
      5'b01100,
      5'b01110,
      5'b01111,
      5'b10000,
      5'b10001,
      5'b10011,
      5'b11000,
      5'b11001,
      5'b11100,
      5'b11110,
      5'b11111
  };

  // slot pairs (lower, higher)
  localparam int unsigned PAIR_LOW[NUM_PAIRS] = '{0, 0, 1};
  localparam int unsigned PAIR_HIGH[NUM_PAIRS] = '{1, 2, 2};

  function automatic int unsigned branch_index(logic [4:0] pattern);
    int unsigned index = 0;
    for (int unsigned b = 0; b < NUM_BRANCHES; b++) begin
      if (BRANCH_PATTERN[b] == pattern) index = b;
    end
    return index;
  endfunction

  // only the low bits of the integer index arguments are used
  /* verilator lint_off UNUSEDSIGNAL */

  // branch seen by the first strobe of a step
  function automatic int unsigned first_branch(int unsigned state, int unsigned slot);
    return branch_index({STATE_VALUE[PRED[state][slot]], STATE_VALUE[state][1]});
  endfunction

  // branch seen by the second strobe of a step
  function automatic int unsigned second_branch(int unsigned state, int unsigned slot);
    return branch_index({STATE_VALUE[PRED[state][slot]][2:0], STATE_VALUE[state][1:0]});
  endfunction

  function automatic logic [NUM_SLOTS-1:0] slot_enable(int unsigned state, logic min_run3);
    return SLOT_EXISTS[state] & ~(min_run3 ? SLOT_RUN3_OFF[state] : '0);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [NUM_STATES-1:0] state_enable(logic min_run3);
    return min_run3 ? ~STATE_RUN3_OFF : '1;
  endfunction

endpackage
