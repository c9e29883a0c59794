`include "nrc_assert.svh"

module nrc_timing_fd
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        hold_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the window reads only its own fields
    input  timing_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        pull_in_i,
    input  logic                        mode_8x_i,
    input  logic                        strobe_i,
    input  logic                        error_valid_i,
    input  logic                        error_fall_i,
    input  logic signed [    NCO_W-1:0] error_i,
    input  logic signed [    NCO_W-1:0] period_i,
    input  logic signed [   GRID_W-1:0] half_i,
    input  logic signed [   GRID_W-1:0] half_less_period_i,
    output logic                        result_o,
    output logic                        result_good_o,
    output logic signed [FD_STEP_W-1:0] step_o
);

  localparam int unsigned RHO_W = NCO_W;
  localparam int unsigned WIN_W = 16;
  localparam int unsigned PH_THR_SHIFT = NCO_FRAC - 7;
  localparam int unsigned FD_THR_SHIFT = 8;
  localparam int unsigned FD_MIN_USED_SHIFT = 4;
  localparam int unsigned CLEAN_COUNT_W = $clog2(FD_CLEAN_WINDOWS + 1);

  typedef logic signed [GRID_W-1:0] grid_t;

  // run residual, first loop-filter stage
  logic [1:0][NCO_W-1:0] e_prev_q;
  logic [1:0] e_prev_ok_q;
  logic signed [NCO_W-1:0] e_prev;
  logic signed [RHO_W-1:0] rho_diff, rho_low, rho_high;
  grid_t rho_test_low, rho_test_high;
  logic signed [RHO_W-1:0] rho_wrapped;
  logic signed [RHO_W-1:0] lf_rho_q;
  logic lf_rho_ok_q;
  logic signed [NCO_W-1:0] grid_thr;

  // the residual is taken against the last crossing of the same direction, so a dc offset at the
  // slicer, which moves rising and falling crossings apart, cancels
  assign e_prev = e_prev_q[error_fall_i];

  // run residual against the nearest whole number of periods, three-input sums only
  assign rho_diff = error_i - e_prev;
  assign rho_low = error_i - e_prev + period_i;
  assign rho_high = error_i - e_prev - period_i;
  assign rho_test_low = GRID_W'(error_i) - GRID_W'(e_prev) + half_i;
  assign rho_test_high = GRID_W'(error_i) - GRID_W'(e_prev) + half_less_period_i;

  always_comb begin
    if (rho_test_low[GRID_W-1]) rho_wrapped = rho_low;
    else if (!rho_test_high[GRID_W-1]) rho_wrapped = rho_high;
    else rho_wrapped = rho_diff;
  end

  assign grid_thr = NCO_W'({cfg_i.fd_grid_thr, PH_THR_SHIFT'(0)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lf_rho_ok_q <= 1'b0;
      e_prev_q    <= '0;
      e_prev_ok_q <= '0;
    end else begin
      lf_rho_ok_q <= !clear_i && error_valid_i && e_prev_ok_q[error_fall_i] && !hold_i;
      if (clear_i || hold_i) begin
        e_prev_ok_q <= '0;
      end else if (error_valid_i) begin
        e_prev_q[error_fall_i]    <= error_i;
        e_prev_ok_q[error_fall_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lf_rho_q <= rho_wrapped;
  end

  // window
  logic signed [FD_SUM_W-1:0] fd_sum_q, fd_sum_d;
  logic signed [FD_SUM_W-1:0] fd_rho_add;
  logic signed [FD_SUM_W-1:0] fd_window_mean;
  logic [WIN_W-1:0] fd_win_q, fd_win_d;
  logic [WIN_W-1:0] fd_used_q, fd_used_d;
  logic [WIN_W-1:0] fd_off_q, fd_off_d;
  logic [WIN_W-1:0] fd_window, fd_cap;
  logic [FD_CLEAN_WINDOWS-1:0] fd_history_q, fd_history_d;
  logic [CLEAN_COUNT_W-1:0] fd_clean_before;
  logic fd_enough, fd_clean, fd_rho_off, fd_lock;
  logic fd_count, fd_close;
  logic signed [FD_SUM_W-1:0] fd_thr;
  logic fd_apply_q, fd_good_q;
  logic signed [FD_STEP_W-1:0] fd_step_q;

  assign fd_count = !clear_i && pull_in_i && !hold_i && strobe_i;
  assign fd_window = WIN_W'(1) << cfg_i.fd_win_shift;
  assign fd_close = fd_count && fd_win_q == fd_window - 1'b1;
  assign fd_rho_add = (lf_rho_ok_q && !hold_i) ? FD_SUM_W'(lf_rho_q) : '0;
  assign fd_rho_off = lf_rho_ok_q && !(lf_rho_q > -grid_thr && lf_rho_q < grid_thr);
  // every residual spans two runs, so the sum holds the window drift twice
  assign fd_window_mean = fd_sum_q >>> ({1'b0, cfg_i.fd_win_shift} + 5'd1);
  // the 8x lanes are noisier, and their window means spread about twice as far at 26 dB
  assign fd_thr = mode_8x_i ? FD_SUM_W'({cfg_i.fd_lock_thr, (FD_THR_SHIFT + 1)'(0)}) :
      FD_SUM_W'({cfg_i.fd_lock_thr, FD_THR_SHIFT'(0)});

  // clean window, as many crossings as data gives and most of them on the grid
  assign fd_cap = (fd_window >> 2) + (fd_window >> 3);
  assign fd_enough = fd_used_q != '0 && fd_used_q >= fd_window >> FD_MIN_USED_SHIFT;
  assign fd_clean = fd_enough && fd_used_q <= fd_cap && fd_off_q <= (fd_used_q >> 1);
  // one unclean window among the four before is tolerated, because at 26 dB a window can hold
  // one off-grid residual too many while the frequency is already right
  assign fd_clean_before = CLEAN_COUNT_W'($countones(fd_history_q));
  assign fd_lock = fd_clean && fd_clean_before >= CLEAN_COUNT_W'(FD_CLEAN_WINDOWS - 1) &&
      fd_window_mean > -fd_thr && fd_window_mean < fd_thr;

  always_comb begin
    fd_sum_d     = fd_sum_q;
    fd_win_d     = fd_win_q;
    fd_used_d    = fd_used_q;
    fd_off_d     = fd_off_q;
    fd_history_d = fd_history_q;
    if (clear_i || !pull_in_i) begin
      fd_sum_d     = '0;
      fd_win_d     = '0;
      fd_used_d    = '0;
      fd_off_d     = '0;
      fd_history_d = '0;
    end else if (!hold_i) begin
      fd_sum_d = fd_close ? fd_rho_add : fd_sum_q + fd_rho_add;
      if (fd_close) fd_used_d = WIN_W'(lf_rho_ok_q);
      else if (lf_rho_ok_q && fd_used_q != '1) fd_used_d = fd_used_q + 1'b1;
      if (fd_close) fd_off_d = WIN_W'(fd_rho_off);
      else if (fd_rho_off && fd_off_q != '1) fd_off_d = fd_off_q + 1'b1;
      if (fd_close) fd_win_d = '0;
      else if (fd_count) fd_win_d = fd_win_q + 1'b1;
      if (fd_close) fd_history_d = {fd_history_q[FD_CLEAN_WINDOWS-2:0], fd_clean};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fd_sum_q     <= '0;
      fd_win_q     <= '0;
      fd_used_q    <= '0;
      fd_off_q     <= '0;
      fd_history_q <= '0;
      fd_apply_q   <= 1'b0;
      fd_good_q    <= 1'b0;
      fd_step_q    <= '0;
    end else begin
      fd_sum_q     <= fd_sum_d;
      fd_win_q     <= fd_win_d;
      fd_used_q    <= fd_used_d;
      fd_off_q     <= fd_off_d;
      fd_history_q <= fd_history_d;
      fd_apply_q   <= fd_close;
      fd_good_q    <= fd_close && fd_lock;
      if (fd_window_mean > FD_SUM_W'(CORR_MAX)) fd_step_q <= FD_STEP_W'(CORR_MAX);
      else if (fd_window_mean < FD_SUM_W'(CORR_MIN)) fd_step_q <= FD_STEP_W'(CORR_MIN);
      else fd_step_q <= FD_STEP_W'(fd_window_mean);
    end
  end

  assign result_o = fd_apply_q;
  assign result_good_o = fd_good_q;
  assign step_o = fd_step_q;

  // checks
  `NRC_ASSERT(a_good_on_result, fd_good_q |-> fd_apply_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [FD_SUM_W+3*WIN_W+FD_CLEAN_WINDOWS-1:0] check_window;
  logic window_held;

  assign check_window = {fd_sum_q, fd_win_q, fd_used_q, fd_off_q, fd_history_q};
  assign window_held  = pull_in_i && hold_i && !clear_i;

  `NRC_ASSERT(a_window_frozen_in_hold, window_held |=> $stable(check_window), clk_i, rst_ni)
  `NRC_ASSERT(a_window_empty_outside_pull_in, !pull_in_i |=> check_window == '0, clk_i, rst_ni)
`endif

endmodule
