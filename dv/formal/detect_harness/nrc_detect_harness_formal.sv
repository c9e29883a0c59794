module nrc_detect_harness_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  eq_sample_t  eq_i,
    input  logic        reacquire_i,
    input  target_cfg_t target_i,
    input  sova_cfg_t   cfg_i,
    output logic        started_o,
    output target_cfg_t target_o,
    output acs_step_t   step_o,
    output soft_bit_t   bit_o
);

  tentative_t  tentative;
  best_state_t best;

  nrc_viterbi dut_viterbi (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .target_i   (target_i),
      .eq_i       (eq_i),
      .tentative_o(tentative),
      .step_o     (step_o),
      .best_o     (best)
  );

  nrc_sova dut_sova (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .target_i   (target_i),
      .cfg_i      (cfg_i),
      .eq_i       (eq_i),
      .tick_i     (eq_i.valid),
      .reacquire_i(reacquire_i),
      .step_i     (step_o),
      .best_i     (best),
      .bit_o      (bit_o)
  );

  // input rules
  logic started_q = 1'b0;
  target_cfg_t target_q;
  sova_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    target_q  <= target_i;
    cfg_q     <= cfg_i;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (started_q && !flush_i) assume (target_i == target_q && cfg_i == cfg_q);
  end

  assign started_o = started_q;
  assign target_o  = target_q;

endmodule
