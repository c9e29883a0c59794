// Every input is free in every cycle within the rules of a beam's hf_o and a framer's events.
module nrc_head_freq_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter int unsigned BEAMS = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input hf_cfg_t                       cfg_i,
    input logic      [FRAME_BEATS_W-1:0] frame_beats_i,
    input hf_beam_t  [        BEAMS-1:0] beam_i,
    input hf_frame_t [        BEAMS-1:0] frame_i
);

  localparam int unsigned SUM_W = ACC_W + 1;
  localparam logic signed [SUM_W-1:0] PULL_IN_MAX = SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;

  typedef logic signed [ACC_W-1:0] acc_t;

  hf_aid_t [BEAMS-1:0] aid;
  hf_status_t status;

  nrc_head_freq #(
      .NUM_BEAMS(BEAMS)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_beats_i(frame_beats_i),
      .beam_i       (beam_i),
      .frame_i      (frame_i),
      .aid_o        (aid),
      .status_o     (status)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // rules of a beam and a framer
  always_comb begin
    for (int b = 0; b < BEAMS; b++) begin
      assume (beam_i[b].state != loop_state_e'(2'd3));
      assume (!beam_i[b].pull_in || (beam_i[b].state == LOOP_PULL_IN && !beam_i[b].held));
      assume (beam_i[b].pull_in || (!beam_i[b].result && !beam_i[b].result_good));
      assume (beam_i[b].result || beam_i[b].step == '0);
      assume (beam_i[b].state != LOOP_PULL_IN || !beam_i[b].at_edge);
      assume (!(frame_i[b].mark && frame_i[b].lost));
    end
  end

  // sources of H in the cycle before, a provisional H from the move of the last shot
  logic valid;
  logic confirmed;
  acc_t head;
  logic [BEAMS-1:0] in_track, ends;

  assign valid = dut.valid_q;
  assign confirmed = dut.confirmed_h_q;
  assign head = dut.head_q;

  logic [3:0] confirm_frames_q;

  always_comb begin
    for (int b = 0; b < BEAMS; b++) begin
      in_track[b] = cfg_i.aid_en && frame_i[b].active && beam_i[b].state == LOOP_TRACK;
      ends[b] = status.confirmed_set[b] &&
          (!in_track[b] || frame_i[b].lost || cfg_i.confirm_frames != confirm_frames_q);
    end
  end

  logic last_move_q;
  logic checked_q, stepped_q;
  logic valid_q, confirmed_q, aid_en_q, ended_q;
  acc_t head_q;
  logic [BEAMS-1:0] in_track_q, confirmed_set_q, confirmed_set2_q;
  acc_t acc_q [BEAMS];
  acc_t acc2_q[BEAMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_move_q <= 1'b0;
      checked_q   <= 1'b0;
      stepped_q   <= 1'b0;
    end else begin
      last_move_q <= dut.move && dut.last_shot;
      checked_q   <= 1'b1;
      stepped_q   <= checked_q;
    end
  end

  always_ff @(posedge clk_i) begin
    confirm_frames_q <= cfg_i.confirm_frames;
    valid_q <= valid;
    confirmed_q <= confirmed;
    aid_en_q <= cfg_i.aid_en;
    ended_q <= ends != '0;
    head_q <= head;
    in_track_q <= in_track;
    confirmed_set_q <= status.confirmed_set[BEAMS-1:0];
    confirmed_set2_q <= confirmed_set_q;
    for (int b = 0; b < BEAMS; b++) begin
      acc_q[b]  <= beam_i[b].acc;
      acc2_q[b] <= acc_q[b];
    end
  end

  // aided frames of every beam that is aided without confirmation, from the frame length
  localparam int unsigned STROBE_W = $clog2(FRAME_BEATS_MAX * BEAT_BITS);
  localparam int unsigned FRAMES_W = 8;

  logic [FRAME_BEATS_W-1:0] beats;
  logic [STROBE_W-1:0] frame_last_q;
  logic [BEAMS-1:0] counting, frame_end, at_limit;
  logic [BEAMS-1:0][STROBE_W-1:0] strobes_q;
  logic [BEAMS-1:0][FRAMES_W-1:0] frames_q;
  logic limit_q;

  always_comb begin
    beats = frame_beats_i;
    if (beats < FRAME_BEATS_W'(FRAME_BEATS_MIN)) beats = FRAME_BEATS_W'(FRAME_BEATS_MIN);
    if (beats > FRAME_BEATS_W'(FRAME_BEATS_MAX)) beats = FRAME_BEATS_W'(FRAME_BEATS_MAX);
    for (int b = 0; b < BEAMS; b++) begin
      counting[b] = cfg_i.aid_en && valid && !status.alone_set[b] && frame_i[b].active &&
          !status.confirmed_set[b];
      frame_end[b] = counting[b] && frame_i[b].strobe && strobes_q[b] == frame_last_q;
      at_limit[b] = frame_end[b] && cfg_i.aided_limit != '0 &&
          32'(frames_q[b]) + 1 >= 32'(cfg_i.aided_limit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_last_q <= STROBE_W'(FRAME_BEATS_MIN * BEAT_BITS - 1);
      strobes_q <= '0;
      frames_q <= '0;
      limit_q <= 1'b0;
    end else begin
      frame_last_q <= STROBE_W'(32'(beats) * BEAT_BITS - 1);
      limit_q <= at_limit != '0;
      for (int b = 0; b < BEAMS; b++) begin
        // the unit restarts the count in the cycle of a drop or a move to pull-in alone, which
        // show here only a cycle later
        if (!counting[b] || dut.drop || dut.go_alone[b]) begin
          strobes_q[b] <= '0;
          frames_q[b]  <= '0;
        end else if (frame_end[b]) begin
          strobes_q[b] <= '0;
          if (frames_q[b] != '1) frames_q[b] <= frames_q[b] + 1'b1;
        end else if (frame_i[b].strobe) begin
          strobes_q[b] <= strobes_q[b] + 1'b1;
        end
      end
    end
  end

  // the change of H in this cycle by its kind
  logic dropped, provisional, first, stepped, step_ok, first_ok;

  assign dropped = valid_q && !valid;
  assign provisional = !valid_q && valid && !confirmed;
  assign first = !confirmed_q && confirmed;
  assign stepped = valid_q && confirmed_q && valid && confirmed && head != head_q;

  always_comb begin
    step_ok  = 1'b0;
    first_ok = 1'b0;
    for (int b = 0; b < BEAMS; b++) begin
      if (confirmed_set2_q[b] && ((head >= head_q && head <= acc2_q[b]) ||
          (head <= head_q && head >= acc2_q[b])))
        step_ok = 1'b1;
      if (status.confirmed_set[b] && in_track_q[b] && head == acc_q[b]) first_ok = 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni && checked_q) begin
      // H and its validity
      a_invalid_zero : assert (valid || head == '0);
      a_valid_aided : assert (!valid || aid_en_q);
      a_provisional_source :
      assert (!provisional || (last_move_q && aid_en_q && head == dut.shared_q));
      a_provisional_range :
      assert (!valid || confirmed || (SUM_W'(head) <= PULL_IN_MAX && SUM_W'(head) >= -PULL_IN_MAX));
      a_provisional_held :
      assert (!(valid_q && !confirmed_q && valid && !confirmed) || head == head_q);
      a_first_source : assert (!first || (valid_q ? head == head_q : first_ok));
      a_confirmed_valid : assert (!confirmed || valid);
      a_step_toward : assert (!stepped || (stepped_q && step_ok));
      a_kept :
      assert (!(valid_q && valid) || head == head_q || first || (confirmed_q && confirmed));

      // drops
      a_drop_provisional : assert (!(dropped && !confirmed_q) || !aid_en_q || limit_q);
      a_drop_confirmed : assert (!(dropped && confirmed_q) || !aid_en_q || ended_q);

      // helpers
      a_confirmed_set : assert (confirmed == (status.confirmed_set[BEAMS-1:0] != '0));
      a_frames : assert (frames_q == dut.frames_q && strobes_q == dut.strobes_q);
      a_alone_set : assert (status.alone_set[BEAMS-1:0] == '0 || confirmed);
    end
  end

endmodule
