`include "nrc_assert.svh"

module nrc_timing_lock
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    hold_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the lock reads its own fields of the settings and the control bits of the head frequency
    input  timing_cfg_t             cfg_i,
    input  hf_aid_t                 hf_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    error_valid_i,
    input  logic                    entry_pass_i,
    input  logic                    exit_pass_i,
    input  logic                    result_i,
    input  logic                    result_good_i,
    input  logic signed [ACC_W-1:0] acc_i,
    input  logic                    clamp_moved_i,
    input  logic                    at_edge_i,
    output loop_state_e             state_o,
    output logic                    update_o,
    output logic                    restart_o,
    output logic                    return_o,
    output logic                    load_o,
    output logic                    follow_o
);

  localparam int unsigned SETTLE_SHIFT_MIN = 2;
  localparam int unsigned SETTLE_COUNT_W = 15;
  localparam int unsigned SETTLE_SUM_W = ACC_W + 2;
  localparam int unsigned SETTLE_PART_W = 2;
  localparam int unsigned SETTLE_PARTS = 1 << SETTLE_PART_W;

  // loop state
  loop_state_e state_q, state_d;
  logic freq_lock, phase_lock;
  logic freq_lock_prev_q, phase_lock_prev_q;
  logic lock_restart;
  logic pd_update;

  assign freq_lock = state_q != LOOP_PULL_IN;
  assign phase_lock = state_q == LOOP_TRACK;
  assign lock_restart = (freq_lock && !freq_lock_prev_q) || (phase_lock && !phase_lock_prev_q);
  assign pd_update = freq_lock && error_valid_i && !hold_i;

  // head frequency orders, none of them in a hold
  logic aided;
  logic return_pending_q;
  logic go_back, load, follow;
  logic track_exit;
  logic [LOCK_COUNT_W-1:0] lock_count_q, lock_count_d;

  assign aided = hf_i.aid && hf_i.valid;
  assign go_back = !clear_i && !hold_i && (hf_i.restart || return_pending_q);
  // a loop that the window holds at its edge cannot follow its track, so its updates fail and
  // the first one in TRACK leaves it
  assign track_exit = state_q == LOOP_TRACK && pd_update &&
      (at_edge_i || (!exit_pass_i && lock_count_q <= LOCK_COUNT_W'(2)));
  assign load = aided && !clear_i && !hold_i && !go_back && (state_q == LOOP_PULL_IN || track_exit);
  assign follow = hf_i.member && state_q == LOOP_PULL_IN && !clear_i && !hold_i && !go_back &&
      !load;

  // a return ordered during a hold waits for its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) return_pending_q <= 1'b0;
    else return_pending_q <= !clear_i && hold_i && (hf_i.restart || return_pending_q);
  end

  // settle test over the last 2^n phase updates in ACQUIRE, judged at the end of every
  // quarter of them
  logic [3:0] settle_shift;
  logic [SETTLE_COUNT_W-1:0] settle_mask;
  logic [SETTLE_COUNT_W-1:0] settle_count_q, settle_count_d;
  logic [SETTLE_PARTS-1:0][ACC_W-1:0] settle_origin_q, settle_origin_d;
  logic [SETTLE_PART_W-1:0] settle_pointer_q, settle_pointer_d;
  logic [SETTLE_PART_W:0] settle_filled_q, settle_filled_d;
  logic settled_q, settled_d;
  logic settle_mark_q, settle_mark_d;
  logic settle_test_q, settle_test_d;
  logic settle_end, settle_restart, settle_within;
  logic signed [ACC_W-1:0] settle_oldest;
  logic signed [SETTLE_SUM_W-1:0] settle_thr, settle_rise, settle_fall;

  always_comb begin
    settle_shift = cfg_i.settle_shift;
    if (settle_shift < 4'(SETTLE_SHIFT_MIN)) settle_shift = 4'(SETTLE_SHIFT_MIN);
  end

  assign settle_mask = ~({SETTLE_COUNT_W{1'b1}} << (settle_shift - 4'(SETTLE_PART_W)));
  assign settle_end = (settle_count_q & ~settle_mask) != '0 ||
      (settle_count_q & settle_mask) == settle_mask;
  assign settle_restart = clear_i || (!hold_i && (state_q != LOOP_ACQUIRE || clamp_moved_i));

  // the oldest origin is the integrator 2^n updates back once all parts have been filled
  assign settle_oldest = settle_origin_q[settle_pointer_q];

  // |acc - oldest| <= thr as the signs of two three-input sums, a - b - thr - 1 = a + ~b - thr
  assign settle_thr = SETTLE_SUM_W'({cfg_i.settle_thr, SETTLE_THR_SHIFT'(0)});
  assign settle_rise = SETTLE_SUM_W'(acc_i) + ~SETTLE_SUM_W'(settle_oldest) - settle_thr;
  assign settle_fall = SETTLE_SUM_W'(settle_oldest) + ~SETTLE_SUM_W'(acc_i) - settle_thr;
  assign settle_within = settle_rise[SETTLE_SUM_W-1] && settle_fall[SETTLE_SUM_W-1];

  always_comb begin
    settle_count_d   = settle_count_q;
    settle_origin_d  = settle_origin_q;
    settle_pointer_d = settle_pointer_q;
    settle_filled_d  = settle_filled_q;
    settled_d        = settled_q;
    settle_mark_d    = 1'b0;
    settle_test_d    = 1'b0;
    if (settle_mark_q) begin
      settle_origin_d[settle_pointer_q] = acc_i;
      settle_pointer_d = settle_pointer_q + 1'b1;
      if (settle_filled_q != (SETTLE_PART_W + 1)'(SETTLE_PARTS)) begin
        settle_filled_d = settle_filled_q + 1'b1;
      end else if (settle_test_q) begin
        settled_d = settle_within;
      end
    end
    if (settle_restart) begin
      settle_count_d  = '0;
      settle_filled_d = '0;
      settled_d       = 1'b0;
      settle_mark_d   = 1'b1;
    end else if (pd_update) begin
      if (settle_end) begin
        settle_count_d = '0;
        settle_mark_d  = 1'b1;
        settle_test_d  = 1'b1;
      end else begin
        settle_count_d = settle_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count_q   <= '0;
      settle_origin_q  <= '0;
      settle_pointer_q <= '0;
      settle_filled_q  <= '0;
      settled_q        <= 1'b0;
      settle_mark_q    <= 1'b0;
      settle_test_q    <= 1'b0;
    end else begin
      settle_count_q   <= settle_count_d;
      settle_origin_q  <= settle_origin_d;
      settle_pointer_q <= settle_pointer_d;
      settle_filled_q  <= settle_filled_d;
      settled_q        <= settled_d;
      settle_mark_q    <= settle_mark_d;
      settle_test_q    <= settle_test_d;
    end
  end

  // lock counter ceiling, 2^m - 1 with m fixed in ACQUIRE and set by ph_exit_shift in TRACK
  localparam logic [LOCK_COUNT_W-1:0] LOCK_ENTRY_MAX = LOCK_COUNT_W'((1 << LOCK_ENTRY_SHIFT) - 1);

  logic [LOCK_COUNT_W-1:0] lock_ceiling, track_ceiling;
  logic [3:0] exit_shift;
  logic lock_pass, lock_at_ceiling, lock_enter, track_enter, lock_wait;

  // the counter is LOCK_EXIT_SHIFT_MAX bits wide and a longer shift gives the same full mask, so
  // only the lower clamp is built
  always_comb begin
    exit_shift = cfg_i.ph_exit_shift;
    if (exit_shift < 4'(LOCK_EXIT_SHIFT_MIN)) exit_shift = 4'(LOCK_EXIT_SHIFT_MIN);
  end

  assign track_ceiling = ~({LOCK_COUNT_W{1'b1}} << exit_shift);
  assign lock_ceiling = phase_lock ? track_ceiling : LOCK_ENTRY_MAX;
  assign lock_pass = (phase_lock ? exit_pass_i : entry_pass_i) && !at_edge_i;

  // the error that takes the counter to the entry ceiling fills it to the TRACK ceiling instead,
  // because a loop that has just entered TRACK still settles from the acquisition gains
  assign lock_enter = state_q == LOOP_ACQUIRE && lock_pass && lock_count_q >= LOCK_ENTRY_MAX - 1'b1;
  assign track_enter = lock_enter && (settled_q || !cfg_i.settle_en);
  assign lock_wait = lock_enter && !track_enter;

  // the ceiling is a mask of low ones, so reaching it takes no comparator
  assign lock_at_ceiling = (lock_count_q & ~lock_ceiling) != '0 ||
      (lock_count_q & lock_ceiling) == lock_ceiling;

  always_comb begin
    lock_count_d = lock_count_q;
    if (clear_i || !freq_lock || go_back) lock_count_d = '0;
    else if (pd_update) begin
      if (track_enter) lock_count_d = track_ceiling;
      else if (lock_wait) lock_count_d = LOCK_ENTRY_MAX - 1'b1;
      else if (phase_lock && at_edge_i) lock_count_d = '0;
      else if (lock_pass) lock_count_d = lock_at_ceiling ? lock_ceiling : lock_count_q + 1'b1;
      else if (lock_count_q > LOCK_COUNT_W'(2)) lock_count_d = lock_count_q - LOCK_COUNT_W'(2);
      else lock_count_d = '0;
    end
  end

  // a member's own window result goes to the head frequency unit and leaves it in PULL_IN
  always_comb begin
    state_d = state_q;
    if (clear_i) state_d = LOOP_PULL_IN;
    else if (go_back) state_d = LOOP_PULL_IN;
    else if (!hold_i) begin
      case (state_q)
        LOOP_PULL_IN:
        if (load || !cfg_i.fd_en || (result_i && result_good_i && !follow)) state_d = LOOP_ACQUIRE;
        LOOP_ACQUIRE: if (pd_update && track_enter) state_d = LOOP_TRACK;
        LOOP_TRACK: if (track_exit) state_d = LOOP_ACQUIRE;
        default: state_d = LOOP_PULL_IN;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q      <= '0;
      state_q           <= LOOP_PULL_IN;
      freq_lock_prev_q  <= 1'b0;
      phase_lock_prev_q <= 1'b0;
    end else begin
      lock_count_q      <= lock_count_d;
      state_q           <= state_d;
      freq_lock_prev_q  <= freq_lock;
      phase_lock_prev_q <= phase_lock;
    end
  end

  assign state_o   = state_q;
  assign update_o  = pd_update;
  assign restart_o = lock_restart;
  assign return_o  = go_back;
  assign load_o    = load;
  assign follow_o  = follow;

  // checks
  logic edge_update;

  assign edge_update = pd_update && phase_lock && at_edge_i && !clear_i && !go_back;

  `NRC_ASSERT(a_state_legal, state_q != 2'd3, clk_i, rst_ni)
  `NRC_ASSERT(a_pull_in_count_zero, state_q == LOOP_PULL_IN |-> lock_count_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_acquire_count_in_range, state_q == LOOP_ACQUIRE |-> lock_count_q < LOCK_ENTRY_MAX,
              clk_i, rst_ni)
  `NRC_ASSERT(a_track_count_in_range, state_q == LOOP_TRACK |-> lock_count_q != '0, clk_i, rst_ni)
  `NRC_ASSERT(a_count_rise_capped,
              lock_count_d > lock_count_q && !track_enter |-> lock_count_d <= lock_ceiling, clk_i,
              rst_ni)
  `NRC_ASSERT(a_track_entered_full,
              state_q == LOOP_ACQUIRE && state_d == LOOP_TRACK |-> lock_count_d == track_ceiling,
              clk_i, rst_ni)
  `NRC_ASSERT(a_track_entered_settled,
              state_q == LOOP_ACQUIRE && state_d == LOOP_TRACK |-> settled_q || !cfg_i.settle_en,
              clk_i, rst_ni)
  `NRC_ASSERT(
      a_wait_below_entry,
      lock_wait && pd_update && !clear_i && !go_back |-> lock_count_d == LOCK_ENTRY_MAX - 1'b1,
      clk_i, rst_ni)
  `NRC_ASSERT(a_edge_leaves_track, edge_update |-> state_d == LOOP_ACQUIRE && lock_count_d == '0,
              clk_i, rst_ni)
  `NRC_ASSERT(a_no_entry_at_edge, at_edge_i |-> !track_enter, clk_i, rst_ni)
  `NRC_ASSERT(a_track_left_at_zero,
              state_q == LOOP_TRACK |=> state_q == LOOP_TRACK || lock_count_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_loop_frozen_in_hold, hold_i && !clear_i |=> $stable(state_q) && $stable
                                     (lock_count_q), clk_i, rst_ni)
  `NRC_ASSERT(a_no_order_in_hold, hold_i |-> !go_back && !load && !follow, clk_i, rst_ni)
  `NRC_ASSERT(a_return_kept, hold_i && !clear_i && hf_i.restart |=> return_pending_q, clk_i, rst_ni)
  `NRC_ASSERT(a_return_applied, go_back |=> state_q == LOOP_PULL_IN && !return_pending_q, clk_i,
              rst_ni)
  `NRC_ASSERT(a_settle_frozen_in_hold, hold_i && !clear_i |=> $stable(settle_count_q), clk_i,
              rst_ni)
  `NRC_ASSERT(a_settle_result_once, hold_i && !clear_i && !settle_mark_q |=> $stable(settled_q)
                                    && $stable(settle_origin_q), clk_i, rst_ni)

`ifndef SYNTHESIS
  // runs of passing errors in ACQUIRE and of failing errors in TRACK, with the counter at their
  // start; the entry run saturates, because an unsettled loop waits at the entry ceiling less one
  localparam int unsigned RUN_W = LOCK_ENTRY_SHIFT + 1;

  logic [RUN_W-1:0] check_pass_run_q;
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
        if (check_pass_run_q != '1) check_pass_run_q <= check_pass_run_q + 1'b1;
      end
      if (state_q != LOOP_TRACK || state_d != LOOP_TRACK || (pd_update && lock_pass)) begin
        check_fail_run_q <= '0;
      end else if (pd_update) begin
        if (check_fail_run_q == '0) check_fail_start_q <= lock_count_q;
        check_fail_run_q <= check_fail_run_q + 1'b1;
      end
    end
  end

  // TRACK is entered by the (31 - c)-th passing error in a row once settled, and left by the
  // ceil(c / 2)-th failing error in a row, c being the counter before the first
  logic [LOCK_COUNT_W:0] check_entry_sum;
  logic check_entry_ok, check_exit_ok;

  assign check_entry_sum = (LOCK_COUNT_W + 1)'(check_pass_start_q) + (LOCK_COUNT_W + 1)'(check_pass_run_q);
  assign check_entry_ok = check_entry_sum < (LOCK_COUNT_W + 1)'(LOCK_ENTRY_MAX) ?
      lock_count_q == LOCK_COUNT_W'(check_entry_sum) :
      lock_count_q == LOCK_ENTRY_MAX - 1'b1;
  assign check_exit_ok = lock_count_q == check_fail_start_q - (check_fail_run_q << 1) &&
      (check_fail_run_q << 1) < check_fail_start_q;

  `NRC_ASSERT(a_entry_bound, check_pass_run_q != '0 |-> check_entry_ok, clk_i, rst_ni)
  `NRC_ASSERT(a_exit_bound, check_fail_run_q != '0 |-> check_exit_ok, clk_i, rst_ni)
`endif

endmodule
