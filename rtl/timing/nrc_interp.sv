`include "nrc_assert.svh"

module nrc_interp
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  peq_lanes_t  lanes_i,
    input  nco_strobe_t strobe_i,
    output strobe_t     strobe_o
);

  localparam int unsigned WORDS = 4;
  localparam int unsigned PENDING = 3;
  localparam int unsigned V_W = PEQ_W + 4;
  localparam int unsigned P3_W = V_W + MU_W;
  localparam int unsigned G2_W = V_W + 4;
  localparam int unsigned P2_W = G2_W + MU_W;
  localparam int unsigned G1_W = G2_W + 1;
  localparam int unsigned P1_W = G1_W + MU_W;
  localparam int unsigned T_W = G1_W;
  localparam int unsigned Q_W = 32;
  localparam int unsigned Y_W = 16;

  typedef logic signed [PEQ_W-1:0] sample_t;
  typedef sample_t [ADC_LANES-1:0] word_t;

  typedef struct packed {
    logic valid;
    logic defect;
    osr_mode_e mode;
    logic base;
    logic [MU_W-1:0] mu;
  } pending_t;

  word_t    [  WORDS-1:0] word_q;
  pending_t [PENDING-1:0] pending_q;
  logic                   shifted_q;

  // word and strobe history, shifted on valid words only
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q    <= '0;
      pending_q <= '0;
      shifted_q <= 1'b0;
    end else if (flush_i) begin
      word_q    <= '0;
      pending_q <= '0;
      shifted_q <= 1'b0;
    end else begin
      shifted_q <= lanes_i.valid;
      if (lanes_i.valid) begin
        word_q[0]              <= lanes_i.sample;
        word_q[WORDS-1:1]      <= word_q[WORDS-2:0];
        pending_q[0].valid     <= strobe_i.valid;
        pending_q[0].defect    <= lanes_i.defect;
        pending_q[0].mode      <= lanes_i.mode;
        pending_q[0].base      <= strobe_i.base;
        pending_q[0].mu        <= strobe_i.mu;
        pending_q[PENDING-1:1] <= pending_q[PENDING-2:0];
      end
    end
  end

  // window of the oldest pending strobe
  pending_t fire;
  sample_t xm, x0, x1, x2;

  always_comb begin
    fire = pending_q[PENDING-1];
    fire.valid = shifted_q && pending_q[PENDING-1].valid;
    if (fire.mode == MODE_8X) begin
      xm = word_q[3][0];
      x0 = word_q[2][0];
      x1 = word_q[1][0];
      x2 = word_q[0][0];
    end else if (!fire.base) begin
      xm = word_q[3][1];
      x0 = word_q[2][0];
      x1 = word_q[2][1];
      x2 = word_q[1][0];
    end else begin
      xm = word_q[2][0];
      x0 = word_q[2][1];
      x1 = word_q[1][0];
      x2 = word_q[1][1];
    end
  end

  // stage 1: farrow sub-filters
  logic s1_valid_q, s1_defect_q;
  logic [MU_W-1:0] s1_mu_q;
  sample_t s1_x0_q;
  logic signed [V_W-1:0] s1_v1_q, s1_v2_q, s1_v3_q;
  logic signed [V_W-1:0] xm_w, x0_w, x1_w, x2_w;

  assign xm_w = V_W'(xm);
  assign x0_w = V_W'(x0);
  assign x1_w = V_W'(x1);
  assign x2_w = V_W'(x2);

  always_ff @(posedge clk_i) begin
    s1_defect_q <= fire.defect;
    s1_mu_q     <= fire.mu;
    s1_x0_q     <= x0;
    s1_v3_q     <= -xm_w + 3 * x0_w - 3 * x1_w + x2_w;
    s1_v2_q     <= 3 * xm_w - 6 * x0_w + 3 * x1_w;
    s1_v1_q     <= -2 * xm_w - 3 * x0_w + 6 * x1_w - x2_w;
  end

  // stage 2: mu * v3
  logic s2_valid_q, s2_defect_q;
  logic [MU_W-1:0] s2_mu_q;
  sample_t s2_x0_q;
  logic signed [V_W-1:0] s2_v1_q, s2_v2_q;
  logic signed [P3_W-1:0] s2_p3_q;

  always_ff @(posedge clk_i) begin
    s2_defect_q <= s1_defect_q;
    s2_mu_q     <= s1_mu_q;
    s2_x0_q     <= s1_x0_q;
    s2_v1_q     <= s1_v1_q;
    s2_v2_q     <= s1_v2_q;
    s2_p3_q     <= $signed({1'b0, s1_mu_q}) * s1_v3_q;
  end

  // stage 3: g2
  logic s3_valid_q, s3_defect_q;
  logic [MU_W-1:0] s3_mu_q;
  sample_t s3_x0_q;
  logic signed [V_W-1:0] s3_v1_q;
  logic signed [G2_W-1:0] s3_g2_q;

  always_ff @(posedge clk_i) begin
    s3_defect_q <= s2_defect_q;
    s3_mu_q     <= s2_mu_q;
    s3_x0_q     <= s2_x0_q;
    s3_v1_q     <= s2_v1_q;
    s3_g2_q     <= (G2_W'(s2_v2_q) <<< 2) + G2_W'((s2_p3_q + P3_W'(32)) >>> 6);
  end

  // stage 4: mu * g2
  logic s4_valid_q, s4_defect_q;
  logic [MU_W-1:0] s4_mu_q;
  sample_t s4_x0_q;
  logic signed [V_W-1:0] s4_v1_q;
  logic signed [P2_W-1:0] s4_p2_q;

  always_ff @(posedge clk_i) begin
    s4_defect_q <= s3_defect_q;
    s4_mu_q     <= s3_mu_q;
    s4_x0_q     <= s3_x0_q;
    s4_v1_q     <= s3_v1_q;
    s4_p2_q     <= $signed({1'b0, s3_mu_q}) * s3_g2_q;
  end

  // stage 5: g1
  logic s5_valid_q, s5_defect_q;
  logic [MU_W-1:0] s5_mu_q;
  sample_t s5_x0_q;
  logic signed [G1_W-1:0] s5_g1_q;

  always_ff @(posedge clk_i) begin
    s5_defect_q <= s4_defect_q;
    s5_mu_q     <= s4_mu_q;
    s5_x0_q     <= s4_x0_q;
    s5_g1_q     <= (G1_W'(s4_v1_q) <<< 2) + G1_W'((s4_p2_q + P2_W'(128)) >>> 8);
  end

  // stage 6: mu * g1
  logic s6_valid_q, s6_defect_q;
  sample_t s6_x0_q;
  logic signed [P1_W-1:0] s6_p1_q;

  always_ff @(posedge clk_i) begin
    s6_defect_q <= s5_defect_q;
    s6_x0_q     <= s5_x0_q;
    s6_p1_q     <= $signed({1'b0, s5_mu_q}) * s5_g1_q;
  end

  // stage 7: t
  logic s7_valid_q, s7_defect_q;
  sample_t s7_x0_q;
  logic signed [T_W-1:0] s7_t_q;

  always_ff @(posedge clk_i) begin
    s7_defect_q <= s6_defect_q;
    s7_x0_q     <= s6_x0_q;
    s7_t_q      <= T_W'((s6_p1_q + P1_W'(128)) >>> 8);
  end

  // stage 8: scale by 1/24
  logic s8_valid_q, s8_defect_q;
  sample_t s8_x0_q;
  logic signed [Q_W-1:0] s8_q_q;

  always_ff @(posedge clk_i) begin
    s8_defect_q <= s7_defect_q;
    s8_x0_q     <= s7_x0_q;
    s8_q_q      <= Q_W'(s7_t_q) * $signed(Q_W'(INV24_COEF));
  end

  // stage 9: sum and clamp
  logic signed [  Y_W-1:0] y_sum;
  logic signed [PEQ_W-1:0] y_clamped;

  assign y_sum = Y_W'(s8_x0_q) + Y_W'((s8_q_q + Q_W'(1 << (INV24_SHIFT - 1))) >>> INV24_SHIFT);

  always_comb begin
    if (y_sum > Y_W'(511)) y_clamped = PEQ_W'(511);
    else if (y_sum < -Y_W'(512)) y_clamped = PEQ_W'(-512);
    else y_clamped = PEQ_W'(y_sum);
  end

  logic out_valid_q, out_defect_q;
  logic signed [STB_W-1:0] out_sample_q;

  always_ff @(posedge clk_i) begin
    out_defect_q <= s8_defect_q;
    out_sample_q <= STB_W'(y_clamped);
  end

  // valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      s5_valid_q  <= 1'b0;
      s6_valid_q  <= 1'b0;
      s7_valid_q  <= 1'b0;
      s8_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      s5_valid_q  <= 1'b0;
      s6_valid_q  <= 1'b0;
      s7_valid_q  <= 1'b0;
      s8_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= fire.valid;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      s4_valid_q  <= s3_valid_q;
      s5_valid_q  <= s4_valid_q;
      s6_valid_q  <= s5_valid_q;
      s7_valid_q  <= s6_valid_q;
      s8_valid_q  <= s7_valid_q;
      out_valid_q <= s8_valid_q;
    end
  end

  assign strobe_o.valid  = out_valid_q;
  assign strobe_o.defect = out_valid_q && out_defect_q;
  assign strobe_o.sample = out_sample_q;

  // checks
  `NRC_ASSERT_KNOWN(a_strobe_valid_known, strobe_o.valid, clk_i, rst_ni)
  `NRC_ASSERT(a_strobe_known, strobe_o.valid |-> !$isunknown(strobe_o), clk_i, rst_ni)
  `NRC_ASSERT(a_fire_mu_known, fire.valid |-> !$isunknown({fire.base, fire.mu, x0, x1}), clk_i,
              rst_ni)
  `NRC_ASSERT(a_g1_range, s5_valid_q |-> (s5_g1_q < 70000 && s5_g1_q > -70000), clk_i, rst_ni)

endmodule
