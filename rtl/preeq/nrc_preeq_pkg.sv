package nrc_preeq_pkg;

  import nrc_pkg::*;

  // generator and tree sizes
  localparam int unsigned PEQ_GENS = 2 * PEQ_TAPS_4X;
  localparam int unsigned BOOTH_DIGITS = ADC_W / 2;
  localparam int unsigned PP_W = PEQ_COEF_W + 1;
  localparam int unsigned PEQ_ACC_W = 23;
  localparam int unsigned TREE_ROWS = PEQ_TAPS_4X * (BOOTH_DIGITS + 1) + 1;
  localparam int unsigned TREE_MID_ROWS = 8;
  localparam int unsigned PEQ_HIST = PEQ_TAPS - ADC_LANES;
  localparam int unsigned PEQ_SAT_W = PEQ_ACC_W - PEQ_COEF_FRAC;

  localparam logic [PEQ_ACC_W-1:0] PEQ_ROUND = PEQ_ACC_W'(1) << (PEQ_COEF_FRAC - 1);
  localparam peq_coef_t PEQ_UNITY = peq_coef_t'(1) << PEQ_COEF_FRAC;

  typedef logic [PEQ_ACC_W-1:0] peq_acc_t;

  // one generator's partial products, each inverted when its digit is negative
  typedef struct packed {
    logic [BOOTH_DIGITS-1:0][PP_W-1:0] row;
    logic [BOOTH_DIGITS-1:0] negate;
  } booth_pp_t;

  // rows left after one level of 3:2 compressors
  function automatic int unsigned csa_next(int unsigned rows);
    return (rows / 3) * 2 + rows % 3;
  endfunction

  function automatic int unsigned csa_rows(int unsigned rows, int unsigned levels);
    int unsigned count = rows;
    for (int unsigned level = 0; level < levels; level++) count = csa_next(count);
    return count;
  endfunction

  function automatic int unsigned csa_levels(int unsigned rows, int unsigned target);
    int unsigned count = rows;
    int unsigned levels = 0;
    while (count > target) begin
      count  = csa_next(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

endpackage
