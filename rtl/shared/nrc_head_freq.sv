`include "nrc_assert.svh"

module nrc_head_freq
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input hf_cfg_t                     cfg_i,
    input logic    [FRAME_BEATS_W-1:0] frame_beats_i,

    input  hf_beam_t   [NUM_BEAMS-1:0] beam_i,
    input  hf_frame_t  [NUM_BEAMS-1:0] frame_i,
    output hf_aid_t    [NUM_BEAMS-1:0] aid_o,
    output hf_status_t                 status_o
);

  localparam int unsigned BEAM_W = $clog2(NUM_BEAMS);
  localparam int unsigned MEMBERS_W = $clog2(NUM_BEAMS + 1);
  localparam int unsigned RUN_W = 4;
  localparam int unsigned STROBE_W = $clog2(FRAME_BEATS_MAX * BEAT_BITS);
  localparam int unsigned FRAMES_W = 8;
  localparam int unsigned PAIR_W = FD_STEP_W + 1;
  localparam int unsigned TOTAL_W = FD_STEP_W + 2;
  localparam int unsigned SCALE_SHIFT = 6;
  localparam int unsigned SCALED_W = TOTAL_W + SCALE_SHIFT;
  localparam int unsigned SUM_W = SCALED_W + ACC_FRAC - SCALE_SHIFT + 1;
  localparam int unsigned DIFF_W = ACC_W + 1;

  localparam logic [RUN_W-1:0] COUNT_MAX = '1;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;
  localparam logic signed [SUM_W-1:0] PULL_IN_MAX = SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam logic signed [SUM_W-1:0] ABOVE_OFFSET = -PULL_IN_MAX - 1;
  localparam logic signed [DIFF_W-1:0] ACC_MAX = (DIFF_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [DIFF_W-1:0] ACC_MIN = -(DIFF_W'(1) <<< (ACC_W - 1));

  typedef logic signed [ACC_W-1:0] acc_t;

  // R(n) in 64ths: T x 2^shift, plus 4T + T where extra is set (21 = 16 + 4 + 1)
  function automatic logic [2:0] share_shift(input logic [MEMBERS_W-1:0] members);
    unique case (members)
      MEMBERS_W'(1): return 3'd6;
      MEMBERS_W'(2): return 3'd5;
      default: return 3'd4;
    endcase
  endfunction

  function automatic logic share_extra(input logic [MEMBERS_W-1:0] members);
    return members == MEMBERS_W'(3);
  endfunction

  // state
  logic valid_q;
  logic confirmed_h_q;
  acc_t head_q;
  acc_t shared_q;
  logic [NUM_BEAMS-1:0] confirmed_q;
  logic [NUM_BEAMS-1:0] member_q;
  logic [NUM_BEAMS-1:0] alone_q;
  logic [NUM_BEAMS-1:0] restart_q;
  logic [NUM_BEAMS-1:0][RUN_W-1:0] count_q;
  logic [NUM_BEAMS-1:0][STROBE_W-1:0] strobes_q;
  logic [NUM_BEAMS-1:0][FRAMES_W-1:0] frames_q;
  logic [STROBE_W-1:0] frame_last_q;

  // frame length in strobes, clamped as the framer does
  logic [FRAME_BEATS_W-1:0] beats;

  always_comb begin
    beats = frame_beats_i;
    if (frame_beats_i < FRAME_BEATS_W'(FRAME_BEATS_MIN)) beats = FRAME_BEATS_W'(FRAME_BEATS_MIN);
    else if (frame_beats_i > FRAME_BEATS_W'(FRAME_BEATS_MAX))
      beats = FRAME_BEATS_W'(FRAME_BEATS_MAX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frame_last_q <= STROBE_W'(FRAME_BEATS_MIN * BEAT_BITS - 1);
    else frame_last_q <= (STROBE_W'(beats) << $clog2(BEAT_BITS)) - 1'b1;
  end

  // shared pull-in set and the window results of its members
  logic [NUM_BEAMS-1:0] member;
  logic [NUM_BEAMS-1:0] parked;
  logic [NUM_BEAMS-1:0] result;
  logic [MEMBERS_W-1:0] members;
  logic lock;

  always_comb begin
    members = '0;
    lock = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      member[b] = cfg_i.aid_en && !valid_q && !alone_q[b] && frame_i[b].active &&
          beam_i[b].pull_in && !beam_i[b].held;
      parked[b] = cfg_i.aid_en && !valid_q && !alone_q[b] && frame_i[b].active &&
          beam_i[b].state == LOOP_PULL_IN && beam_i[b].held;
      result[b] = member[b] && beam_i[b].result;
      members = members + MEMBERS_W'(member[b]);
      lock = lock || (result[b] && beam_i[b].result_good);
    end
  end

  // confirmation runs
  logic [RUN_W-1:0] confirm_thr;
  logic [NUM_BEAMS-1:0] in_track;
  logic [NUM_BEAMS-1:0][RUN_W-1:0] count_next;
  logic [NUM_BEAMS-1:0] confirmed_next;
  logic [NUM_BEAMS-1:0] confirm_new;
  logic [NUM_BEAMS-1:0] confirm_lost;

  assign confirm_thr = (cfg_i.confirm_frames == '0) ? RUN_W'(1) : cfg_i.confirm_frames;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      in_track[b]   = cfg_i.aid_en && frame_i[b].active && beam_i[b].state == LOOP_TRACK;
      count_next[b] = count_q[b];
      if (!in_track[b] || frame_i[b].lost) count_next[b] = '0;
      else if (frame_i[b].mark && count_q[b] != COUNT_MAX) count_next[b] = count_q[b] + 1'b1;
      confirmed_next[b] = in_track[b] && count_next[b] >= confirm_thr;
      confirm_new[b] = confirmed_next[b] && !confirmed_q[b];
      confirm_lost[b] = confirmed_q[b] && !confirmed_next[b];
    end
  end

  // aided frames without confirmation
  logic [NUM_BEAMS-1:0] aided;
  logic [NUM_BEAMS-1:0] counting;
  logic [NUM_BEAMS-1:0] frame_end;
  logic [NUM_BEAMS-1:0] limit_reached;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      aided[b] = cfg_i.aid_en && valid_q && !alone_q[b] && frame_i[b].active;
      counting[b] = aided[b] && !confirmed_q[b];
      frame_end[b] = counting[b] && frame_i[b].strobe && strobes_q[b] == frame_last_q;
      limit_reached[b] = frame_end[b] && cfg_i.aided_limit != '0 && !confirmed_next[b] &&
          {1'b0, frames_q[b]} + 1'b1 >= {1'b0, cfg_i.aided_limit};
    end
  end

  // drops
  logic drop_empty;
  logic drop_edge;
  logic drop_limit;
  logic drop_off;
  logic drop;
  logic [NUM_BEAMS-1:0] at_edge;
  logic [NUM_BEAMS-1:0] go_alone;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) at_edge[b] = beam_i[b].at_edge;
  end

  assign drop_empty = valid_q && confirmed_h_q && confirmed_next == '0;
  assign drop_edge = valid_q && |(confirm_lost & at_edge);
  assign drop_limit = valid_q && !confirmed_h_q && |limit_reached;
  assign drop_off = valid_q && !cfg_i.aid_en;
  assign drop = drop_empty || drop_edge || drop_limit || drop_off;
  assign go_alone = (valid_q && confirmed_h_q && !drop) ? limit_reached : '0;

  // per-beam registers
  logic [NUM_BEAMS-1:0] kept;
  logic [NUM_BEAMS-1:0] restart_next;

  // a beam that loses its confirmation in the cycle of the drop is ordered back as well, because
  // it may sit off frequency in TRACK without being at its edge in that cycle
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      kept[b] = confirmed_q[b] && !at_edge[b] && (confirmed_next[b] || !cfg_i.aid_en);
      restart_next[b] = frame_i[b].active && (go_alone[b] || (drop && !kept[b]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirmed_q <= '0;
      member_q <= '0;
      alone_q <= '0;
      restart_q <= '0;
      count_q <= '0;
      strobes_q <= '0;
      frames_q <= '0;
    end else begin
      confirmed_q <= drop ? '0 : confirmed_next;
      member_q <= member;
      restart_q <= restart_next;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        count_q[b] <= drop ? '0 : count_next[b];

        if (drop || !frame_i[b].active || confirmed_next[b]) alone_q[b] <= 1'b0;
        else if (go_alone[b]) alone_q[b] <= 1'b1;

        if (drop || go_alone[b] || !counting[b]) begin
          strobes_q[b] <= '0;
          frames_q[b]  <= '0;
        end else if (frame_end[b]) begin
          strobes_q[b] <= '0;
          if (frames_q[b] != FRAMES_MAX) frames_q[b] <= frames_q[b] + 1'b1;
        end else if (frame_i[b].strobe) begin
          strobes_q[b] <= strobes_q[b] + 1'b1;
        end
      end
    end
  end

  // shared integrator pipeline: pair sums, total, two scaling stages, then S
  logic signed [FD_STEP_W-1:0] step[NUM_BEAMS];
  logic signed [PAIR_W-1:0] pair[2];
  logic signed [PAIR_W-1:0] pair_low_q, pair_high_q;
  logic [MEMBERS_W-1:0] members_a_q, members_b_q, members_c_q, members_d_q;
  logic lock_a_q, lock_b_q, lock_c_q, lock_d_q;
  logic signed [TOTAL_W-1:0] total_q, total_c_q;
  logic signed [SCALED_W-1:0] part_q, scaled_q;
  logic extra_c_q;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) step[b] = result[b] ? beam_i[b].step : '0;
    for (int p = 0; p < 2; p++) begin
      pair[p] = '0;
      for (int b = 2 * p; b < 2 * p + 2 && b < NUM_BEAMS; b++) pair[p] = pair[p] + PAIR_W'(step[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_low_q  <= '0;
      pair_high_q <= '0;
      members_a_q <= '0;
      lock_a_q    <= 1'b0;
      total_q     <= '0;
      members_b_q <= '0;
      lock_b_q    <= 1'b0;
      part_q      <= '0;
      total_c_q   <= '0;
      extra_c_q   <= 1'b0;
      members_c_q <= '0;
      lock_c_q    <= 1'b0;
      scaled_q    <= '0;
      members_d_q <= '0;
      lock_d_q    <= 1'b0;
    end else begin
      pair_low_q <= pair[0];
      pair_high_q <= pair[1];
      members_a_q <= members;
      lock_a_q <= lock;

      total_q <= TOTAL_W'(pair_low_q) + TOTAL_W'(pair_high_q);
      members_b_q <= members_a_q;
      lock_b_q <= lock_a_q;

      part_q <= (SCALED_W'(total_q) <<< share_shift(
          members_b_q
      )) + (share_extra(
          members_b_q
      ) ? SCALED_W'(total_q) <<< 2 : '0);
      total_c_q <= total_q;
      extra_c_q <= share_extra(members_b_q);
      members_c_q <= members_b_q;
      lock_c_q <= lock_b_q;

      scaled_q <= part_q + (extra_c_q ? SCALED_W'(total_c_q) : '0);
      members_d_q <= members_c_q;
      lock_d_q <= lock_c_q;
    end
  end

  // the range test runs as two more sums beside S + delta, to keep one add deep
  logic signed [SUM_W-1:0] delta;
  acc_t shared_sum;
  logic signed [SUM_W-1:0] shared_above;
  logic signed [SUM_W-1:0] shared_below;
  logic shared_out;
  acc_t shared_next;
  acc_t shared_d;

  assign delta = SUM_W'(scaled_q) <<< (ACC_FRAC - SCALE_SHIFT);
  assign shared_sum = shared_q + ACC_W'(delta);
  assign shared_above = SUM_W'(shared_q) + delta + ABOVE_OFFSET;
  assign shared_below = SUM_W'(shared_q) + delta + PULL_IN_MAX;
  assign shared_out = !shared_above[SUM_W-1] || shared_below[SUM_W-1];
  assign shared_next = shared_out ? '0 : shared_sum;

  // a set emptied by holds keeps S, so that its beams rejoin where they left it
  always_comb begin
    if (!cfg_i.aid_en || drop) shared_d = '0;
    else if (valid_q) shared_d = shared_q;
    else if (members_d_q != '0) shared_d = shared_next;
    else if (member != '0 || parked != '0) shared_d = shared_q;
    else shared_d = '0;
  end

  // round-robin steps of a confirmed H, a pick cycle then an apply cycle
  logic stepping;
  logic apply_q;
  logic [BEAM_W-1:0] last_q;
  logic [BEAM_W-1:0] pick;
  logic pick_found;
  logic signed [DIFF_W-1:0] diff_q;
  acc_t pick_acc;
  logic signed [DIFF_W-1:0] head_step;

  assign stepping = valid_q && confirmed_h_q && !drop;

  always_comb begin
    pick = last_q;
    pick_found = 1'b0;
    for (int i = NUM_BEAMS; i >= 1; i--) begin
      logic [BEAM_W:0] index;
      index = {1'b0, last_q} + (BEAM_W + 1)'(i);
      if (index >= (BEAM_W + 1)'(NUM_BEAMS)) index = index - (BEAM_W + 1)'(NUM_BEAMS);
      if (confirmed_q[index[BEAM_W-1:0]]) begin
        pick = index[BEAM_W-1:0];
        pick_found = 1'b1;
      end
    end
    pick_acc = beam_i[pick].acc;
  end

  assign head_step = DIFF_W'(head_q) + (diff_q >>> cfg_i.step_shift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      last_q  <= BEAM_W'(NUM_BEAMS - 1);
      diff_q  <= '0;
    end else if (!stepping) begin
      apply_q <= 1'b0;
      last_q  <= BEAM_W'(NUM_BEAMS - 1);
    end else if (apply_q) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= pick_found;
      last_q  <= pick;
      diff_q  <= DIFF_W'(pick_acc) - DIFF_W'(head_q);
    end
  end

  // head frequency
  logic [BEAM_W-1:0] first_new;
  acc_t first_acc;

  always_comb begin
    first_new = '0;
    for (int b = NUM_BEAMS - 1; b >= 0; b--) if (confirm_new[b]) first_new = BEAM_W'(b);
    first_acc = beam_i[first_new].acc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      confirmed_h_q <= 1'b0;
      head_q <= '0;
      shared_q <= '0;
    end else begin
      shared_q <= shared_d;
      if (drop) begin
        valid_q <= 1'b0;
        confirmed_h_q <= 1'b0;
        head_q <= '0;
      end else if (!confirmed_h_q && |confirm_new) begin
        valid_q <= 1'b1;
        confirmed_h_q <= 1'b1;
        if (!valid_q) head_q <= first_acc;
      end else if (!valid_q && cfg_i.aid_en && lock_d_q && members_d_q != '0) begin
        valid_q <= 1'b1;
        head_q  <= shared_next;
      end else if (stepping && apply_q) begin
        head_q <= ACC_W'(head_step);
      end
    end
  end

  // outputs, one cycle after the state they show
  localparam int unsigned WINDOW_W = ACC_W + 1;

  logic signed [WINDOW_W-1:0] window;
  logic signed [WINDOW_W-1:0] low_sum;
  logic signed [WINDOW_W-1:0] high_sum;
  acc_t low;
  acc_t high;
  hf_aid_t [NUM_BEAMS-1:0] aid_q;

  assign window = WINDOW_W'({cfg_i.window, HF_WINDOW_SHIFT'(0)});
  assign low_sum = WINDOW_W'(head_q) - window;
  assign high_sum = WINDOW_W'(head_q) + window;
  assign low = (low_sum < WINDOW_W'(ACC_MIN)) ? ACC_W'(ACC_MIN) : ACC_W'(low_sum);
  assign high = (high_sum > WINDOW_W'(ACC_MAX)) ? ACC_W'(ACC_MAX) : ACC_W'(high_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aid_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        aid_q[b] <= '{
            aid: valid_q && !alone_q[b],
            valid: valid_q,
            member: member[b],
            restart: restart_q[b],
            freq: head_q,
            low: low,
            high: high,
            shared: shared_q
        };
      end
    end
  end

  assign aid_o = aid_q;

  always_comb begin
    status_o = '0;
    status_o.valid = valid_q;
    status_o.confirmed = confirmed_h_q;
    status_o.confirmed_set[NUM_BEAMS-1:0] = confirmed_q;
    status_o.shared_set[NUM_BEAMS-1:0] = member_q;
    status_o.alone_set[NUM_BEAMS-1:0] = alone_q;
    status_o.freq = head_q[ACC_W-1-:FREQ_W];
    status_o.shared_freq = shared_q[ACC_W-1-:FREQ_W];
  end

  initial begin
    if (NUM_BEAMS < 2 || NUM_BEAMS > 4) $fatal(1, "nrc_head_freq: R(n) is tabled for 2 to 4 beams");
  end

  // invariants
  `NRC_ASSERT(a_confirmed_is_valid, confirmed_h_q |-> valid_q, clk_i, rst_ni)
  `NRC_ASSERT(a_confirmed_set, confirmed_h_q == (confirmed_q != '0), clk_i, rst_ni)
  `NRC_ASSERT(a_invalid_at_zero, !valid_q |-> head_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_alone_needs_confirmed, alone_q != '0 |-> confirmed_h_q, clk_i, rst_ni)
  `NRC_ASSERT(a_members_without_h, member != '0 |-> !valid_q && cfg_i.aid_en, clk_i, rst_ni)
  `NRC_ASSERT(a_alone_not_member, (member & alone_q) == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_shared_in_range,
              SUM_W'(shared_q) <= PULL_IN_MAX && SUM_W'(shared_q) >= -PULL_IN_MAX, clk_i, rst_ni)
  `NRC_ASSERT(
      a_provisional_in_range,
      valid_q && !confirmed_h_q |-> SUM_W'(head_q) <= PULL_IN_MAX && SUM_W'(head_q) >= -PULL_IN_MAX,
      clk_i, rst_ni)
  `NRC_ASSERT(a_provisional_held, valid_q && !confirmed_h_q && !drop |=> $stable(head_q), clk_i,
              rst_ni)
  `NRC_ASSERT(a_members_counted, members_d_q <= MEMBERS_W'(NUM_BEAMS), clk_i, rst_ni)
  `NRC_ASSERT(a_aid_off_drops, !cfg_i.aid_en |=> !valid_q && shared_q == '0 && confirmed_q == '0,
              clk_i, rst_ni)
  `NRC_ASSERT(a_drop_clears,
              drop |=> !valid_q && confirmed_q == '0 && alone_q == '0 && shared_q == '0, clk_i,
              rst_ni)
  `NRC_ASSERT(a_step_only_confirmed, apply_q |-> valid_q && confirmed_h_q, clk_i, rst_ni)
  `NRC_ASSERT(a_restart_cause, restart_q != '0 |-> $past(drop) || $past(go_alone != '0), clk_i,
              rst_ni)
  `NRC_ASSERT(a_valid_has_source,
              valid_q |-> confirmed_h_q ? confirmed_q != '0 : head_q == shared_q, clk_i, rst_ni)
  `NRC_ASSERT(a_valid_rises_on_source, valid_q && !$past(valid_q) |-> $past(confirm_new != '0)
                                       || $past(lock_d_q), clk_i, rst_ni)
  `NRC_ASSERT(a_held_not_counted, members == MEMBERS_W'($countones(member)
              ) && (member & parked) == '0, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_aid_known, aid_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)

  // a step moves H toward the picked integrator and never past it
  logic signed [DIFF_W-1:0] head_move;
  assign head_move = head_step - DIFF_W'(head_q);

  `NRC_ASSERT(
      a_step_toward,
      stepping && apply_q |-> (diff_q >= 0) ? (head_move >= 0 && head_move <= diff_q) : (head_move < 0 && head_move >= diff_q),
      clk_i, rst_ni)

  // events in one cycle
  `NRC_ASSERT(a_first_confirm_lower,
              !valid_q && !drop && confirm_new != '0 |=> confirmed_h_q && head_q == $past(first_acc
                                                                                             ),
              clk_i, rst_ni)
  `NRC_ASSERT(a_provisional_confirmed,
              valid_q && !confirmed_h_q && !drop && confirm_new != '0 |=> confirmed_h_q && $stable
              (head_q), clk_i, rst_ni)
  `NRC_ASSERT(
      a_lost_with_confirm,
      confirmed_h_q && confirm_lost != '0 && confirm_new != '0 && !drop_edge && cfg_i.aid_en |=> confirmed_h_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_drop_beats_confirm, drop && confirm_new != '0 |=> confirmed_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(
      a_lock_takes_shared,
      !valid_q && cfg_i.aid_en && lock_d_q && members_d_q != '0 && confirm_new == '0 |=> valid_q && !confirmed_h_q && head_q == shared_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_confirm_beats_lock,
              !valid_q && lock_d_q && confirm_new != '0 && !drop |=> confirmed_h_q, clk_i, rst_ni)

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_check
    `NRC_ASSERT(a_confirmed_in_track, confirmed_q[b] |-> $past(in_track[b]), clk_i, rst_ni)
    `NRC_ASSERT(a_member_runs,
                member_q[b] |-> $past(frame_i[b].active && beam_i[b].pull_in && !beam_i[b].held),
                clk_i, rst_ni)
    `NRC_ASSERT(a_mark_or_loss, !(frame_i[b].mark && frame_i[b].lost), clk_i, rst_ni)
    `NRC_ASSERT(a_alone_unaided, alone_q[b] |=> !aid_o[b].aid, clk_i, rst_ni)
    `NRC_ASSERT(a_held_out_of_set, beam_i[b].held |-> !member[b] && !result[b], clk_i, rst_ni)
    `NRC_ASSERT(a_aid_needs_valid, aid_o[b].aid |-> aid_o[b].valid, clk_i, rst_ni)
    `NRC_ASSERT(a_parked_keeps_shared,
                parked[b] && cfg_i.aid_en && !drop && member == '0 && members_d_q == '0 |=> $stable(
                    shared_q
                ),
                clk_i, rst_ni)
    `NRC_ASSERT(a_lost_ordered_back,
                drop && confirm_lost[b] && cfg_i.aid_en && frame_i[b].active |=> restart_q[b],
                clk_i, rst_ni)
  end

  `NRC_COVER(c_drop_empty, drop_empty, clk_i, rst_ni)
  `NRC_COVER(c_drop_edge, drop_edge, clk_i, rst_ni)
  `NRC_COVER(c_drop_limit, drop_limit, clk_i, rst_ni)
  `NRC_COVER(c_drop_off, drop_off, clk_i, rst_ni)
  `NRC_COVER(c_two_confirmed, $countones(confirm_new) >= 2, clk_i, rst_ni)
  `NRC_COVER(c_alone, go_alone != '0, clk_i, rst_ni)
  `NRC_COVER(c_lost_with_confirm, confirm_lost != '0 && confirm_new != '0, clk_i, rst_ni)

  for (genvar n = 1; n <= NUM_BEAMS; n++) begin : g_lock_cover
    `NRC_COVER(c_lock, !valid_q && lock_d_q && members_d_q == MEMBERS_W'(n), clk_i, rst_ni)
  end

endmodule
