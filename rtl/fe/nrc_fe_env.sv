`include "nrc_assert.svh"

module nrc_fe_env
  import nrc_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    flush_i,
    input  logic signed [ADC_W-1:0] hi_i,
    input  logic signed [ADC_W-1:0] lo_i,
    input  logic        [      3:0] attack_shift_i,
    input  logic        [      3:0] decay_shift_i,
    input  logic                    decay_double_i,
    output logic        [      7:0] envelope_o,
    output logic signed [      9:0] centre_o
);

  localparam int unsigned TRACK_W = 16;
  localparam int unsigned WIDE_W = TRACK_W + 1;

  logic signed [TRACK_W-1:0] peak_q;
  logic signed [TRACK_W-1:0] bottom_q;
  logic [TRACK_W-1:0] span_q;
  logic signed [9:0] centre_q;

  logic signed [TRACK_W-1:0] hi_ext;
  logic signed [TRACK_W-1:0] lo_ext;
  logic [TRACK_W-1:0] decay_base;
  logic signed [WIDE_W-1:0] decay;
  logic signed [WIDE_W-1:0] peak_attack;
  logic signed [WIDE_W-1:0] peak_decay;
  logic signed [WIDE_W-1:0] bottom_attack;
  logic signed [WIDE_W-1:0] bottom_decay;
  logic signed [WIDE_W-1:0] span_wide;

  assign hi_ext = {hi_i, 8'h00};
  assign lo_ext = {lo_i, 8'h00};
  // the 8x halving is applied after the shift to keep the mode late on the path
  assign decay_base = span_q >> decay_shift_i;
  assign decay = $signed({1'b0, decay_double_i ? (decay_base >> 1) : decay_base});

  // attack towards a new extreme, decay towards each other
  assign peak_attack = WIDE_W'(peak_q) + WIDE_W'(hi_ext >>> attack_shift_i)
      - WIDE_W'(peak_q >>> attack_shift_i);
  assign peak_decay = WIDE_W'(peak_q) - decay;
  assign bottom_attack = WIDE_W'(bottom_q) + WIDE_W'(lo_ext >>> attack_shift_i)
      - WIDE_W'(bottom_q >>> attack_shift_i);
  assign bottom_decay = WIDE_W'(bottom_q) + decay;
  assign span_wide = WIDE_W'(peak_q) - WIDE_W'(bottom_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q   <= '0;
      bottom_q <= '0;
      span_q   <= '0;
      centre_q <= '0;
    end else if (flush_i) begin
      peak_q   <= '0;
      bottom_q <= '0;
      span_q   <= '0;
      centre_q <= '0;
    end else begin
      peak_q   <= (hi_ext > peak_q) ? peak_attack[TRACK_W-1:0] : peak_decay[TRACK_W-1:0];
      bottom_q <= (lo_ext < bottom_q) ? bottom_attack[TRACK_W-1:0] : bottom_decay[TRACK_W-1:0];
      span_q   <= span_wide[TRACK_W-1:0];
      centre_q <= 10'((18'(peak_q) + 18'(bottom_q) + 18'sd128) >>> 8);
    end
  end

  assign envelope_o = span_q[15:8];
  assign centre_o   = centre_q;

  `NRC_ASSERT(span_not_negative, !span_wide[WIDE_W-1], clk_i, rst_ni)
  `NRC_ASSERT(decay_shift_floor, decay_shift_i >= 4'd3, clk_i, rst_ni)
  `NRC_ASSERT(
      peak_in_range,
      (hi_ext > peak_q) ? (peak_attack <= WIDE_W'(hi_ext)) : (peak_decay >= WIDE_W'(bottom_q)),
      clk_i, rst_ni)
  `NRC_ASSERT(
      bottom_in_range,
      (lo_ext < bottom_q) ? (bottom_attack >= WIDE_W'(lo_ext)) : (bottom_decay <= WIDE_W'(peak_q)),
      clk_i, rst_ni)

endmodule
