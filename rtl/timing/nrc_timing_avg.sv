`include "nrc_assert.svh"

module nrc_timing_avg
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     hold_i,
    input  logic                     restart_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the estimate reads favg_shift only, and the lanes only for their count
    input  timing_cfg_t              cfg_i,
    input  peq_lanes_t               lanes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     strobe_i,
    input  logic        [ NCO_W-1:0] remainder_i,
    input  logic signed [ ACC_W-1:0] acc_i,
    output logic        [FREQ_W-1:0] freq_avg_o,
    output logic signed [ ACC_W-1:0] coast_o
);

  localparam int unsigned SPAN_W = 4;
  localparam int unsigned AGE_W = $clog2(EST_SETTLED + 1);
  localparam int unsigned EST_SHIFTED_W = EST_PHASE_W + ACC_FRAC;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // nco strobe copies one cycle late
  logic [1:0] est_lanes_q;
  logic est_strobe_q, est_hold_q;
  logic [NCO_W-1:0] est_remainder_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_lanes_q     <= '0;
      est_strobe_q    <= 1'b0;
      est_hold_q      <= 1'b0;
      est_remainder_q <= '0;
    end else begin
      if (!lanes_i.valid) est_lanes_q <= 2'd0;
      else est_lanes_q <= (lanes_i.mode == MODE_4X) ? 2'd2 : 2'd1;
      est_strobe_q    <= strobe_i && !clear_i;
      est_hold_q      <= hold_i;
      est_remainder_q <= remainder_i;
    end
  end

  // span phase, four samples taken off per strobe
  typedef logic signed [EST_PHASE_W-1:0] phase_t;
  phase_t phase_q, phase_step, phase_origin, lane_advance;
  phase_t dev_q;
  logic [EST_COUNT_W-1:0] count_q;
  logic [SPAN_W-1:0] span_q, span_first, dev_shift_q;
  logic origin_q, dev_valid_q, span_end;
  logic signed [3:0] bit_advance;

  assign span_first = (cfg_i.favg_shift < SPAN_W'(EST_FIRST_SHIFT)) ? cfg_i.favg_shift :
      SPAN_W'(EST_FIRST_SHIFT);
  assign bit_advance = $signed({2'b00, est_lanes_q}) - (est_strobe_q ? 4'sd4 : 4'sd0);
  assign lane_advance = phase_t'(est_lanes_q) <<< NCO_FRAC;
  assign phase_step = phase_q + (phase_t'(bit_advance) <<< NCO_FRAC);
  assign phase_origin = lane_advance - phase_t'(NCO_NOMINAL) - phase_t'({1'b0, est_remainder_q});
  assign span_end = est_strobe_q && !est_hold_q && !origin_q &&
      count_q == EST_COUNT_W'(1) << span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      count_q     <= '0;
      span_q      <= SPAN_W'(EST_FIRST_SHIFT);
      origin_q    <= 1'b1;
      dev_q       <= '0;
      dev_shift_q <= '0;
      dev_valid_q <= 1'b0;
    end else if (clear_i || restart_i) begin
      phase_q     <= '0;
      count_q     <= '0;
      span_q      <= span_first;
      origin_q    <= 1'b1;
      dev_valid_q <= 1'b0;
    end else begin
      dev_valid_q <= span_end;
      if (est_hold_q) begin
        origin_q <= 1'b1;
      end else if (est_strobe_q && origin_q) begin
        phase_q  <= phase_origin;
        count_q  <= EST_COUNT_W'(1);
        origin_q <= 1'b0;
      end else if (span_end) begin
        dev_q       <= phase_q + phase_t'({1'b0, est_remainder_q});
        dev_shift_q <= span_q;
        if (span_q < cfg_i.favg_shift) begin
          span_q  <= span_q + 1'b1;
          count_q <= count_q + 1'b1;
          phase_q <= phase_step;
        end else begin
          span_q  <= cfg_i.favg_shift;
          count_q <= EST_COUNT_W'(1);
          phase_q <= phase_origin;
        end
      end else if (est_strobe_q) begin
        count_q <= count_q + 1'b1;
        phase_q <= phase_step;
      end else if (!origin_q) begin
        phase_q <= phase_step;
      end
    end
  end

  // span mean in integrator units
  logic signed [EST_SHIFTED_W-1:0] est_shifted;
  logic signed [ACC_W-1:0] est_new;
  logic signed [ACC_W-1:0] est_q, est_prev_q;
  logic [AGE_W-1:0] age_q;

  assign est_shifted = (EST_SHIFTED_W'(dev_q) <<< ACC_FRAC) >>> dev_shift_q;

  always_comb begin
    if (est_shifted > EST_SHIFTED_W'(ACC_MAX)) est_new = ACC_MAX;
    else if (est_shifted < EST_SHIFTED_W'(ACC_MIN)) est_new = ACC_MIN;
    else est_new = ACC_W'(est_shifted);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_q      <= '0;
      est_prev_q <= '0;
      age_q      <= '0;
    end else if (clear_i) begin
      est_q      <= '0;
      est_prev_q <= '0;
      age_q      <= '0;
    end else if (restart_i) begin
      est_q      <= acc_i;
      est_prev_q <= acc_i;
      age_q      <= '0;
    end else if (dev_valid_q) begin
      est_q      <= est_new;
      est_prev_q <= est_q;
      age_q      <= '0;
    end else if (est_strobe_q && !est_hold_q && age_q != AGE_W'(EST_SETTLED)) begin
      age_q <= age_q + 1'b1;
    end
  end

  // a restart in this cycle makes the register itself the coast value
  assign freq_avg_o = est_q[ACC_W-1-:FREQ_W];
  assign coast_o = restart_i ? acc_i : (age_q == AGE_W'(EST_SETTLED)) ? est_q : est_prev_q;

  // checks
  `NRC_ASSERT(a_estimate_on_result_only, !(dev_valid_q || restart_i || clear_i) |=> $stable(est_q),
              clk_i, rst_ni)
  `NRC_ASSERT(a_span_count_in_range, !origin_q |-> count_q <= EST_COUNT_W'(1) << span_q, clk_i,
              rst_ni)
  `NRC_ASSERT(a_restart_takes_register, restart_i && !clear_i |=> est_q == $past(acc_i)
                                        && est_prev_q == $past(acc_i), clk_i, rst_ni)

endmodule
