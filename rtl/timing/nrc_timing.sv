`include "nrc_assert.svh"

module nrc_timing
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter bit HF_EN = 1'b0
) (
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
    input  hf_aid_t                     hf_i,
    output logic signed    [FREQ_W-1:0] freq_o,
    output logic signed    [ NCO_W-1:0] corr_o,
    output timing_status_t              status_o,
    output phase_error_t                phase_error_o,
    output hf_beam_t                    hf_o
);

  localparam int unsigned GRIDS = 4;
  localparam int unsigned PAIRS = 2;
  localparam int unsigned TAUS = 8;
  localparam int unsigned D_W = PEQ_W + 6;
  localparam int unsigned SWING_W = PEQ_W + 2;
  localparam int unsigned TAU_STEP = NCO_FRAC - 3;
  localparam int unsigned EXP_SHIFT = NCO_FRAC - 6;
  localparam int unsigned INC_W = NCO_W + ACC_FRAC;
  localparam int unsigned ACC_SUM_W = INC_W + 1;
  localparam int unsigned PH_THR_SHIFT = NCO_FRAC - 7;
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
  logic pd1_after_q;
  logic last_cross_q;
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
      last_cross_q     <= 1'b0;
      pd1_cross_q      <= '0;
      pd1_after_q      <= 1'b0;
    end else begin
      if (clear) begin
        prev_sample_ok_q <= 1'b0;
        last_cross_q     <= 1'b0;
      end else if (lanes_i.valid) begin
        prev_sample_q    <= (lanes_i.mode == MODE_4X) ? lanes_i.sample[1] : lanes_i.sample[0];
        prev_sample_ok_q <= 1'b1;
        last_cross_q     <= (lanes_i.mode == MODE_4X) ? pair_cross[1] : pair_cross[0];
      end
      pd1_cross_q <= clear ? '0 : pair_cross;
      pd1_after_q <= last_cross_q;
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
    // a crossing one sample after a qualified one is a noise glitch of the same edge, and only
    // the first is used
    pd_one_cross = (pd1_cross_q[0] ^ pd1_cross_q[1]) && !(pd1_cross_q[0] && pd1_after_q);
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

  // loop state, head frequency orders and settle test
  loop_state_e state;
  logic freq_lock, phase_lock;
  logic lock_restart, pd_update;
  logic go_back, load, follow;
  logic clamp_moved;
  logic fd_apply, fd_good;
  logic signed [FD_STEP_W-1:0] fd_step;
  logic lf_valid_q, lf_good_q, lf_track_good_q;
  logic at_edge_q, at_edge_d;

  nrc_timing_lock u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .hold_i       (hold),
      .cfg_i        (cfg_i),
      .hf_i         (hf_i),
      .error_valid_i(lf_valid_q),
      .entry_pass_i (lf_good_q),
      .exit_pass_i  (lf_track_good_q),
      .result_i     (fd_apply),
      .result_good_i(fd_good),
      .acc_i        (acc_q),
      .clamp_moved_i(clamp_moved),
      .at_edge_i    (at_edge_q),
      .state_o      (state),
      .update_o     (pd_update),
      .restart_o    (lock_restart),
      .return_o     (go_back),
      .load_o       (load),
      .follow_o     (follow)
  );

  assign freq_lock  = state != LOOP_PULL_IN;
  assign phase_lock = state == LOOP_TRACK;

  // loop filter, stage 1: shifts and compares
  logic [4:0] kp_shift, ki_shift;
  logic signed [INC_W-1:0] lf_inc_q;
  logic signed [NCO_W-1:0] entry_thr, exit_thr;

  assign kp_shift  = phase_lock ? cfg_i.kp_trk_shift : cfg_i.kp_acq_shift;
  assign ki_shift  = phase_lock ? cfg_i.ki_trk_shift : cfg_i.ki_acq_shift;

  assign entry_thr = NCO_W'({cfg_i.ph_lock_thr, PH_THR_SHIFT'(0)});
  assign exit_thr  = NCO_W'({cfg_i.ph_exit_thr, PH_THR_SHIFT'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lf_valid_q      <= 1'b0;
      lf_good_q       <= 1'b0;
      lf_track_good_q <= 1'b0;
    end else begin
      lf_valid_q      <= !clear && pd_valid_q;
      lf_good_q       <= pd_error_q > -entry_thr && pd_error_q < entry_thr;
      lf_track_good_q <= pd_error_q > -exit_thr && pd_error_q < exit_thr;
    end
  end

  always_ff @(posedge clk_i) begin
    lf_inc_q <= (INC_W'(pd_error_q) <<< ACC_FRAC) >>> ki_shift;
  end

  // frequency detector
  nrc_timing_fd u_fd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .hold_i            (hold),
      .cfg_i             (cfg_i),
      .pull_in_i         (state == LOOP_PULL_IN),
      .mode_8x_i         (lanes_i.mode == MODE_8X),
      .strobe_i          (strobe_i.valid),
      .error_valid_i     (pd_valid_q),
      .error_fall_i      (pd_fall_q),
      .error_i           (pd_error_q),
      .period_i          (NCO_W'(grid_q[1])),
      .half_i            (half_q),
      .half_less_period_i(half_less_period_q),
      .result_o          (fd_apply),
      .result_good_o     (fd_good),
      .step_o            (fd_step)
  );

  // slow frequency average, restarted by a lock restart, a load or a clamp that moves acc
  logic avg_restart_q;
  logic [FREQ_W-1:0] freq_avg;
  logic signed [ACC_W-1:0] coast;

  nrc_timing_avg u_avg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .hold_i     (hold),
      .restart_i  (lock_restart || avg_restart_q),
      .cfg_i      (cfg_i),
      .lanes_i    (lanes_i),
      .strobe_i   (strobe_i.valid),
      .remainder_i(remainder_i),
      .acc_i      (acc_q),
      .freq_avg_o (freq_avg),
      .coast_o    (coast)
  );

  // loop filter, stage 2: correction and integrator
  logic signed [NCO_W-1:0] corr_q;
  logic coast_start;
  logic signed [ACC_W-1:0] acc_d;
  logic signed [ACC_SUM_W-1:0] acc_sum;
  logic signed [ACC_W-1:0] acc_update;
  logic pd_correct;
  logic signed [NCO_W-1:0] corr_shifted;

  // the correction skips the second filter stage to keep a cycle of margin in the loop latency
  assign pd_correct   = freq_lock && pd_valid_q && !hold && !clear;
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
  assign coast_start = freq_lock && hold && !hold_q;

  localparam logic signed [ACC_SUM_W-1:0] ACC_SUM_MAX = (ACC_SUM_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [ACC_SUM_W-1:0] ACC_SUM_MIN = -(ACC_SUM_W'(1) <<< (ACC_W - 1));
  localparam logic signed [ACC_SUM_W-1:0] PULL_IN_MAX = ACC_SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam logic signed [ACC_SUM_W-1:0] PULL_IN_MIN = -PULL_IN_MAX;

  always_comb begin
    if (fd_apply) acc_sum = ACC_SUM_W'(acc_q) + (ACC_SUM_W'(fd_step) <<< ACC_FRAC);
    else acc_sum = ACC_SUM_W'(acc_q) + ACC_SUM_W'(lf_inc_q);
  end

  // window clamp of an aided update, tested beside the sum as high - acc - inc < 0 and
  // acc + inc - low < 0, so the stage keeps one carry chain; high is tested first
  logic aided;
  logic signed [ACC_SUM_W:0] clamp_over, clamp_under;
  logic limit_high, limit_low, update_applied;
  logic acc_in_range, shared_in_range;

  assign aided = hf_i.aid && hf_i.valid;
  assign clamp_over = (ACC_SUM_W + 1)'(hf_i.high) - (ACC_SUM_W + 1)'(acc_q) -
      (ACC_SUM_W + 1)'(lf_inc_q);
  assign clamp_under = (ACC_SUM_W + 1)'(acc_q) + (ACC_SUM_W + 1)'(lf_inc_q) -
      (ACC_SUM_W + 1)'(hf_i.low);
  assign limit_high = aided && clamp_over[ACC_SUM_W];
  assign limit_low = aided && !clamp_over[ACC_SUM_W] && clamp_under[ACC_SUM_W];
  assign update_applied = pd_update && !clear && !go_back && !lock_restart && !load;
  assign clamp_moved = update_applied &&
      ((limit_high && acc_q != hf_i.high) || (limit_low && acc_q != hf_i.low));

  always_comb begin
    if (limit_high) acc_update = hf_i.high;
    else if (limit_low) acc_update = hf_i.low;
    else if (acc_sum > ACC_SUM_MAX) acc_update = ACC_W'(ACC_SUM_MAX);
    else if (acc_sum < ACC_SUM_MIN) acc_update = ACC_W'(ACC_SUM_MIN);
    else acc_update = ACC_W'(acc_sum);
  end

  // a return or a shared value outside the pull-in range restarts from the nominal period
  assign acc_in_range = ACC_SUM_W'(acc_q) <= PULL_IN_MAX && ACC_SUM_W'(acc_q) >= PULL_IN_MIN;
  assign shared_in_range = ACC_SUM_W'(hf_i.shared) <= PULL_IN_MAX &&
      ACC_SUM_W'(hf_i.shared) >= PULL_IN_MIN;

  always_comb begin
    acc_d = acc_q;
    if (clear) acc_d = '0;
    else if (go_back) acc_d = acc_in_range ? acc_q : '0;
    else if (load) acc_d = hf_i.freq;
    else if (lock_restart) acc_d = acc_q;
    else if (coast_start) acc_d = coast;
    else if (hold) acc_d = acc_q;
    else if (follow) acc_d = shared_in_range ? hf_i.shared : '0;
    else if (fd_apply) begin
      // a step out of the pull-in range restarts from the nominal period, because past the range
      // the detector can measure the wrong sign and would hold the register at its edge
      if (acc_sum > PULL_IN_MAX || acc_sum < PULL_IN_MIN) acc_d = '0;
      else acc_d = ACC_W'(acc_sum);
    end else if (pd_update) acc_d = acc_update;
  end

  always_comb begin
    at_edge_d = at_edge_q;
    if (clear || go_back || load) at_edge_d = 1'b0;
    else if (update_applied) at_edge_d = limit_high || limit_low;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q        <= '0;
      acc_q         <= '0;
      hold_q        <= 1'b0;
      at_edge_q     <= 1'b0;
      avg_restart_q <= 1'b0;
    end else begin
      corr_q        <= pd_correct ? corr_shifted : '0;
      acc_q         <= acc_d;
      hold_q        <= hold;
      at_edge_q     <= at_edge_d;
      avg_restart_q <= load || clamp_moved;
    end
  end

  assign corr_o = corr_q;

  // status
  assign status_o.freq = freq_o;
  assign status_o.freq_avg = freq_avg;
  assign status_o.freq_lock = freq_lock;
  assign status_o.phase_lock = phase_lock;
  assign status_o.coasting = hold_q;

  // to the head frequency unit
  logic pull_in;

  assign pull_in = state == LOOP_PULL_IN && !hold && !clear;

  assign hf_o.pull_in = pull_in;
  assign hf_o.held = hold;
  assign hf_o.at_edge = at_edge_q;
  assign hf_o.state = state;
  assign hf_o.result = fd_apply && pull_in;
  assign hf_o.result_good = fd_good && pull_in;
  assign hf_o.step = (fd_apply && pull_in) ? fd_step : '0;
  assign hf_o.acc = acc_q;

  // phasor sums of the shared pull-in, nrc_rdc4 only
  if (HF_EN) begin : g_phasor
    nrc_timing_phasor u_phasor (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .run_i        (state == LOOP_PULL_IN && !clear),
        .hold_i       (hold),
        .pull_i       (hf_i.pull),
        .start_i      (hf_i.start),
        .block_i      (hf_i.block),
        .window_i     (hf_i.window),
        .error_valid_i(pd_valid_q),
        .index_i      (pd_error_q[PH_INDEX_LSB+:PH_INDEX_W]),
        .strobe_i     (strobe_i.valid),
        .result_o     (hf_o.phasor),
        .re_o         (hf_o.phasor_re),
        .im_o         (hf_o.phasor_im)
    );
  end else begin : g_no_phasor
    assign hf_o.phasor = 1'b0;
    assign hf_o.phasor_re = '0;
    assign hf_o.phasor_im = '0;
  end

  // checks
  `NRC_ASSERT_KNOWN(a_corr_known, corr_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_freq_known, freq_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_hf_known, hf_o, clk_i, rst_ni)
  `NRC_ASSERT(a_no_corr_in_hold, hold |=> corr_o == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_freq_frozen_in_hold,
              (hold && (hold_q || !freq_lock) && !clear && !lock_restart) |=> $stable(acc_q),
              clk_i, rst_ni)
  `NRC_ASSERT(
      a_pull_in_range,
      state == LOOP_PULL_IN |-> ACC_SUM_W'(acc_q) <= PULL_IN_MAX && ACC_SUM_W'(acc_q) >= PULL_IN_MIN,
      clk_i, rst_ni)
  `NRC_ASSERT(a_error_in_range,
              pd_one_cross |-> (pd_err_sel >= -pd1_half_q - 1 && pd_err_sel <= pd1_half_q + 1),
              clk_i, rst_ni)
  `NRC_ASSERT(a_grid_found, pd_one_cross |-> !pd_test[GRIDS-1][GRID_W-1], clk_i, rst_ni)
  `NRC_ASSERT(a_no_edge_in_pull_in, state == LOOP_PULL_IN |-> !at_edge_q, clk_i, rst_ni)
  `NRC_ASSERT(a_update_alone, update_applied |-> !fd_apply && !follow && !coast_start, clk_i,
              rst_ni)
  `NRC_ASSERT(a_clamped_update, update_applied && aided && hf_i.low <= hf_i.high |=> acc_q >= $past
                                (hf_i.low) && acc_q <= $past(hf_i.high), clk_i, rst_ni)
  `NRC_ASSERT(a_no_load_or_clamp_in_hold, hold |-> !load && !follow && !update_applied, clk_i,
              rst_ni)
  `NRC_ASSERT(a_load_needs_valid, load || clamp_moved |-> hf_i.valid && hf_i.aid, clk_i, rst_ni)
  `NRC_ASSERT(a_held_pull_in_frozen, hold && !clear && state == LOOP_PULL_IN |=> $stable(acc_q)
                                     && state == LOOP_PULL_IN, clk_i, rst_ni)
  `NRC_ASSERT(a_held_not_offered, hold |-> !hf_o.pull_in && !hf_o.result && hf_o.step == '0, clk_i,
              rst_ni)
  `NRC_ASSERT(a_loaded, load && !clear |=> acc_q == $past(hf_i.freq) && avg_restart_q, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // coast value at the start of a hold
  `NRC_ASSERT(a_coast_loaded, coast_start && !clear |=> acc_q == $past(coast), clk_i, rst_ni)
`endif

endmodule
