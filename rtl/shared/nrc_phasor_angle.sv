`include "nrc_assert.svh"

module nrc_phasor_angle
  import nrc_timing_pkg::*;
  import nrc_phasor_pkg::*;
#(
    parameter int unsigned SHOT_W = 38,
    parameter int unsigned MOVE_W = 33
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         load_i,
    input  logic signed [    SHOT_W-1:0] re_i,
    input  logic signed [    SHOT_W-1:0] im_i,
    input  logic        [HF_BLOCK_W-1:0] block_i,
    output logic                         done_o,
    output logic signed [    MOVE_W-1:0] move_o
);

  localparam int unsigned NORM_W = 24;
  localparam int unsigned NORM_STEPS = SHOT_W - NORM_W;
  localparam int unsigned VECTOR_W = NORM_W + 2;
  localparam int unsigned THETA_W = 16;
  localparam int unsigned THETA_SHIFT = ANGLE_W - THETA_W;
  localparam int unsigned TURN_SHIFT = 19;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned ITER_W = $clog2(ATAN_STEPS);

  // steps after the load cycle, which is the first normalization step
  localparam logic [STEP_W-1:0] PREROTATE = STEP_W'(NORM_STEPS);
  localparam logic [STEP_W-1:0] FIRST_ITER = PREROTATE + 1'b1;
  localparam logic [STEP_W-1:0] ROUND = FIRST_ITER + STEP_W'(ATAN_STEPS);
  localparam logic [STEP_W-1:0] DONE = ROUND + 1'b1;

  typedef logic signed [SHOT_W-1:0] shot_t;
  typedef logic signed [VECTOR_W-1:0] vector_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;

  // the value lies in [-2^23, 2^23) when its bits from 23 up are all equal
  function automatic logic fits(input logic [SHOT_W-NORM_W:0] top);
    return top == '0 || top == '1;
  endfunction

  logic busy_q;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (load_i) begin
      busy_q <= 1'b1;
      step_q <= STEP_W'(1);
    end else if (busy_q) begin
      busy_q <= step_q != DONE;
      step_q <= step_q + 1'b1;
    end
  end

  // normalization, one shift of both parts per cycle, down while either is too wide and up while
  // both are narrow, so that small sums keep their precision through the rotations
  shot_t norm_re_q, norm_im_q;
  shot_t norm_re, norm_im;

  always_comb begin
    norm_re = load_i ? re_i : norm_re_q;
    norm_im = load_i ? im_i : norm_im_q;
    if (!fits(norm_re[SHOT_W-1:NORM_W-1]) || !fits(norm_im[SHOT_W-1:NORM_W-1])) begin
      norm_re = norm_re >>> 1;
      norm_im = norm_im >>> 1;
    end else if (fits(norm_re[SHOT_W-2:NORM_W-2]) && fits(norm_im[SHOT_W-2:NORM_W-2])) begin
      norm_re = norm_re <<< 1;
      norm_im = norm_im <<< 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_re_q <= '0;
      norm_im_q <= '0;
    end else if (load_i || (busy_q && step_q < PREROTATE)) begin
      norm_re_q <= norm_re;
      norm_im_q <= norm_im;
    end
  end

  // vectoring: into the right half-plane, then sixteen rotations toward y = 0
  vector_t x_q, y_q;
  angle_t z_q;
  logic zero_q;
  logic [ITER_W-1:0] iter_q;
  vector_t x_shift, y_shift;

  assign x_shift = x_q >>> iter_q;
  assign y_shift = y_q >>> iter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q    <= '0;
      y_q    <= '0;
      z_q    <= '0;
      zero_q <= 1'b0;
      iter_q <= '0;
    end else if (busy_q && step_q == PREROTATE) begin
      zero_q <= norm_re_q == '0 && norm_im_q == '0;
      iter_q <= '0;
      if (norm_re_q[SHOT_W-1]) begin
        x_q <= -VECTOR_W'(norm_re_q);
        y_q <= -VECTOR_W'(norm_im_q);
        z_q <= angle_t'(1) <<< (ANGLE_W - 1);
      end else begin
        x_q <= VECTOR_W'(norm_re_q);
        y_q <= VECTOR_W'(norm_im_q);
        z_q <= '0;
      end
    end else if (busy_q && step_q >= FIRST_ITER && step_q < ROUND) begin
      iter_q <= iter_q + 1'b1;
      if (!y_q[VECTOR_W-1]) begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        z_q <= z_q + ATAN_TABLE[iter_q];
      end else begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        z_q <= z_q - ATAN_TABLE[iter_q];
      end
    end
  end

  // theta rounded to 2^16 per turn, scaled to integrator lsb for a block of 2^b strobes
  logic signed [THETA_W-1:0] rounded;
  logic signed [THETA_W-1:0] theta;
  logic signed [ MOVE_W-1:0] move_q;

  // (z + 8) >> 4 as the top bits plus the bit below them
  assign rounded = z_q[ANGLE_W-1:THETA_SHIFT] + THETA_W'(z_q[THETA_SHIFT-1]);
  assign theta   = zero_q ? '0 : rounded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) move_q <= '0;
    else if (busy_q && step_q == ROUND) move_q <= MOVE_W'(theta) <<< (TURN_SHIFT - 32'(block_i));
  end

  assign done_o = busy_q && step_q == DONE && !clear_i;
  assign move_o = move_q;

  // checks
  `NRC_ASSERT(a_load_when_idle, load_i |-> !busy_q || clear_i, clk_i, rst_ni)
  `NRC_ASSERT(a_normalized, busy_q && step_q == PREROTATE |-> fits(norm_re_q[SHOT_W-1:NORM_W-1]
                            ) && fits(norm_im_q[SHOT_W-1:NORM_W-1]), clk_i, rst_ni)
  `NRC_ASSERT(a_x_right_half, busy_q && step_q > PREROTATE |-> !x_q[VECTOR_W-1], clk_i, rst_ni)
  `NRC_ASSERT(
      a_iteration_step,
      busy_q && step_q >= FIRST_ITER && step_q < ROUND |-> 32'(iter_q) == 32'(step_q - FIRST_ITER),
      clk_i, rst_ni)
  `NRC_ASSERT(a_block_of_shot, busy_q |-> block_i >= HF_BLOCK_W'(HF_BLOCK_MIN), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule
