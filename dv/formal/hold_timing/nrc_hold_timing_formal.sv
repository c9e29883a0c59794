// Every input of the timing loop is free in every cycle, settings and hf_i included.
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
    input nco_strobe_t             strobe_i,
    input hf_aid_t                 hf_i
);

  localparam int unsigned TAIL_W = 7;
  localparam int unsigned THR_W = NCO_W + 2;
  localparam int unsigned THR_SHIFT = NCO_FRAC - 7;
  localparam int unsigned COUNT_W = LOCK_COUNT_W + 1;
  localparam int unsigned ENTRY_TOP = 31;
  localparam int unsigned WINDOW_W = 16;

  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  timing_status_t status;
  phase_error_t phase_error;
  hf_beam_t hf;

  nrc_timing dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .cfg_i        (cfg_i),
      .hold_i       (hold_i),
      .lanes_i      (lanes_i),
      .remainder_i  (remainder_i),
      .strobe_i     (strobe_i),
      .hf_i         (hf_i),
      .hf_o         (hf),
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

  // return ordered by the head frequency unit, kept through a hold
  logic pending_q;
  logic go_back;
  logic aided;

  assign go_back = !clear && !loop_hold && (hf_i.restart || pending_q);
  assign aided   = hf_i.aid && hf_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_q <= 1'b0;
    else pending_q <= !clear && loop_hold && (hf_i.restart || pending_q);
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
  logic update, pass, track_exit, load, follow, settled;
  logic [COUNT_W-1:0] next_count;
  loop_state_e next_state;
  logic pull_in_free;

  assign settled = dut.u_lock.settled_q || !cfg_i.settle_en;

  assign state   = dut.u_lock.state_q;
  assign count   = COUNT_W'(dut.u_lock.lock_count_q);

  always_comb begin
    exit_shift = cfg_i.ph_exit_shift;
    if (exit_shift < 4'd5) exit_shift = 4'd5;
    if (exit_shift > 4'd10) exit_shift = 4'd10;
    ceiling = (COUNT_W'(1) << exit_shift) - 1'b1;
    top = state == LOOP_TRACK ? ceiling : COUNT_W'(ENTRY_TOP);
    update = error_valid_q && state != LOOP_PULL_IN && !loop_hold && !clear;
    // a loop held at the edge of its window fails every update and leaves TRACK at once
    pass = (state == LOOP_TRACK ? exit_pass_q : entry_pass_q) && !dut.at_edge_q;
    track_exit = update && state == LOOP_TRACK && (dut.at_edge_q || (!pass && count <= COUNT_W'(2)));
    load = aided && !clear && !loop_hold && !go_back && (state == LOOP_PULL_IN || track_exit);
    follow = hf_i.member && state == LOOP_PULL_IN && !clear && !loop_hold && !go_back && !load;
    next_count = count;
    next_state = state;
    pull_in_free = 1'b0;
    if (clear || go_back) begin
      next_count = '0;
      next_state = LOOP_PULL_IN;
    end else if (update) begin
      if (pass) next_count = count + 1'b1 > top ? top : count + 1'b1;
      else next_count = count < COUNT_W'(2) ? '0 : count - COUNT_W'(2);
      if (state == LOOP_TRACK && dut.at_edge_q) next_count = '0;
      if (state == LOOP_ACQUIRE && next_count == COUNT_W'(ENTRY_TOP)) begin
        if (settled) begin
          next_count = ceiling;
          next_state = LOOP_TRACK;
        end else begin
          next_count = COUNT_W'(ENTRY_TOP - 1);
        end
      end
      if (state == LOOP_TRACK && next_count == '0) next_state = LOOP_ACQUIRE;
    end else if (state == LOOP_PULL_IN && !loop_hold) begin
      if (load || !cfg_i.fd_en) next_state = LOOP_ACQUIRE;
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
  logic [5:0] pass_run_q;
  logic [COUNT_W-1:0] pass_start_q;
  logic wait_run_q;
  logic [LOCK_COUNT_W-1:0] fail_run_q;
  logic [COUNT_W-1:0] fail_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_run_q   <= '0;
      pass_start_q <= '0;
      wait_run_q   <= 1'b0;
      fail_run_q   <= '0;
      fail_start_q <= '0;
    end else begin
      if (next_state != LOOP_ACQUIRE || state != LOOP_ACQUIRE || (update && !pass)) begin
        pass_run_q <= '0;
        wait_run_q <= 1'b0;
      end else if (update) begin
        if (pass_run_q == '0) pass_start_q <= count;
        if (pass_run_q != '1) pass_run_q <= pass_run_q + 1'b1;
        if (count == COUNT_W'(ENTRY_TOP - 1) && !settled) wait_run_q <= 1'b1;
        else if (pass_run_q == '0) wait_run_q <= 1'b0;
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
  assign coast = restart || dut.avg_restart_q ? dut.acc_q :
      dut.u_avg.age_q == EST_SETTLED ? dut.u_avg.est_q : dut.u_avg.est_prev_q;

  logic [COUNT_W-1:0] count_q;
  logic signed [ACC_W-1:0] acc_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [FD_SUM_W-1:0] fd_sum_q;
  logic [WINDOW_W-1:0] fd_win_q;
  logic [WINDOW_W-1:0] fd_used_q;
  logic [WINDOW_W-1:0] fd_off_q;
  logic [FD_CLEAN_WINDOWS-1:0] fd_history_q;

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
    count_q      <= count;
    coast_q      <= coast;
    acc_q        <= dut.acc_q;
    freq_q       <= freq;
    fd_sum_q     <= dut.u_fd.fd_sum_q;
    fd_win_q     <= dut.u_fd.fd_win_q;
    fd_used_q    <= dut.u_fd.fd_used_q;
    fd_off_q     <= dut.u_fd.fd_off_q;
    fd_history_q <= dut.u_fd.fd_history_q;
  end

  // the integrator step of a load, a member and an aided update, from the state of the design
  localparam int unsigned SUM_W = ACC_W + ACC_FRAC + 6;
  localparam logic signed [SUM_W-1:0] PULL_IN_TOP = SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam logic signed [SUM_W-1:0] ACC_TOP = (SUM_W'(1) <<< (ACC_W - 1)) - 1;

  logic signed [SUM_W-1:0] sum, shared;
  logic high_hit, low_hit, applied, moved;
  logic signed [ACC_W-1:0] clamped;

  assign sum = SUM_W'(dut.acc_q) + SUM_W'(dut.lf_inc_q);
  assign shared = SUM_W'(hf_i.shared);
  assign high_hit = aided && sum > SUM_W'(hf_i.high);
  assign low_hit = aided && !high_hit && sum < SUM_W'(hf_i.low);
  assign applied = update && !go_back && !restart && !load;
  assign moved = applied && ((high_hit && dut.acc_q != hf_i.high) ||
      (low_hit && dut.acc_q != hf_i.low));

  always_comb begin
    if (high_hit) clamped = hf_i.high;
    else if (low_hit) clamped = hf_i.low;
    else if (sum > ACC_TOP) clamped = ACC_W'(ACC_TOP);
    else if (sum < -ACC_TOP - 1) clamped = ACC_W'(-ACC_TOP - 1);
    else clamped = ACC_W'(sum);
  end

  // settle part, a quarter of the block
  logic [3:0] settle_shift;
  logic [14:0] settle_mask;
  logic settle_restart;
  logic [14:0] settle_next;

  always_comb begin
    settle_shift = cfg_i.settle_shift < 4'd2 ? 4'd2 : cfg_i.settle_shift;
    settle_mask = 15'((16'd1 << (settle_shift - 4'd2)) - 1'b1);
    settle_restart = clear || (!loop_hold && (state != LOOP_ACQUIRE || moved));
    settle_next = dut.u_lock.settle_count_q;
    if (settle_restart) settle_next = '0;
    else if (update)
      settle_next = dut.u_lock.settle_count_q >= settle_mask ? '0 :
        dut.u_lock.settle_count_q + 1'b1;
  end

  logic load_q, follow_q, applied_q, edge_q;
  logic signed [ACC_W-1:0] load_value_q, follow_value_q, clamped_q;
  logic [14:0] settle_next_q, settle_count_q;
  logic settled_q, at_edge_q;
  logic [3:0][ACC_W-1:0] settle_origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q    <= 1'b0;
      follow_q  <= 1'b0;
      applied_q <= 1'b0;
    end else begin
      load_q    <= load;
      follow_q  <= follow;
      applied_q <= applied;
    end
  end

  always_ff @(posedge clk_i) begin
    load_value_q <= hf_i.freq;
    follow_value_q <= shared <= PULL_IN_TOP && shared >= -PULL_IN_TOP ? hf_i.shared : '0;
    clamped_q <= clamped;
    edge_q <= high_hit || low_hit;
    settle_next_q <= settle_next;
    settle_count_q <= dut.u_lock.settle_count_q;
    settled_q <= dut.u_lock.settled_q;
    settle_origin_q <= dut.u_lock.settle_origin_q;
    at_edge_q <= dut.at_edge_q;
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
          dut.u_fd.fd_history_q == fd_history_q));
      a_no_phase_step : assert (!loop_hold_q || corr == '0);
      a_settle_frozen :
      assert (!frozen_q || (dut.u_lock.settle_count_q == settle_count_q &&
          dut.u_lock.settled_q == settled_q && dut.u_lock.settle_origin_q == settle_origin_q));
      a_edge_frozen : assert (!held_q || dut.at_edge_q == at_edge_q);
      a_return_kept : assert (dut.u_lock.return_pending_q == pending_q);
      a_held_out : assert (!hf.pull_in || !loop_hold);

      // load, shared pull-in and window clamp outside holds
      a_load : assert (!load_q || (dut.acc_q == load_value_q && state == LOOP_ACQUIRE));
      a_follow : assert (!follow_q || dut.acc_q == follow_value_q);
      a_clamp : assert (!applied_q || dut.acc_q == clamped_q);
      a_edge : assert (!applied_q || dut.at_edge_q == edge_q);
      a_no_edge_in_pull_in : assert (state != LOOP_PULL_IN || !dut.at_edge_q);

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
      a_entry_count :
      assert (pass_run_q == '0 || count == (pass_start_q + COUNT_W'(pass_run_q) <
          COUNT_W'(ENTRY_TOP) ? pass_start_q + COUNT_W'(pass_run_q) : COUNT_W'(ENTRY_TOP - 1)));
      a_entry_bound :
      assert (pass_run_q == '0 || pass_start_q + COUNT_W'(pass_run_q) < COUNT_W'(ENTRY_TOP) ||
          wait_run_q);
      a_settle_step : assert (dut.u_lock.settle_count_q == settle_next_q);
      a_entry_start : assert (pass_run_q == '0 || pass_start_q < COUNT_W'(ENTRY_TOP));
      a_entry_wait : assert (!wait_run_q || count == COUNT_W'(ENTRY_TOP - 1));
      a_exit_run : assert (state == LOOP_TRACK || fail_run_q == '0);
      a_exit_count :
      assert (fail_run_q == '0 || count == fail_start_q - (COUNT_W'(fail_run_q) <<< 1));
      a_exit_bound : assert (fail_run_q == '0 || (COUNT_W'(fail_run_q) <<< 1) < fail_start_q);
    end
  end

endmodule
