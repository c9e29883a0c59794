// Every input of the timing loop is free in every cycle, settings included.
module nrc_hold_timing_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input timing_cfg_t             cfg_i,
    input hold_t                   hold_i,
    input peq_lanes_t              lanes_i,
    input logic        [NCO_W-1:0] remainder_i,
    input nco_strobe_t             strobe_i
);

  localparam int unsigned TAIL_W = 7;
  localparam int unsigned THR_W = NCO_W + 2;
  localparam int unsigned THR_SHIFT = NCO_FRAC - 7;
  localparam int unsigned COUNT_W = LOCK_COUNT_W + 1;
  localparam int unsigned ENTRY_TOP = 31;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned STREAK_W = $clog2(FD_CLEAN_WINDOWS + 1);

  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  timing_status_t status;
  phase_error_t phase_error;

  nrc_timing dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .cfg_i        (cfg_i),
      .hold_i       (hold_i),
      .lanes_i      (lanes_i),
      .remainder_i  (remainder_i),
      .strobe_i     (strobe_i),
      .hf_i         ('0),
      .hf_o         (),
      .freq_o       (freq),
      .corr_o       (corr),
      .status_o     (status),
      .phase_error_o(phase_error)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // loop hold with the defect tail
  logic clear;
  logic loop_hold;
  logic [TAIL_W-1:0] tail_q;

  assign clear = flush_i || !cfg_i.timing_en;
  assign loop_hold = hold_i.defect || hold_i.settle || tail_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (clear) tail_q <= '0;
    else if (hold_i.defect)
      tail_q <= lanes_i.mode == MODE_8X ? TAIL_W'(2 * DEFECT_TAIL) : TAIL_W'(DEFECT_TAIL);
    else if (tail_q != '0) tail_q <= tail_q - 1'b1;
  end

  // error tests of the first loop-filter stage
  logic signed [THR_W-1:0] error, entry_thr, exit_thr;
  logic error_valid_q, entry_pass_q, exit_pass_q;

  assign error = THR_W'(dut.pd_error_q);
  assign entry_thr = THR_W'(cfg_i.ph_lock_thr) <<< THR_SHIFT;
  assign exit_thr = THR_W'(cfg_i.ph_exit_thr) <<< THR_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      entry_pass_q  <= 1'b0;
      exit_pass_q   <= 1'b0;
    end else begin
      error_valid_q <= dut.pd_valid_q;
      entry_pass_q  <= error > -entry_thr && error < entry_thr;
      exit_pass_q   <= error > -exit_thr && error < exit_thr;
    end
  end

  // one step of the loop state, from the state the design holds now
  loop_state_e state;
  logic [COUNT_W-1:0] count;
  logic [3:0] exit_shift;
  logic [COUNT_W-1:0] ceiling, top;
  logic update, pass;
  logic [COUNT_W-1:0] next_count;
  loop_state_e next_state;
  logic pull_in_free;

  assign state = dut.u_lock.state_q;
  assign count = COUNT_W'(dut.u_lock.lock_count_q);

  always_comb begin
    exit_shift = cfg_i.ph_exit_shift;
    if (exit_shift < 4'd5) exit_shift = 4'd5;
    if (exit_shift > 4'd10) exit_shift = 4'd10;
    ceiling = (COUNT_W'(1) << exit_shift) - 1'b1;
    top = state == LOOP_TRACK ? ceiling : COUNT_W'(ENTRY_TOP);
    update = error_valid_q && state != LOOP_PULL_IN && !loop_hold && !clear;
    pass = state == LOOP_TRACK ? exit_pass_q : entry_pass_q;
    next_count = count;
    next_state = state;
    pull_in_free = 1'b0;
    if (clear) begin
      next_count = '0;
      next_state = LOOP_PULL_IN;
    end else if (update) begin
      if (pass) next_count = count + 1'b1 > top ? top : count + 1'b1;
      else next_count = count < COUNT_W'(2) ? '0 : count - COUNT_W'(2);
      if (state == LOOP_ACQUIRE && next_count == COUNT_W'(ENTRY_TOP)) begin
        next_count = ceiling;
        next_state = LOOP_TRACK;
      end
      if (state == LOOP_TRACK && next_count == '0) next_state = LOOP_ACQUIRE;
    end else if (state == LOOP_PULL_IN && !loop_hold) begin
      if (!cfg_i.fd_en) next_state = LOOP_ACQUIRE;
      else pull_in_free = 1'b1;
    end
  end

  logic checked_q;
  logic [COUNT_W-1:0] next_count_q;
  loop_state_e next_state_q;
  logic pull_in_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q      <= 1'b0;
      next_count_q   <= '0;
      next_state_q   <= LOOP_PULL_IN;
      pull_in_free_q <= 1'b0;
    end else begin
      checked_q      <= 1'b1;
      next_count_q   <= next_count;
      next_state_q   <= next_state;
      pull_in_free_q <= pull_in_free;
    end
  end

  // runs of passing errors in ACQUIRE and failing errors in TRACK, with the counter at their start
  logic [4:0] pass_run_q;
  logic [COUNT_W-1:0] pass_start_q;
  logic [LOCK_COUNT_W-1:0] fail_run_q;
  logic [COUNT_W-1:0] fail_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q   <= '0;
      pass_start_q <= '0;
      fail_run_q   <= '0;
      fail_start_q <= '0;
    end else begin
      if (next_state != LOOP_ACQUIRE || state != LOOP_ACQUIRE || (update && !pass)) begin
        pass_run_q <= '0;
      end else if (update) begin
        if (pass_run_q == '0) pass_start_q <= count;
        pass_run_q <= pass_run_q + 1'b1;
      end
      if (next_state != LOOP_TRACK || state != LOOP_TRACK || (update && pass)) begin
        fail_run_q <= '0;
      end else if (update) begin
        if (fail_run_q == '0) fail_start_q <= count;
        fail_run_q <= fail_run_q + 1'b1;
      end
    end
  end

  // coast value loaded by the first cycle of a hold, or the register kept on a lock restart
  loop_state_e state_q;
  logic loop_hold_q, held_q, frozen_q, pull_in_held_q, coast_start_q;
  logic restart, coast_start;
  logic signed [ACC_W-1:0] coast, coast_q;

  assign restart = (state != LOOP_PULL_IN && state_q == LOOP_PULL_IN) ||
      (state == LOOP_TRACK && state_q != LOOP_TRACK);
  assign coast_start = loop_hold && !loop_hold_q && !clear && state != LOOP_PULL_IN;
  assign coast = restart ? dut.acc_q : dut.u_avg.age_q == EST_SETTLED ? dut.u_avg.est_q : dut.u_avg.est_prev_q;

  logic [COUNT_W-1:0] count_q;
  logic signed [ACC_W-1:0] acc_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [FD_SUM_W-1:0] fd_sum_q;
  logic [WINDOW_W-1:0] fd_win_q;
  logic [WINDOW_W-1:0] fd_used_q;
  logic [WINDOW_W-1:0] fd_off_q;
  logic [STREAK_W-1:0] fd_streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_hold_q    <= 1'b0;
      held_q         <= 1'b0;
      frozen_q       <= 1'b0;
      pull_in_held_q <= 1'b0;
      coast_start_q  <= 1'b0;
      state_q        <= LOOP_PULL_IN;
    end else begin
      loop_hold_q    <= loop_hold;
      held_q         <= loop_hold && !clear;
      frozen_q       <= loop_hold && !clear && held_q;
      pull_in_held_q <= loop_hold && !clear && state == LOOP_PULL_IN;
      coast_start_q  <= coast_start;
      state_q        <= state;
    end
  end

  always_ff @(posedge clk_i) begin
    count_q     <= count;
    coast_q     <= coast;
    acc_q       <= dut.acc_q;
    freq_q      <= freq;
    fd_sum_q    <= dut.u_fd.fd_sum_q;
    fd_win_q    <= dut.u_fd.fd_win_q;
    fd_used_q   <= dut.u_fd.fd_used_q;
    fd_off_q    <= dut.u_fd.fd_off_q;
    fd_streak_q <= dut.u_fd.fd_streak_q;
  end

  logic check;

  assign check = started_q && rst_ni && checked_q;

  always_comb begin
    if (check) begin
      // every loop frozen for the whole of a hold
      a_tail : assert (tail_q == dut.tail_q);
      a_state_frozen : assert (!held_q || state == state_q);
      a_count_frozen : assert (!held_q || count == count_q);
      a_acc_frozen : assert (!(frozen_q || pull_in_held_q) || dut.acc_q == acc_q);
      a_acc_coast : assert (!coast_start_q || dut.acc_q == coast_q);
      a_freq_frozen : assert (!frozen_q || freq == freq_q);
      a_window_frozen :
      assert (!pull_in_held_q || (dut.u_fd.fd_sum_q == fd_sum_q && dut.u_fd.fd_win_q == fd_win_q &&
          dut.u_fd.fd_used_q == fd_used_q && dut.u_fd.fd_off_q == fd_off_q &&
          dut.u_fd.fd_streak_q == fd_streak_q));
      a_no_phase_step : assert (!loop_hold_q || corr == '0);

      // lock counter and state
      a_count_step : assert (count == next_count_q);
      a_state_step :
      assert (pull_in_free_q ? state == LOOP_PULL_IN || state == LOOP_ACQUIRE :
          state == next_state_q);
      a_state_legal :
      assert (state == LOOP_PULL_IN || state == LOOP_ACQUIRE || state == LOOP_TRACK);
      a_pull_in_count : assert (state != LOOP_PULL_IN || count == '0);
      a_acquire_count : assert (state != LOOP_ACQUIRE || count < COUNT_W'(ENTRY_TOP));
      a_track_count : assert (state != LOOP_TRACK || count != '0);

      // progress from any counter value
      a_entry_run : assert (state == LOOP_ACQUIRE || pass_run_q == '0);
      a_entry_count : assert (pass_run_q == '0 || count == pass_start_q + COUNT_W'(pass_run_q));
      a_entry_bound :
      assert (pass_run_q == '0 || pass_start_q + COUNT_W'(pass_run_q) < COUNT_W'(ENTRY_TOP));
      a_exit_run : assert (state == LOOP_TRACK || fail_run_q == '0);
      a_exit_count :
      assert (fail_run_q == '0 || count == fail_start_q - (COUNT_W'(fail_run_q) <<< 1));
      a_exit_bound : assert (fail_run_q == '0 || (COUNT_W'(fail_run_q) <<< 1) < fail_start_q);
    end
  end

endmodule
