// The stream rule follows the beam: after reset or a flush the lanes may stay
// invalid for a while, then every cycle carries a word until the next flush. The
// timing loop is flushed with the NCO and gives no correction before the first
// valid word, so corr_i is held at 0 until then. A mode change comes with a flush.
module nrc_nco_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_i,
    input logic                     valid_i,
    input osr_mode_e                mode_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic signed [ NCO_W-1:0] corr_i
);

  localparam int unsigned WIDE = 40;
  localparam logic signed [WIDE-1:0] ONE = WIDE'(NCO_ONE);
  localparam logic signed [WIDE-1:0] HALF = WIDE'(NCO_ONE / 2);

  peq_lanes_t lanes;
  nco_strobe_t strobe;
  logic [NCO_W-1:0] remainder;

  always_comb begin
    lanes       = '0;
    lanes.valid = valid_i;
    lanes.mode  = mode_i;
  end

  nrc_nco dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .lanes_i    (lanes),
      .freq_i     (freq_i),
      .corr_i     (corr_i),
      .strobe_o   (strobe),
      .remainder_o(remainder)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // input rules
  logic stream_q = 1'b0;
  logic valid_q = 1'b0;
  osr_mode_e mode_q;

  always_ff @(posedge clk_i) begin
    valid_q <= valid_i;
    mode_q  <= mode_i;
    if (!rst_ni || flush_i) stream_q <= 1'b0;
    else if (valid_i) stream_q <= 1'b1;
  end

  always_comb begin
    if (started_q && rst_ni && !flush_i) begin
      if (valid_q && stream_q) assume (valid_i);
      assume (mode_i == mode_q);
    end
    if (!stream_q && !(valid_i && !flush_i)) assume (corr_i == '0);
  end

  // reference nco in wide arithmetic
  logic signed [WIDE-1:0] remainder_q, carry_q, period_q;
  logic signed [WIDE-1:0] lane_len, corr_clamped, sum;
  logic strobe_ref;

  always_comb begin
    lane_len = '0;
    if (valid_i) lane_len = (mode_i == MODE_4X) ? 2 * ONE : ONE;
    strobe_ref   = valid_i && (remainder_q < lane_len);
    corr_clamped = WIDE'(corr_i);
    if (corr_clamped < -HALF) corr_clamped = -HALF;
    if (corr_clamped > HALF - 1) corr_clamped = HALF - 1;
    sum = remainder_q - lane_len + (strobe_ref ? period_q : '0) + corr_clamped + carry_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      remainder_q <= '0;
      carry_q     <= '0;
      period_q    <= WIDE'(NCO_NOMINAL);
    end else begin
      if (flush_i) begin
        remainder_q <= '0;
        carry_q     <= '0;
        period_q    <= WIDE'(NCO_NOMINAL);
      end else begin
        remainder_q <= (sum < 0) ? '0 : sum;
        carry_q     <= (sum < 0) ? sum : '0;
        period_q    <= WIDE'(NCO_NOMINAL) + WIDE'(freq_i);
      end
    end
  end

  // properties
  always_comb begin
    if (started_q && rst_ni) begin
      a_remainder_match : assert (WIDE'(remainder) == remainder_q);
      a_no_wrap : assert (remainder_q < 4 * ONE + 3 * ONE / 4);
      a_carry_bound : assert (carry_q >= -HALF && carry_q <= 0);
      a_strobe_match : assert (strobe.valid == strobe_ref);
      if (strobe_ref) begin
        a_one_strobe_per_word : assert (flush_i || sum >= 0);
        a_mu : assert (strobe.mu == remainder_q[NCO_FRAC-1-:MU_W]);
        a_base : assert (strobe.base == ((mode_i == MODE_4X) ? remainder_q[NCO_FRAC] : 1'b0));
        a_point_in_word : assert (remainder_q < lane_len);
      end
    end
  end

endmodule
