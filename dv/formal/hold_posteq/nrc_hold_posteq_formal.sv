// Every input of the post-equalizer is free in every cycle, settings included.
module nrc_hold_posteq_formal
  import nrc_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input lms_cfg_t    cfg_i,
    input target_cfg_t target_i,
    input hold_t       hold_i,
    input logic        adapt_i,
    input strobe_t     strobe_i,
    input tentative_t  tentative_i
);

  eq_sample_t   eq;
  posteq_coef_t coef[POSTEQ_TAPS];

  nrc_posteq dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .cfg_i      (cfg_i),
      .target_i   (target_i),
      .hold_i     (hold_i),
      .adapt_i    (adapt_i),
      .strobe_i   (strobe_i),
      .tentative_i(tentative_i),
      .error_i    ('0),
      .eq_o       (eq),
      .error_o    (),
      .coef_o     (coef)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // a hold or unqualified cycle that is neither the restore, a flush nor the load after reset
  logic first_q, defect_q, frozen_q;
  posteq_coef_t coef_q[POSTEQ_TAPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b1;
      defect_q <= 1'b0;
      frozen_q <= 1'b0;
    end else begin
      first_q <= 1'b0;
      defect_q <= hold_i.defect && !flush_i;
      frozen_q <= (hold_i.defect || hold_i.settle || !adapt_i) && !(hold_i.defect && !defect_q) &&
          !flush_i && !first_q;
    end
  end

  always_ff @(posedge clk_i) coef_q <= coef;

  logic coef_same;

  always_comb begin
    coef_same = 1'b1;
    for (int i = 0; i < POSTEQ_TAPS; i++) begin
      if (coef[i] != coef_q[i]) coef_same = 1'b0;
    end
  end

  always_comb begin
    if (started_q && rst_ni && frozen_q) a_coef_frozen : assert (coef_same);
  end

endmodule
