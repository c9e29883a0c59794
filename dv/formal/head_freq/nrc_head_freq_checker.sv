`include "nrc_assert.svh"

module nrc_head_freq_checker
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input hf_cfg_t                         cfg_i,
    input logic        [FRAME_BEATS_W-1:0] frame_beats_i,
    input hf_beam_t    [    NUM_BEAMS-1:0] beam_i,
    input hf_frame_t   [    NUM_BEAMS-1:0] frame_i,
    input logic                            valid_q,
    input logic                            confirmed_h_q,
    input logic signed [        ACC_W-1:0] head_q,
    input logic signed [        ACC_W-1:0] shared_q,
    input logic        [    NUM_BEAMS-1:0] confirmed_q,
    input logic        [    NUM_BEAMS-1:0] alone_q,
    input logic                            drop,
    input logic        [    NUM_BEAMS-1:0] go_alone,
    input logic                            move,
    input logic                            last_shot
);

  localparam int unsigned SUM_W = ACC_W + 1;
  localparam logic signed [SUM_W-1:0] PULL_IN_MAX = SUM_W'(PULL_IN_RANGE) <<< ACC_FRAC;
  localparam int unsigned STROBE_W = $clog2(FRAME_BEATS_MAX * BEAT_BITS);
  localparam int unsigned FRAMES_W = 8;

  typedef logic signed [ACC_W-1:0] acc_t;

  // sources of H in the cycle before, a provisional H from the move of the last shot
  logic [NUM_BEAMS-1:0] in_track, ends;
  logic [3:0] confirm_frames_q;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      in_track[b] = cfg_i.aid_en && frame_i[b].active && beam_i[b].state == LOOP_TRACK;
      ends[b] = confirmed_q[b] &&
          (!in_track[b] || frame_i[b].lost || cfg_i.confirm_frames != confirm_frames_q);
    end
  end

  // aided frames of every beam that is aided without confirmation
  logic [FRAME_BEATS_W-1:0] beats;
  logic [STROBE_W-1:0] frame_last_q;
  logic [NUM_BEAMS-1:0] counting, frame_end, at_limit;
  logic [NUM_BEAMS-1:0][STROBE_W-1:0] strobes_q;
  logic [NUM_BEAMS-1:0][FRAMES_W-1:0] frames_q;

  always_comb begin
    beats = frame_beats_i;
    if (beats < FRAME_BEATS_W'(FRAME_BEATS_MIN)) beats = FRAME_BEATS_W'(FRAME_BEATS_MIN);
    if (beats > FRAME_BEATS_W'(FRAME_BEATS_MAX)) beats = FRAME_BEATS_W'(FRAME_BEATS_MAX);
    for (int b = 0; b < NUM_BEAMS; b++) begin
      counting[b] = cfg_i.aid_en && valid_q && !alone_q[b] && frame_i[b].active && !confirmed_q[b];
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
    end else begin
      frame_last_q <= STROBE_W'(32'(beats) * BEAT_BITS - 1);
      for (int b = 0; b < NUM_BEAMS; b++) begin
        if (!counting[b] || drop || go_alone[b]) begin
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

  // history
  logic last_move_q;
  logic past_valid_q, past_confirmed_q, aid_en_q, ended_q, limit_q;
  acc_t head_past_q;
  logic [NUM_BEAMS-1:0] in_track_q, confirmed_past_q, confirmed_past2_q;
  acc_t acc_q [NUM_BEAMS];
  acc_t acc2_q[NUM_BEAMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_move_q <= 1'b0;
      past_valid_q <= 1'b0;
      past_confirmed_q <= 1'b0;
      aid_en_q <= 1'b0;
      ended_q <= 1'b0;
      limit_q <= 1'b0;
      head_past_q <= '0;
      in_track_q <= '0;
      confirmed_past_q <= '0;
      confirmed_past2_q <= '0;
      confirm_frames_q <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        acc_q[b]  <= '0;
        acc2_q[b] <= '0;
      end
    end else begin
      last_move_q <= move && last_shot;
      past_valid_q <= valid_q;
      past_confirmed_q <= confirmed_h_q;
      aid_en_q <= cfg_i.aid_en;
      ended_q <= ends != '0;
      limit_q <= at_limit != '0;
      head_past_q <= head_q;
      in_track_q <= in_track;
      confirmed_past_q <= confirmed_q;
      confirmed_past2_q <= confirmed_past_q;
      confirm_frames_q <= cfg_i.confirm_frames;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        acc_q[b]  <= beam_i[b].acc;
        acc2_q[b] <= acc_q[b];
      end
    end
  end

  // the change of H in this cycle by its kind
  logic dropped, provisional, first, stepped, step_ok, first_ok;

  assign dropped = past_valid_q && !valid_q;
  assign provisional = !past_valid_q && valid_q && !confirmed_h_q;
  assign first = !past_confirmed_q && confirmed_h_q;
  assign stepped = past_valid_q && past_confirmed_q && valid_q && confirmed_h_q &&
      head_q != head_past_q;

  always_comb begin
    step_ok  = 1'b0;
    first_ok = 1'b0;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      if (confirmed_past2_q[b] && ((head_q >= head_past_q && head_q <= acc2_q[b]) ||
          (head_q <= head_past_q && head_q >= acc2_q[b])))
        step_ok = 1'b1;
      if (confirmed_q[b] && in_track_q[b] && head_q == acc_q[b]) first_ok = 1'b1;
    end
  end

  `NRC_ASSERT(a_hf_valid_aided, valid_q |-> aid_en_q, clk_i, rst_ni)
  `NRC_ASSERT(a_hf_provisional_source,
              provisional |-> last_move_q && aid_en_q && head_q == shared_q, clk_i, rst_ni)
  `NRC_ASSERT(
      a_hf_provisional_range,
      valid_q && !confirmed_h_q |-> SUM_W'(head_q) <= PULL_IN_MAX && SUM_W'(head_q) >= -PULL_IN_MAX,
      clk_i, rst_ni)
  `NRC_ASSERT(a_hf_first_source, first |-> (past_valid_q ? head_q == head_past_q : first_ok),
              clk_i, rst_ni)
  `NRC_ASSERT(a_hf_step_toward, stepped |-> step_ok, clk_i, rst_ni)
  `NRC_ASSERT(
      a_hf_kept,
      past_valid_q && valid_q && !first && !(past_confirmed_q && confirmed_h_q) |-> head_q == head_past_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_hf_drop_provisional, dropped && !past_confirmed_q |-> !aid_en_q || limit_q, clk_i,
              rst_ni)
  `NRC_ASSERT(a_hf_drop_confirmed, dropped && past_confirmed_q |-> !aid_en_q || ended_q, clk_i,
              rst_ni)

endmodule

bind nrc_head_freq nrc_head_freq_checker #(.NUM_BEAMS(NUM_BEAMS)) u_head_freq_checker (.*);
