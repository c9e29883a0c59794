`include "nrc_assert.svh"

module nrc_nco
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only valid and mode are needed here, the samples go to the interpolator
    input  peq_lanes_t               lanes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [FREQ_W-1:0] freq_i,
    input  logic signed [ NCO_W-1:0] corr_i,
    output nco_strobe_t              strobe_o,
    output logic        [ NCO_W-1:0] remainder_o
);

  localparam int unsigned SUM_W = NCO_W + 3;

  logic [NCO_W-1:0] remainder_q, remainder_d;
  logic [NCO_W-1:0] period_q;
  logic signed [SUM_W-1:0] carry_q, carry_d;
  logic signed [SUM_W-1:0] lane_len;
  logic signed [SUM_W-1:0] period_term;
  logic signed [SUM_W-1:0] corr_term;
  logic signed [SUM_W-1:0] sum;
  logic below_lanes;
  logic strobe;
  logic corr_in_range;

  // strobe decision
  always_comb begin
    if (lanes_i.mode == MODE_4X) begin
      below_lanes = remainder_q[NCO_W-1:NCO_FRAC+1] == '0;
      lane_len    = SUM_W'(2 * NCO_ONE);
    end else begin
      below_lanes = remainder_q[NCO_W-1:NCO_FRAC] == '0;
      lane_len    = SUM_W'(NCO_ONE);
    end
    if (!lanes_i.valid) lane_len = '0;
    strobe = lanes_i.valid && below_lanes;
  end

  // correction clamp
  assign corr_in_range = (corr_i[NCO_W-1:NCO_FRAC-1] == '0) || (corr_i[NCO_W-1:NCO_FRAC-1] == '1);

  always_comb begin
    if (corr_in_range) corr_term = SUM_W'(corr_i);
    else if (corr_i[NCO_W-1]) corr_term = SUM_W'(CORR_MIN);
    else corr_term = SUM_W'(CORR_MAX);
  end

  // remainder update
  assign period_term = strobe ? $signed({3'b000, period_q}) : '0;
  assign sum = $signed({3'b000, remainder_q}) - lane_len + period_term + corr_term + carry_q;

  // a negative sum is carried into the next cycle instead of wrapping the remainder
  always_comb begin
    if (sum[SUM_W-1]) begin
      remainder_d = '0;
      carry_d     = sum;
    end else begin
      remainder_d = sum[NCO_W-1:0];
      carry_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q <= '0;
      carry_q     <= '0;
      period_q    <= NCO_W'(NCO_NOMINAL);
    end else begin
      if (flush_i) begin
        remainder_q <= '0;
        carry_q     <= '0;
        period_q    <= NCO_W'(NCO_NOMINAL);
      end else begin
        remainder_q <= remainder_d;
        carry_q     <= carry_d;
        period_q    <= NCO_W'(NCO_NOMINAL) + NCO_W'(freq_i);
      end
    end
  end

  // outputs
  assign strobe_o.valid = strobe;
  assign strobe_o.base  = (lanes_i.mode == MODE_4X) ? remainder_q[NCO_FRAC] : 1'b0;
  assign strobe_o.mu    = remainder_q[NCO_FRAC-1-:MU_W];
  assign remainder_o    = remainder_q;

  // checks
  `NRC_ASSERT(a_one_strobe_per_word,
              (!flush_i && strobe && carry_q >= SUM_W'(CORR_MIN)) |-> !sum[SUM_W-1], clk_i, rst_ni)
  `NRC_ASSERT(a_remainder_no_wrap, sum < $signed(SUM_W'(1 << NCO_W)), clk_i, rst_ni)
  `NRC_ASSERT(a_remainder_kept, $signed({3'b000, remainder_d}) + carry_d == sum, clk_i, rst_ni)
  `NRC_ASSERT(a_carry_only_negative, !carry_q[SUM_W-1] |-> carry_q == '0, clk_i, rst_ni)
  `NRC_ASSERT(a_corr_clamp_held, corr_term >= SUM_W'(CORR_MIN) && corr_term <= SUM_W'(CORR_MAX),
              clk_i, rst_ni)
  `NRC_ASSERT(
      a_period_clamp_held,
      period_q >= NCO_W'(NCO_NOMINAL - (1 << (FREQ_W - 1))) && period_q < NCO_W'(NCO_NOMINAL + (1 << (FREQ_W - 1))),
      clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_strobe_known, strobe_o.valid, clk_i, rst_ni)
  `NRC_ASSERT(a_mu_known, strobe_o.valid |-> !$isunknown({strobe_o.base, strobe_o.mu}), clk_i,
              rst_ni)
  `NRC_COVER(c_strobe_at_zero, strobe && remainder_q == '0, clk_i, rst_ni)
  `NRC_COVER(c_negative_carry, carry_d != '0, clk_i, rst_ni)

endmodule
