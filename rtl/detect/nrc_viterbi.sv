`include "nrc_assert.svh"

module nrc_viterbi
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  target_cfg_t target_i,
    input  eq_sample_t  eq_i,
    output tentative_t  tentative_o,
    output acs_step_t   step_o,
    output best_state_t best_o
);

  logic min_run3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_run3_q <= 1'b0;
    end else begin
      min_run3_q <= target_i.min_run3;
    end
  end

  // branch metrics
  logic bm_valid;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] dbm;

  nrc_viterbi_bm u_bm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .target_i(target_i),
      .eq_i    (eq_i),
      .valid_o (bm_valid),
      .bm4_o   (bm4),
      .dbm_o   (dbm)
  );

  // add-compare-select
  pm_t [NUM_STATES-1:0] pm;
  acs_step_t step;

  nrc_viterbi_acs u_acs (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .min_run3_i(min_run3_q),
      .valid_i   (bm_valid),
      .bm4_i     (bm4),
      .dbm_i     (dbm),
      .pm_o      (pm),
      .step_o    (step)
  );

  // best state
  best_state_t best;

  nrc_viterbi_best u_best (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .min_run3_i(min_run3_q),
      .valid_i   (step.valid),
      .pm_i      (pm),
      .best_o    (best)
  );

  // tentative survivors, updated two cycles after the step like the soft-output memory
  logic [1:0] delay_valid_q;
  logic [1:0][NUM_STATES-1:0][1:0] delay_decision_q;
  logic [NUM_STATES-1:0][TENT_MEM_DEPTH-1:0] survivor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q    <= '0;
      delay_decision_q <= '0;
    end else if (flush_i) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q    <= {delay_valid_q[0], step.valid};
      delay_decision_q <= {delay_decision_q[0], step.decision};
    end
  end

  // survivors need no reset, stale bits never reach depth 8 of a counted step
  logic [NUM_STATES-1:0][TENT_MEM_DEPTH-1:0] win_survivor;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      win_survivor[s] = survivor_q[PRED[s][0]];
      if (delay_decision_q[1][s] == 2'd1) win_survivor[s] = survivor_q[PRED[s][1]];
      if (delay_decision_q[1][s] == 2'd2) win_survivor[s] = survivor_q[PRED[s][2]];
    end
  end

  always_ff @(posedge clk_i) begin
    if (delay_valid_q[1]) begin
      for (int s = 0; s < NUM_STATES; s++) begin
        survivor_q[s] <= {win_survivor[s][TENT_MEM_DEPTH-3:0], STATE_VALUE[s][1:0]};
      end
    end
  end

  // tentative output, older bit first
  logic [NUM_STATES-1:0][1:0] tail_bits;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      tail_bits[s] = survivor_q[s][TENTATIVE_DEPTH+1-:2];
    end
  end

  logic [$clog2(TENT_STEP_FILL+1)-1:0] step_count_q;
  tentative_t tentative_q;
  tentative_t pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_count_q <= '0;
      tentative_q  <= '0;
      pending_q    <= '0;
    end else if (flush_i) begin
      step_count_q <= '0;
      tentative_q  <= '0;
      pending_q    <= '0;
    end else begin
      tentative_q <= pending_q;
      pending_q   <= '0;
      if (best.valid) begin
        if (step_count_q != $bits(step_count_q)'(TENT_STEP_FILL)) begin
          step_count_q <= step_count_q + 1'b1;
        end else begin
          tentative_q.valid     <= 1'b1;
          tentative_q.bit_value <= tail_bits[best.index][1];
          pending_q.valid       <= 1'b1;
          pending_q.bit_value   <= tail_bits[best.index][0];
        end
      end
    end
  end

  assign tentative_o = tentative_q;
  assign step_o = step;
  assign best_o = best;

  // checks
  `NRC_ASSERT(pending_free, best.valid |-> !pending_q.valid, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(tentative_known, tentative_o, clk_i, rst_ni)

endmodule
