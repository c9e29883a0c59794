`include "nrc_assert.svh"

module nrc_timing
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // reacq_level is read by the beam, the defect flag is taken from hold_i, and only the strobe
    // flag counts towards the window
    input  timing_cfg_t                 cfg_i,
    input  hold_t                       hold_i,
    input  peq_lanes_t                  lanes_i,
    input  logic           [ NCO_W-1:0] remainder_i,
    input  nco_strobe_t                 strobe_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed    [FREQ_W-1:0] freq_o,
    output logic signed    [ NCO_W-1:0] corr_o,
    output timing_status_t              status_o,
    output phase_error_t                phase_error_o
);

  localparam int unsigned GRID_W = NCO_W + 3;
  localparam int unsigned GRIDS = 4;
  localparam int unsigned PAIRS = 2;
  localparam int unsigned TAUS = 8;
  localparam int unsigned D_W = PEQ_W + 6;
  localparam int unsigned SWING_W = PEQ_W + 2;
  localparam int unsigned TAU_STEP = NCO_FRAC - 3;
  localparam int unsigned EXP_SHIFT = NCO_FRAC - 6;
  localparam int unsigned INC_W = NCO_W + ACC_FRAC;
  localparam int unsigned ACC_SUM_W = INC_W + 1;
  localparam int unsigned WIN_W = 16;
  localparam int unsigned FD_STEP_W = NCO_FRAC;
  localparam int unsigned PH_THR_SHIFT = NCO_FRAC - 7;
  localparam int unsigned FD_THR_SHIFT = 8;
  localparam int unsigned RHO_W = NCO_W;
  localparam int unsigned FD_MIN_USED_SHIFT = 4;
  localparam int unsigned STREAK_W = $clog2(FD_CLEAN_WINDOWS + 1);
  localparam int unsigned SPAN_W = 4;
  localparam int unsigned AGE_W = $clog2(EST_SETTLED + 1);
  localparam int unsigned EST_SHIFTED_W = EST_PHASE_W + ACC_FRAC;
  localparam int unsigned TAIL_W = $clog2(2 * DEFECT_TAIL + 1);

  typedef logic signed [PEQ_W-1:0] sample_t;
  typedef logic signed [GRID_W-1:0] grid_t;

  logic clear;
  logic hold;
  logic [TAIL_W-1:0] tail_q;
  logic defect_hold;
  logic hold_q;

  assign clear = flush_i || !cfg_i.timing_en;
  assign defect_hold = hold_i.defect || tail_q != '0;
  assign hold = defect_hold || hold_i.settle;

  // period multiples, registered with the nco period
  logic signed [ACC_W-1:0] acc_q;
  grid_t [GRIDS-1:0] grid_q;
  grid_t half_q;
  grid_t half_less_period_q;
  grid_t freq_ext;
  grid_t grid_freq;

  assign freq_o = acc_q[ACC_W-1-:FREQ_W];
  assign freq_ext = GRID_W'(freq_o);

  // a flush puts the nco period back to nominal at once, and the grid must follow it
  assign grid_freq = flush_i ? '0 : freq_ext;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_q[0] <= '0;
      grid_q[1] <= GRID_W'(NCO_NOMINAL);
      grid_q[2] <= GRID_W'(2 * NCO_NOMINAL);
      grid_q[3] <= GRID_W'(3 * NCO_NOMINAL);
      half_q    <= GRID_W'(NCO_NOMINAL / 2);
      half_less_period_q <= -GRID_W'(NCO_NOMINAL / 2);
    end else begin
      grid_q[0] <= '0;
      grid_q[1] <= GRID_W'(NCO_NOMINAL) + grid_freq;
      grid_q[2] <= GRID_W'(2 * NCO_NOMINAL) + (grid_freq <<< 1);
      grid_q[3] <= GRID_W'(3 * NCO_NOMINAL) + (grid_freq <<< 1) + grid_freq;
      half_q    <= $signed(GRID_W'(NCO_NOMINAL / 2)) + (grid_freq >>> 1);
      half_less_period_q <= (grid_freq >>> 1) - grid_freq - $signed(GRID_W'(NCO_NOMINAL / 2));
    end
  end

  // phase detector, stage 1: crossing comparisons and grid sums
  sample_t prev_sample_q;
  logic prev_sample_ok_q;
  sample_t [PAIRS-1:0] pair_a, pair_b;
  logic [PAIRS-1:0] pair_cross;
  logic [PAIRS-1:0] pair_fall;
  logic [PAIRS-1:0][TAUS-1:0] pair_therm;

  assign pair_a[0] = prev_sample_q;
  assign pair_b[0] = lanes_i.sample[0];
  assign pair_a[1] = lanes_i.sample[0];
  assign pair_b[1] = lanes_i.sample[1];

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      logic falling, rising;
      logic signed [SWING_W-1:0] swing_fall, swing_rise;
      falling = !pair_a[p][PEQ_W-1] && pair_b[p][PEQ_W-1];
      rising = pair_a[p][PEQ_W-1] && !pair_b[p][PEQ_W-1];
      pair_fall[p] = falling;
      swing_fall = SWING_W'(pair_a[p]) - SWING_W'(pair_b[p]) - SWING_W'({1'b0, cfg_i.pd_amp_thr});
      swing_rise = SWING_W'(pair_b[p]) - SWING_W'(pair_a[p]) - SWING_W'({1'b0, cfg_i.pd_amp_thr});
      pair_cross[p] = (falling && !swing_fall[SWING_W-1]) || (rising && !swing_rise[SWING_W-1]);
      for (int i = 0; i < TAUS; i++) begin
        logic signed [D_W-1:0] d;
        d = D_W'(16 - (2 * i + 1)) * D_W'(pair_a[p]) + D_W'(2 * i + 1) * D_W'(pair_b[p]);
        pair_therm[p][i] = falling ? !d[D_W-1] : (d[D_W-1] || d == '0);
      end
    end
    if (!lanes_i.valid || !prev_sample_ok_q) pair_cross[0] = 1'b0;
    if (!lanes_i.valid || lanes_i.mode == MODE_8X) pair_cross[1] = 1'b0;
  end

  logic [PAIRS-1:0] pd1_cross_q;
  logic [PAIRS-1:0] pd1_fall_q;
  logic [PAIRS-1:0][TAUS-1:0] pd1_therm_q;
  grid_t [GRIDS-1:0] pd1_base_q;
  grid_t pd1_half_q;
  grid_t exp_offset;

  assign exp_offset = GRID_W'({cfg_i.exp_phase, EXP_SHIFT'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_sample_q    <= '0;
      prev_sample_ok_q <= 1'b0;
      pd1_cross_q      <= '0;
    end else begin
      if (clear) begin
        prev_sample_ok_q <= 1'b0;
      end else if (lanes_i.valid) begin
        prev_sample_q    <= (lanes_i.mode == MODE_4X) ? lanes_i.sample[1] : lanes_i.sample[0];
        prev_sample_ok_q <= 1'b1;
      end
      pd1_cross_q <= clear ? '0 : pair_cross;
    end
  end

  always_ff @(posedge clk_i) begin
    pd1_therm_q <= pair_therm;
    pd1_fall_q  <= pair_fall;
    pd1_half_q  <= half_q;
    for (int j = 0; j < GRIDS; j++) begin
      pd1_base_q[j] <= grid_q[j] - GRID_W'({1'b0, remainder_i}) - exp_offset;
    end
  end

  // phase detector, stage 2: nearest grid point
  logic pd_one_cross;
  logic pd_pair;
  logic [3:0] pd_f;
  grid_t pd_tau;
  grid_t [GRIDS-1:0] pd_err, pd_test;
  grid_t pd_err_sel;

  always_comb begin
    pd_one_cross = pd1_cross_q[0] ^ pd1_cross_q[1];
    pd_pair = pd1_cross_q[1];
    pd_f = '0;
    for (int i = 0; i < TAUS; i++) pd_f = pd_f + 4'(pd1_therm_q[pd_pair][i]);
    pd_tau = (GRID_W'(signed'({1'b0, pd_f})) <<< TAU_STEP) - (pd_pair ? '0 : GRID_W'(NCO_ONE));
    pd_err_sel = '0;
    for (int j = 0; j < GRIDS; j++) begin
      pd_err[j]  = pd1_base_q[j] + pd_tau;
      pd_test[j] = pd1_base_q[j] + pd_tau + pd1_half_q;
    end
    for (int j = GRIDS - 1; j >= 0; j--) begin
      if (!pd_test[j][GRID_W-1]) pd_err_sel = pd_err[j];
    end
  end

  logic pd_valid_q;
  logic pd_fall_q;
  logic signed [NCO_W-1:0] pd_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_valid_q <= 1'b0;
      pd_fall_q  <= 1'b0;
      pd_error_q <= '0;
    end else begin
      pd_valid_q <= !clear && pd_one_cross;
      pd_fall_q  <= pd1_fall_q[pd_pair];
      pd_error_q <= NCO_W'(pd_err_sel);
    end
  end

  assign phase_error_o.valid = pd_valid_q;
  assign phase_error_o.error = pd_error_q[NCO_W-1-:12];

  // loop state
  loop_state_e state_q, state_d;
  logic freq_lock, phase_lock;
  logic freq_lock_prev_q, phase_lock_prev_q;
  logic lock_restart;

  assign freq_lock = state_q != LOOP_PULL_IN;
  assign phase_lock = state_q == LOOP_TRACK;
  assign lock_restart = (freq_lock && !freq_lock_prev_q) || (phase_lock && !phase_lock_prev_q);

  // loop filter, stage 1: shifts and compares
  logic [4:0] kp_shift, ki_shift;
  logic signed [INC_W-1:0] lf_inc_q;
  logic signed [RHO_W-1:0] lf_rho_q;
  logic lf_valid_q, lf_good_q, lf_track_good_q, lf_rho_ok_q;
  logic [1:0][NCO_W-1:0] e_prev_q;
  logic [1:0] e_prev_ok_q;
  logic signed [NCO_W-1:0] e_prev;
  logic signed [RHO_W-1:0] rho_diff, rho_low, rho_high;
  grid_t rho_test_low, rho_test_high;
  logic signed [RHO_W-1:0] rho_wrapped;
  logic signed [NCO_W-1:0] entry_thr, exit_thr, grid_thr;

  assign kp_shift = phase_lock ? cfg_i.kp_trk_shift : cfg_i.kp_acq_shift;
  assign ki_shift = phase_lock ? cfg_i.ki_trk_shift : cfg_i.ki_acq_shift;

  // the residual is taken against the last crossing of the same direction, so a dc offset at the
  // slicer, which moves rising and falling crossings apart, cancels
  assign e_prev = e_prev_q[pd_fall_q];

  // run residual against the nearest whole number of periods, three-input sums only
  assign rho_diff = pd_error_q - e_prev;
  assign rho_low = pd_error_q - e_prev + RHO_W'(grid_q[1]);
  assign rho_high = pd_error_q - e_prev - RHO_W'(grid_q[1]);
  assign rho_test_low = GRID_W'(pd_error_q) - GRID_W'(e_prev) + half_q;
  assign rho_test_high = GRID_W'(pd_error_q) - GRID_W'(e_prev) + half_less_period_q;

  always_comb begin
    if (rho_test_low[GRID_W-1]) rho_wrapped = rho_low;
    else if (!rho_test_high[GRID_W-1]) rho_wrapped = rho_high;
    else rho_wrapped = rho_diff;
  end

  assign entry_thr = NCO_W'({cfg_i.ph_lock_thr, PH_THR_SHIFT'(0)});
  assign exit_thr  = NCO_W'({cfg_i.ph_exit_thr, PH_THR_SHIFT'(0)});
  assign grid_thr  = NCO_W'({cfg_i.fd_grid_thr, PH_THR_SHIFT'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lf_valid_q  <= 1'b0;
      lf_rho_ok_q <= 1'b0;
      lf_good_q   <= 1'b0;
      lf_track_good_q <= 1'b0;
      e_prev_q    <= '0;
      e_prev_ok_q <= '0;
    end else begin
      lf_valid_q <= !clear && pd_valid_q;
      lf_rho_ok_q <= !clear && pd_valid_q && e_prev_ok_q[pd_fall_q] && !hold;
      lf_good_q <= pd_error_q > -entry_thr && pd_error_q < entry_thr;
      lf_track_good_q <= pd_error_q > -exit_thr && pd_error_q < exit_thr;
      if (clear || hold) begin
        e_prev_ok_q <= '0;
      end else if (pd_valid_q) begin
        e_prev_q[pd_fall_q]    <= pd_error_q;
        e_prev_ok_q[pd_fall_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lf_inc_q <= (INC_W'(pd_error_q) <<< ACC_FRAC) >>> ki_shift;
    lf_rho_q <= rho_wrapped;
  end

  // loop filter, stage 2: correction and integrator
  logic signed [NCO_W-1:0] corr_q;
  logic signed [ACC_W-1:0] est_q, est_prev_q;
  logic [AGE_W-1:0] age_q;
  logic signed [ACC_W-1:0] coast;
  logic coast_start;
  logic signed [ACC_W-1:0] acc_d;
  logic signed [ACC_SUM_W-1:0] acc_sum;
  logic signed [FD_STEP_W-1:0] fd_step_q;
  logic fd_apply_q, fd_good_q;
  logic [LOCK_COUNT_W-1:0] lock_count_q, lock_count_d;
  logic [LOCK_COUNT_W-1:0] lock_ceiling, track_ceiling;
  logic [3:0] exit_shift;
  logic lock_pass, lock_at_ceiling, lock_enter;
  logic pd_update;
  logic pd_correct;
  logic signed [NCO_W-1:0] corr_shifted;

  assign pd_update = freq_lock && lf_valid_q && !hold;

  // the correction skips the second filter stage to keep a cycle of margin in the loop latency
  assign pd_correct = freq_lock && pd_valid_q && !hold && !clear;
  assign corr_shifted = pd_error_q >>> kp_shift;

  // the dropout flag can fall for a block inside a deep dropout, so the loop holds a little longer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (clear) tail_q <= '0;
    else if (hold_i.defect)
      tail_q <= (lanes_i.mode == MODE_8X) ? TAIL_W'(2 * DEFECT_TAIL) : TAIL_W'(DEFECT_TAIL);
    else if (tail_q != '0) tail_q <= tail_q - 1'b1;
  end

  // coast value, loaded once at the start of a hold
  assign coast = (age_q == AGE_W'(EST_SETTLED)) ? est_q : est_prev_q;
  assign coast_start = freq_lock && hold && !hold_q;

  localparam logic signed [ACC_SUM_W-1:0] ACC_SUM_MAX = (ACC_SUM_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [ACC_SUM_W-1:0] ACC_SUM_MIN = -(ACC_SUM_W'(1) <<< (ACC_W - 1));
  localparam logic signed [ACC_SUM_W-1:0] PULL_IN_MAX = ACC_SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam logic signed [ACC_SUM_W-1:0] PULL_IN_MIN = -PULL_IN_MAX;

  always_comb begin
    if (fd_apply_q) acc_sum = ACC_SUM_W'(acc_q) + (ACC_SUM_W'(fd_step_q) <<< ACC_FRAC);
    else acc_sum = ACC_SUM_W'(acc_q) + ACC_SUM_W'(lf_inc_q);
  end

  always_comb begin
    acc_d = acc_q;
    if (clear) acc_d = '0;
    else if (lock_restart) acc_d = acc_q;
    else if (coast_start) acc_d = coast;
    else if (hold) acc_d = acc_q;
    else if (fd_apply_q) begin
      // a step out of the pull-in range restarts from the nominal period, because past the range
      // the detector can measure the wrong sign and would hold the register at its edge
      if (acc_sum > PULL_IN_MAX || acc_sum < PULL_IN_MIN) acc_d = '0;
      else acc_d = ACC_W'(acc_sum);
    end else if (pd_update) begin
      if (acc_sum > ACC_SUM_MAX) acc_d = ACC_W'(ACC_SUM_MAX);
      else if (acc_sum < ACC_SUM_MIN) acc_d = ACC_W'(ACC_SUM_MIN);
      else acc_d = ACC_W'(acc_sum);
    end
  end

  // lock counter ceiling, 2^m - 1 with m fixed in ACQUIRE and set by ph_exit_shift in TRACK
  localparam logic [LOCK_COUNT_W-1:0] LOCK_ENTRY_MAX = LOCK_COUNT_W'((1 << LOCK_ENTRY_SHIFT) - 1);

  // the counter is LOCK_EXIT_SHIFT_MAX bits wide and a longer shift gives the same full mask, so
  // only the lower clamp is built
  always_comb begin
    exit_shift = cfg_i.ph_exit_shift;
    if (exit_shift < 4'(LOCK_EXIT_SHIFT_MIN)) exit_shift = 4'(LOCK_EXIT_SHIFT_MIN);
  end

  assign track_ceiling = ~({LOCK_COUNT_W{1'b1}} << exit_shift);
  assign lock_ceiling = phase_lock ? track_ceiling : LOCK_ENTRY_MAX;
  assign lock_pass = phase_lock ? lf_track_good_q : lf_good_q;

  // the error that takes the counter to the entry ceiling fills it to the TRACK ceiling instead,
  // because a loop that has just entered TRACK still settles from the acquisition gains
  assign lock_enter = state_q == LOOP_ACQUIRE && lf_good_q && lock_count_q >= LOCK_ENTRY_MAX - 1'b1;

  // the ceiling is a mask of low ones, so reaching it takes no comparator
  assign lock_at_ceiling = (lock_count_q & ~lock_ceiling) != '0 ||
      (lock_count_q & lock_ceiling) == lock_ceiling;

  always_comb begin
    lock_count_d = lock_count_q;
    if (clear || !freq_lock) lock_count_d = '0;
    else if (pd_update) begin
      if (lock_enter) lock_count_d = track_ceiling;
      else if (lock_pass) lock_count_d = lock_at_ceiling ? lock_ceiling : lock_count_q + 1'b1;
      else if (lock_count_q > LOCK_COUNT_W'(2)) lock_count_d = lock_count_q - LOCK_COUNT_W'(2);
      else lock_count_d = '0;
    end
  end

  always_comb begin
    state_d = state_q;
    if (clear) state_d = LOOP_PULL_IN;
    else if (!hold) begin
      case (state_q)
        LOOP_PULL_IN: if (!cfg_i.fd_en || (fd_apply_q && fd_good_q)) state_d = LOOP_ACQUIRE;
        LOOP_ACQUIRE: if (pd_update && lock_enter) state_d = LOOP_TRACK;
        LOOP_TRACK:
        if (pd_update && !lf_track_good_q && lock_count_q <= LOCK_COUNT_W'(2))
          state_d = LOOP_ACQUIRE;
        default: state_d = LOOP_PULL_IN;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q            <= '0;
      acc_q             <= '0;
      lock_count_q      <= '0;
      state_q           <= LOOP_PULL_IN;
      freq_lock_prev_q  <= 1'b0;
      phase_lock_prev_q <= 1'b0;
      hold_q            <= 1'b0;
    end else begin
      corr_q            <= pd_correct ? corr_shifted : '0;
      acc_q             <= acc_d;
      lock_count_q      <= lock_count_d;
      state_q           <= state_d;
      freq_lock_prev_q  <= freq_lock;
      phase_lock_prev_q <= phase_lock;
      hold_q            <= hold;
    end
  end

  assign corr_o = corr_q;

  // frequency detector
  logic signed [FD_SUM_W-1:0] fd_sum_q, fd_sum_d;
  logic signed [FD_SUM_W-1:0] fd_rho_add;
  logic signed [FD_SUM_W-1:0] fd_window_mean;
  logic [WIN_W-1:0] fd_win_q, fd_win_d;
  logic [WIN_W-1:0] fd_used_q, fd_used_d;
  logic [WIN_W-1:0] fd_off_q, fd_off_d;
  logic [WIN_W-1:0] fd_window, fd_cap;
  logic [STREAK_W-1:0] fd_streak_q, fd_streak_d;
  logic fd_enough, fd_clean, fd_rho_off, fd_lock;
  logic fd_count, fd_close;
  logic signed [FD_SUM_W-1:0] fd_thr;

  assign fd_count = !clear && state_q == LOOP_PULL_IN && !hold && strobe_i.valid;
  assign fd_window = WIN_W'(1) << cfg_i.fd_win_shift;
  assign fd_close = fd_count && fd_win_q == fd_window - 1'b1;
  assign fd_rho_add = (lf_rho_ok_q && !hold) ? FD_SUM_W'(lf_rho_q) : '0;
  assign fd_rho_off = lf_rho_ok_q && !(lf_rho_q > -grid_thr && lf_rho_q < grid_thr);
  // every residual spans two runs, so the sum holds the window drift twice
  assign fd_window_mean = fd_sum_q >>> ({1'b0, cfg_i.fd_win_shift} + 5'd1);
  assign fd_thr = FD_SUM_W'({cfg_i.fd_lock_thr, FD_THR_SHIFT'(0)});

  // clean window, as many crossings as data gives and most of them on the grid
  assign fd_cap = (fd_window >> 2) + (fd_window >> 3);
  assign fd_enough = fd_used_q != '0 && fd_used_q >= fd_window >> FD_MIN_USED_SHIFT;
  assign fd_clean = fd_enough && fd_used_q <= fd_cap && fd_off_q <= (fd_used_q >> 1);
  assign fd_lock = fd_clean && fd_streak_q >= STREAK_W'(FD_CLEAN_WINDOWS - 1) &&
      fd_window_mean > -fd_thr && fd_window_mean < fd_thr;

  always_comb begin
    fd_sum_d    = fd_sum_q;
    fd_win_d    = fd_win_q;
    fd_used_d   = fd_used_q;
    fd_off_d    = fd_off_q;
    fd_streak_d = fd_streak_q;
    if (clear || state_q != LOOP_PULL_IN) begin
      fd_sum_d    = '0;
      fd_win_d    = '0;
      fd_used_d   = '0;
      fd_off_d    = '0;
      fd_streak_d = '0;
    end else if (!hold) begin
      fd_sum_d = fd_close ? fd_rho_add : fd_sum_q + fd_rho_add;
      if (fd_close) fd_used_d = WIN_W'(lf_rho_ok_q);
      else if (lf_rho_ok_q && fd_used_q != '1) fd_used_d = fd_used_q + 1'b1;
      if (fd_close) fd_off_d = WIN_W'(fd_rho_off);
      else if (fd_rho_off && fd_off_q != '1) fd_off_d = fd_off_q + 1'b1;
      if (fd_close) fd_win_d = '0;
      else if (fd_count) fd_win_d = fd_win_q + 1'b1;
      if (fd_close && !fd_clean) fd_streak_d = '0;
      else if (fd_close && fd_streak_q != STREAK_W'(FD_CLEAN_WINDOWS))
        fd_streak_d = fd_streak_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fd_sum_q    <= '0;
      fd_win_q    <= '0;
      fd_used_q   <= '0;
      fd_off_q    <= '0;
      fd_streak_q <= '0;
      fd_apply_q  <= 1'b0;
      fd_good_q   <= 1'b0;
      fd_step_q   <= '0;
    end else begin
      fd_sum_q    <= fd_sum_d;
      fd_win_q    <= fd_win_d;
      fd_used_q   <= fd_used_d;
      fd_off_q    <= fd_off_d;
      fd_streak_q <= fd_streak_d;
      fd_apply_q  <= fd_close;
      fd_good_q   <= fd_close && fd_lock;
      if (fd_window_mean > FD_SUM_W'(CORR_MAX)) fd_step_q <= FD_STEP_W'(CORR_MAX);
      else if (fd_window_mean < FD_SUM_W'(CORR_MIN)) fd_step_q <= FD_STEP_W'(CORR_MIN);
      else fd_step_q <= FD_STEP_W'(fd_window_mean);
    end
  end

  // frequency estimate, nco strobe copies one cycle late
  logic [1:0] est_lanes_q;
  logic est_strobe_q, est_hold_q;
  logic [NCO_W-1:0] est_remainder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_lanes_q     <= '0;
      est_strobe_q    <= 1'b0;
      est_hold_q      <= 1'b0;
      est_remainder_q <= '0;
    end else begin
      if (!lanes_i.valid) est_lanes_q <= 2'd0;
      else est_lanes_q <= (lanes_i.mode == MODE_4X) ? 2'd2 : 2'd1;
      est_strobe_q    <= strobe_i.valid && !clear;
      est_hold_q      <= hold;
      est_remainder_q <= remainder_i;
    end
  end

  // span phase, four samples taken off per strobe
  typedef logic signed [EST_PHASE_W-1:0] phase_t;
  phase_t phase_q, phase_step, phase_origin, lane_advance;
  phase_t dev_q;
  logic [EST_COUNT_W-1:0] count_q;
  logic [SPAN_W-1:0] span_q, span_first, dev_shift_q;
  logic origin_q, dev_valid_q, span_end;
  logic signed [3:0] bit_advance;

  assign span_first = (cfg_i.favg_shift < SPAN_W'(EST_FIRST_SHIFT)) ? cfg_i.favg_shift :
      SPAN_W'(EST_FIRST_SHIFT);
  assign bit_advance = $signed({2'b00, est_lanes_q}) - (est_strobe_q ? 4'sd4 : 4'sd0);
  assign lane_advance = phase_t'(est_lanes_q) <<< NCO_FRAC;
  assign phase_step = phase_q + (phase_t'(bit_advance) <<< NCO_FRAC);
  assign phase_origin = lane_advance - phase_t'(NCO_NOMINAL) - phase_t'({1'b0, est_remainder_q});
  assign span_end = est_strobe_q && !est_hold_q && !origin_q &&
      count_q == EST_COUNT_W'(1) << span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      count_q     <= '0;
      span_q      <= SPAN_W'(EST_FIRST_SHIFT);
      origin_q    <= 1'b1;
      dev_q       <= '0;
      dev_shift_q <= '0;
      dev_valid_q <= 1'b0;
    end else if (clear || lock_restart) begin
      phase_q     <= '0;
      count_q     <= '0;
      span_q      <= span_first;
      origin_q    <= 1'b1;
      dev_valid_q <= 1'b0;
    end else begin
      dev_valid_q <= span_end;
      if (est_hold_q) begin
        origin_q <= 1'b1;
      end else if (est_strobe_q && origin_q) begin
        phase_q  <= phase_origin;
        count_q  <= EST_COUNT_W'(1);
        origin_q <= 1'b0;
      end else if (span_end) begin
        dev_q       <= phase_q + phase_t'({1'b0, est_remainder_q});
        dev_shift_q <= span_q;
        if (span_q < cfg_i.favg_shift) begin
          span_q  <= span_q + 1'b1;
          count_q <= count_q + 1'b1;
          phase_q <= phase_step;
        end else begin
          span_q  <= cfg_i.favg_shift;
          count_q <= EST_COUNT_W'(1);
          phase_q <= phase_origin;
        end
      end else if (est_strobe_q) begin
        count_q <= count_q + 1'b1;
        phase_q <= phase_step;
      end else if (!origin_q) begin
        phase_q <= phase_step;
      end
    end
  end

  // span mean in integrator units
  logic signed [EST_SHIFTED_W-1:0] est_shifted;
  logic signed [ACC_W-1:0] est_new;

  assign est_shifted = (EST_SHIFTED_W'(dev_q) <<< ACC_FRAC) >>> dev_shift_q;

  always_comb begin
    if (est_shifted > EST_SHIFTED_W'(ACC_SUM_MAX)) est_new = ACC_W'(ACC_SUM_MAX);
    else if (est_shifted < EST_SHIFTED_W'(ACC_SUM_MIN)) est_new = ACC_W'(ACC_SUM_MIN);
    else est_new = ACC_W'(est_shifted);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q      <= '0;
      est_prev_q <= '0;
      age_q      <= '0;
    end else if (clear) begin
      est_q      <= '0;
      est_prev_q <= '0;
      age_q      <= '0;
    end else if (lock_restart) begin
      est_q      <= acc_q;
      est_prev_q <= acc_q;
      age_q      <= '0;
    end else if (dev_valid_q) begin
      est_q      <= est_new;
      est_prev_q <= est_q;
      age_q      <= '0;
    end else if (est_strobe_q && !est_hold_q && age_q != AGE_W'(EST_SETTLED)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // status
  assign status_o.freq = freq_o;
  assign status_o.freq_avg = est_q[ACC_W-1-:FREQ_W];
  assign status_o.freq_lock = freq_lock;
  assign status_o.phase_lock = phase_lock;
  assign status_o.coasting = hold_q;

  // checks
  `NRC_ASSERT_KNOWN(a_corr_known, corr_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_freq_known, freq_o, clk_i, rst_ni)
  `NRC_ASSERT(a_no_corr_in_hold, hold |=> corr_o == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_freq_frozen_in_hold,
              (hold && (hold_q || !freq_lock) && !clear && !lock_restart) |=> $stable(acc_q),
              clk_i, rst_ni)
  `NRC_ASSERT(a_estimate_on_result_only,
              !(dev_valid_q || lock_restart || clear) |=> $stable(est_q), clk_i, rst_ni)
  `NRC_ASSERT(a_span_count_in_range, !origin_q |-> count_q <= EST_COUNT_W'(1) << span_q, clk_i,
              rst_ni)
  `NRC_ASSERT(a_streak_in_range, fd_streak_q <= STREAK_W'(FD_CLEAN_WINDOWS), clk_i, rst_ni)
  `NRC_ASSERT(
      a_pull_in_range,
      state_q == LOOP_PULL_IN |-> ACC_SUM_W'(acc_q) <= PULL_IN_MAX && ACC_SUM_W'(acc_q) >= PULL_IN_MIN,
      clk_i, rst_ni)
  `NRC_ASSERT(a_error_in_range,
              pd_one_cross |-> (pd_err_sel >= -pd1_half_q - 1 && pd_err_sel <= pd1_half_q + 1),
              clk_i, rst_ni)
  `NRC_ASSERT(a_grid_found, pd_one_cross |-> !pd_test[GRIDS-1][GRID_W-1], clk_i, rst_ni)
  `NRC_ASSERT(a_state_legal, state_q != 2'd3, clk_i, rst_ni)
  `NRC_ASSERT(a_pull_in_count_zero, state_q == LOOP_PULL_IN |-> lock_count_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_acquire_count_in_range, state_q == LOOP_ACQUIRE |-> lock_count_q < LOCK_ENTRY_MAX,
              clk_i, rst_ni)
  `NRC_ASSERT(a_track_count_in_range, state_q == LOOP_TRACK |-> lock_count_q != '0, clk_i, rst_ni)
  `NRC_ASSERT(a_count_rise_capped,
              lock_count_d > lock_count_q && !lock_enter |-> lock_count_d <= lock_ceiling, clk_i,
              rst_ni)
  `NRC_ASSERT(a_track_entered_full,
              state_q == LOOP_ACQUIRE && state_d == LOOP_TRACK |-> lock_count_d == track_ceiling,
              clk_i, rst_ni)
  `NRC_ASSERT(a_track_left_at_zero,
              state_q == LOOP_TRACK |=> state_q == LOOP_TRACK || lock_count_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_loop_frozen_in_hold, hold && !clear |=> $stable(state_q) && $stable(lock_count_q),
              clk_i, rst_ni)

`ifndef SYNTHESIS
  // runs of passing errors in ACQUIRE and of failing errors in TRACK, with the counter at their start
  logic [LOCK_ENTRY_SHIFT-1:0] check_pass_run_q;
  logic [LOCK_COUNT_W-1:0] check_pass_start_q;
  logic [LOCK_COUNT_W-1:0] check_fail_run_q;
  logic [LOCK_COUNT_W-1:0] check_fail_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_pass_run_q   <= '0;
      check_pass_start_q <= '0;
      check_fail_run_q   <= '0;
      check_fail_start_q <= '0;
    end else begin
      if (state_q != LOOP_ACQUIRE || state_d != LOOP_ACQUIRE || (pd_update && !lock_pass)) begin
        check_pass_run_q <= '0;
      end else if (pd_update) begin
        if (check_pass_run_q == '0) check_pass_start_q <= lock_count_q;
        check_pass_run_q <= check_pass_run_q + 1'b1;
      end
      if (state_q != LOOP_TRACK || state_d != LOOP_TRACK || (pd_update && lock_pass)) begin
        check_fail_run_q <= '0;
      end else if (pd_update) begin
        if (check_fail_run_q == '0) check_fail_start_q <= lock_count_q;
        check_fail_run_q <= check_fail_run_q + 1'b1;
      end
    end
  end

  // TRACK is entered by the (31 - c)-th passing error in a row and left by the ceil(c / 2)-th
  // failing error in a row, c being the counter before the first
  logic check_entry_ok, check_exit_ok;

  assign check_entry_ok = lock_count_q == check_pass_start_q + LOCK_COUNT_W'(check_pass_run_q) &&
      lock_count_q < LOCK_ENTRY_MAX;
  assign check_exit_ok = lock_count_q == check_fail_start_q - (check_fail_run_q << 1) &&
      (check_fail_run_q << 1) < check_fail_start_q;

  `NRC_ASSERT(a_entry_bound, check_pass_run_q != '0 |-> check_entry_ok, clk_i, rst_ni)
  `NRC_ASSERT(a_exit_bound, check_fail_run_q != '0 |-> check_exit_ok, clk_i, rst_ni)

  // coast value at the start of a hold, and the pull-in window kept through it
  logic signed [ACC_W-1:0] check_coast;
  logic [FD_SUM_W+3*WIN_W+STREAK_W-1:0] check_window;
  logic window_held;

  assign check_coast  = lock_restart ? acc_q : coast;
  assign check_window = {fd_sum_q, fd_win_q, fd_used_q, fd_off_q, fd_streak_q};
  assign window_held  = state_q == LOOP_PULL_IN && hold && !clear;

  `NRC_ASSERT(a_coast_loaded, coast_start && !clear |=> acc_q == $past(check_coast), clk_i, rst_ni)
  `NRC_ASSERT(a_window_frozen_in_hold, window_held |=> $stable(check_window), clk_i, rst_ni)
`endif

endmodule
