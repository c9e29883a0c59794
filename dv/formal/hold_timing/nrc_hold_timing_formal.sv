// Every input of the timing loop is free in every cycle, settings included.
module nrc_hold_timing_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    flush_i,
    input timing_cfg_t             cfg_i,
    input hold_t                   hold_i,
    input peq_lanes_t              lanes_i,
    input logic        [NCO_W-1:0] remainder_i,
    input nco_strobe_t             strobe_i
);

  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  timing_status_t status;
  phase_error_t phase_error;

  nrc_timing dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .cfg_i        (cfg_i),
      .hold_i       (hold_i),
      .lanes_i      (lanes_i),
      .remainder_i  (remainder_i),
      .strobe_i     (strobe_i),
      .freq_o       (freq),
      .corr_o       (corr),
      .status_o     (status),
      .phase_error_o(phase_error)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // a hold that has already passed its first cycle, with the loop enabled and not flushed
  logic hold, clear;
  logic hold_q, clear_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic frozen_q;

  assign hold  = hold_i.defect || hold_i.settle;
  assign clear = flush_i || !cfg_i.timing_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q   <= 1'b0;
      clear_q  <= 1'b1;
      frozen_q <= 1'b0;
      freq_q   <= '0;
    end else begin
      hold_q   <= hold;
      clear_q  <= clear;
      frozen_q <= hold && hold_q && !clear && !clear_q;
      freq_q   <= freq;
    end
  end

  // the correction of a hold cycle reaches the nco in the next cycle
  always_comb begin
    if (started_q && rst_ni && frozen_q) a_freq_frozen : assert (freq == freq_q);
    if (started_q && rst_ni && hold_q) a_no_phase_step : assert (corr == '0);
  end

endmodule
