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
  localparam int unsigned PAIRS = 2;
  localparam int unsigned PAIR_W = PH_SUM_W + 1;
  localparam int unsigned TOTAL_W = PH_SUM_W + 2;
  localparam int unsigned SHOT_W = 40;
  localparam int unsigned MOVE_W = 33;
  localparam int unsigned SUM_W = ACC_W + 3;
  localparam int unsigned GATHER_W = 7;
  localparam int unsigned SHOT_NUM_W = 2;
  localparam int unsigned LOAD_DELAY = 3;
  localparam int unsigned DIFF_W = ACC_W + 1;

  localparam logic [RUN_W-1:0] COUNT_MAX = '1;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;
  localparam logic signed [SUM_W-1:0] PULL_IN_MAX = SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam logic signed [SUM_W-1:0] ABOVE_OFFSET = -PULL_IN_MAX - 1;
  localparam logic signed [DIFF_W-1:0] ACC_MAX = (DIFF_W'(1) <<< (ACC_W - 1)) - 1;
  localparam logic signed [DIFF_W-1:0] ACC_MIN = -(DIFF_W'(1) <<< (ACC_W - 1));

  typedef logic signed [ACC_W-1:0] acc_t;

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

  // shared pull-in set
  logic [NUM_BEAMS-1:0] member;
  logic [NUM_BEAMS-1:0] parked;
  logic [MEMBERS_W-1:0] members;

  always_comb begin
    members = '0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      member[b] = cfg_i.aid_en && !valid_q && !alone_q[b] && frame_i[b].active &&
          beam_i[b].pull_in && !beam_i[b].held;
      parked[b] = cfg_i.aid_en && !valid_q && !alone_q[b] && frame_i[b].active &&
          beam_i[b].state == LOOP_PULL_IN && beam_i[b].held;
      members = members + MEMBERS_W'(member[b]);
    end
  end

  // the run-length window results of the beams play no part in the shared pull-in
  logic unused_results;

  always_comb begin
    unused_results = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      unused_results = unused_results ^ beam_i[b].result ^ beam_i[b].result_good ^ (^beam_i[b].step);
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

  // phasor results of a shot, counted while gathering and not within two cycles of a start
  logic restart;
  logic move;
  logic start;
  logic last_shot;
  logic accepting;
  logic shot_end;
  logic gathering_q;
  logic primed_q;
  logic [1:0] start_q;
  logic [LOAD_DELAY-1:0] load_q;
  logic [SHOT_NUM_W-1:0] shot_q, shot_next;
  logic [HF_BLOCK_W-1:0] block_q, block_next;
  logic [HF_WINDOW_W-1:0] window_q, window_next;
  logic [GATHER_W-1:0] gathered_q;
  logic [GATHER_W-1:0] gathered;
  logic [GATHER_W-1:0] per_member;
  logic [GATHER_W-1:0] results_thr;
  logic [SHOT_NUM_W:0] shots_thr;
  logic [NUM_BEAMS-1:0] offered;
  logic [MEMBERS_W-1:0] offered_count;
  logic angle_done;

  assign accepting = gathering_q && start_q == '0;

  always_comb begin
    offered_count = '0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      offered[b] = accepting && beam_i[b].phasor;
      offered_count = offered_count + MEMBERS_W'(offered[b]);
    end
  end

  // a shot takes shot_results windows of every member of the cycle, so that its length does not
  // depend on the number of members
  assign per_member = (cfg_i.shot_results == '0) ? GATHER_W'(1) : GATHER_W'(cfg_i.shot_results);

  always_comb begin
    results_thr = per_member;
    for (int n = 2; n <= NUM_BEAMS; n++) begin
      if (members == MEMBERS_W'(n)) results_thr = GATHER_W'(per_member * n);
    end
  end

  assign gathered = gathered_q + GATHER_W'(offered_count);
  assign shot_end = accepting && gathered >= results_thr;

  // a start comes with every move and in every cycle without members
  assign shots_thr = (cfg_i.shots == '0) ? (SHOT_NUM_W + 1)'(1) : {1'b0, cfg_i.shots};
  assign last_shot = {1'b0, shot_q} + 1'b1 >= shots_thr;
  assign restart = members == '0;
  assign move = angle_done;
  // the first cycle after reset starts a shot as well, so the shot fields are always taken from
  // the register
  assign start = restart || move || !primed_q;

  always_comb begin
    if (restart || last_shot || !primed_q) shot_next = '0;
    else shot_next = shot_q + 1'b1;
    unique case (shot_next)
      SHOT_NUM_W'(1): block_next = cfg_i.block[1];
      SHOT_NUM_W'(2): block_next = cfg_i.block[2];
      default: block_next = cfg_i.block[0];
    endcase
    if (block_next < HF_BLOCK_W'(HF_BLOCK_MIN)) block_next = HF_BLOCK_W'(HF_BLOCK_MIN);
    window_next = cfg_i.win_shift;
    if (cfg_i.win_shift > HF_WINDOW_W'(HF_WINDOW_MAX)) window_next = HF_WINDOW_W'(HF_WINDOW_MAX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gathering_q <= 1'b1;
      primed_q <= 1'b0;
      start_q <= '0;
      load_q <= '0;
      shot_q <= '0;
      block_q <= HF_BLOCK_W'(HF_BLOCK_MIN);
      window_q <= '0;
      gathered_q <= '0;
    end else begin
      primed_q <= 1'b1;
      start_q  <= {start_q[0], start};
      load_q   <= start ? '0 : {load_q[LOAD_DELAY-2:0], shot_end};
      if (start) begin
        gathering_q <= 1'b1;
        shot_q <= shot_next;
        block_q <= block_next;
        window_q <= window_next;
        gathered_q <= '0;
      end else if (shot_end) begin
        gathering_q <= 1'b0;
        gathered_q  <= '0;
      end else if (accepting) begin
        gathered_q <= gathered;
      end
    end
  end

  // shot sum, pairs by the end of u, total by u + 1, into the sum at u + 2
  logic signed [PAIR_W-1:0] pair_re  [PAIRS];
  logic signed [PAIR_W-1:0] pair_im  [PAIRS];
  logic signed [PAIR_W-1:0] pair_re_q[PAIRS];
  logic signed [PAIR_W-1:0] pair_im_q[PAIRS];
  logic signed [TOTAL_W-1:0] total_re_q, total_im_q;
  logic signed [SHOT_W-1:0] shot_re_q, shot_im_q;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_re[p] = '0;
      pair_im[p] = '0;
      for (int b = 2 * p; b < 2 * p + 2 && b < NUM_BEAMS; b++) begin
        if (offered[b]) begin
          pair_re[p] = pair_re[p] + PAIR_W'(beam_i[b].phasor_re);
          pair_im[p] = pair_im[p] + PAIR_W'(beam_i[b].phasor_im);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_re_q[p] <= '0;
        pair_im_q[p] <= '0;
      end
      total_re_q <= '0;
      total_im_q <= '0;
      shot_re_q  <= '0;
      shot_im_q  <= '0;
    end else if (start) begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_re_q[p] <= '0;
        pair_im_q[p] <= '0;
      end
      total_re_q <= '0;
      total_im_q <= '0;
      shot_re_q  <= '0;
      shot_im_q  <= '0;
    end else begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_re_q[p] <= pair_re[p];
        pair_im_q[p] <= pair_im[p];
      end
      total_re_q <= TOTAL_W'(pair_re_q[0]) + TOTAL_W'(pair_re_q[1]);
      total_im_q <= TOTAL_W'(pair_im_q[0]) + TOTAL_W'(pair_im_q[1]);
      shot_re_q  <= shot_re_q + SHOT_W'(total_re_q);
      shot_im_q  <= shot_im_q + SHOT_W'(total_im_q);
    end
  end

  // angle of the shot sum, from u + 3 to the move in u + 37
  logic signed [MOVE_W-1:0] angle_move;

  nrc_phasor_angle #(
      .SHOT_W(SHOT_W),
      .MOVE_W(MOVE_W)
  ) u_angle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(restart),
      .load_i (load_q[LOAD_DELAY-1]),
      .re_i   (shot_re_q),
      .im_i   (shot_im_q),
      .block_i(block_q),
      .done_o (angle_done),
      .move_o (angle_move)
  );

  // the range tests run as two more sums beside S + move, to keep one add deep
  acc_t moved_sum;
  logic signed [SUM_W-1:0] moved_above;
  logic signed [SUM_W-1:0] moved_below;
  acc_t shared_moved;
  acc_t shared_d;

  assign moved_sum   = shared_q + ACC_W'(angle_move);
  assign moved_above = SUM_W'(shared_q) + SUM_W'(angle_move) + ABOVE_OFFSET;
  assign moved_below = SUM_W'(shared_q) + SUM_W'(angle_move) + PULL_IN_MAX;

  // a shot that overshoots the range stops at its edge, so the next shot starts from the right
  // side instead of from the nominal period
  always_comb begin
    if (!moved_above[SUM_W-1]) shared_moved = ACC_W'(PULL_IN_MAX);
    else if (moved_below[SUM_W-1]) shared_moved = ACC_W'(-PULL_IN_MAX);
    else shared_moved = moved_sum;
  end

  // a set emptied by holds keeps S, so that its beams rejoin where they left it
  always_comb begin
    if (!cfg_i.aid_en || drop) shared_d = '0;
    else if (valid_q) shared_d = shared_q;
    else if (restart) shared_d = (parked != '0) ? shared_q : '0;
    else if (move) shared_d = shared_moved;
    else shared_d = shared_q;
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
      end else if (!valid_q && cfg_i.aid_en && move && last_shot) begin
        valid_q <= 1'b1;
        head_q  <= shared_moved;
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
            shared: shared_q,
            pull: cfg_i.aid_en && !valid_q && !alone_q[b],
            start: start_q[0],
            block: block_q,
            window: window_q
        };
      end
    end
  end

  assign aid_o = aid_q;

  always_comb begin
    status_o = '0;
    status_o.valid = valid_q;
    status_o.confirmed = confirmed_h_q;
    status_o.shot = shot_q;
    status_o.confirmed_set[NUM_BEAMS-1:0] = confirmed_q;
    status_o.shared_set[NUM_BEAMS-1:0] = member_q;
    status_o.alone_set[NUM_BEAMS-1:0] = alone_q;
    status_o.freq = head_q[ACC_W-1-:FREQ_W];
    status_o.shared_freq = shared_q[ACC_W-1-:FREQ_W];
  end

  initial begin
    if (NUM_BEAMS < 2 || NUM_BEAMS > 2 * PAIRS) $fatal(1, "nrc_head_freq: 2 to 4 beams are summed");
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
  `NRC_ASSERT(a_members_counted, members <= MEMBERS_W'(NUM_BEAMS), clk_i, rst_ni)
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
                                       || $past(move && last_shot), clk_i, rst_ni)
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
      a_last_move_takes_shared,
      !valid_q && cfg_i.aid_en && move && last_shot && confirm_new == '0 |=> valid_q && !confirmed_h_q && head_q == shared_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_confirm_beats_last_move,
              !valid_q && move && last_shot && confirm_new != '0 && !drop |=> confirmed_h_q, clk_i,
              rst_ni)

  // shots
  logic signed [SHOT_W:0] shot_re_wide, shot_im_wide;

  assign shot_re_wide = (SHOT_W + 1)'(shot_re_q) + (SHOT_W + 1)'(total_re_q);
  assign shot_im_wide = (SHOT_W + 1)'(shot_im_q) + (SHOT_W + 1)'(total_im_q);

  `NRC_ASSERT(a_shared_moves_on_move,
              cfg_i.aid_en && !drop && !valid_q && !restart && !move |=> $stable(shared_q), clk_i,
              rst_ni)
  `NRC_ASSERT(a_shot_below_three, shot_q != SHOT_NUM_W'(3), clk_i, rst_ni)
  `NRC_ASSERT(a_shot_zero_when_empty, restart |=> shot_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_counted_while_gathering, !accepting && !start |=> $stable(gathered_q), clk_i,
              rst_ni)
  `NRC_ASSERT(
      a_start_clears,
      start |=> shot_re_q == '0 && shot_im_q == '0 && gathered_q == '0 && total_re_q == '0 && total_im_q == '0,
      clk_i, rst_ni)
  `NRC_ASSERT(
      a_shot_sum_bound,
      shot_re_wide[SHOT_W] == shot_re_wide[SHOT_W-1] && shot_im_wide[SHOT_W] == shot_im_wide[SHOT_W-1],
      clk_i, rst_ni)
  `NRC_ASSERT(a_move_after_gathering, move |-> !gathering_q, clk_i, rst_ni)

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_check
    `NRC_ASSERT(a_confirmed_in_track, confirmed_q[b] |-> $past(in_track[b]), clk_i, rst_ni)
    `NRC_ASSERT(a_member_runs,
                member_q[b] |-> $past(frame_i[b].active && beam_i[b].pull_in && !beam_i[b].held),
                clk_i, rst_ni)
    `NRC_ASSERT(a_mark_or_loss, !(frame_i[b].mark && frame_i[b].lost), clk_i, rst_ni)
    `NRC_ASSERT(a_alone_unaided, alone_q[b] |=> !aid_o[b].aid, clk_i, rst_ni)
    `NRC_ASSERT(a_held_out_of_set, beam_i[b].held |-> !member[b], clk_i, rst_ni)
    `NRC_ASSERT(a_aid_needs_valid, aid_o[b].aid |-> aid_o[b].valid, clk_i, rst_ni)
    `NRC_ASSERT(a_parked_keeps_shared,
                parked[b] && cfg_i.aid_en && !drop && member == '0 |=> $stable(shared_q), clk_i,
                rst_ni)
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

  `NRC_COVER(c_shot_overshoot, shot_end && gathered > results_thr, clk_i, rst_ni)
  `NRC_COVER(c_angle_dropped, restart && !gathering_q, clk_i, rst_ni)

  for (genvar n = 1; n <= NUM_BEAMS; n++) begin : g_provisional_cover
    `NRC_COVER(c_provisional, !valid_q && move && last_shot && members == MEMBERS_W'(n), clk_i,
               rst_ni)
  end

endmodule
