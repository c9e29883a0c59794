`include "nrc_assert.svh"

module nrc_viterbi_acs
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 flush_i,
    input  logic                                                 min_run3_i,
    input  logic                                                 valid_i,
    input  logic      [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4_i,
    input  logic      [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] dbm_i,
    output pm_t       [NUM_STATES-1:0]                           pm_o,
    output acs_step_t                                            step_o
);

  pm_t [NUM_STATES-1:0] pm_q;

  // first cycle: candidate sums and compares
  logic sum_valid_q;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][PM_W-1:0] cand_d;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][PM_W-1:0] cand_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][PM_W-1:0] diff_d;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][PM_W-1:0] diff_q;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int c = 0; c < NUM_SLOTS; c++) begin
        cand_d[s][c] = pm_q[PRED[s][c]] + PM_W'(bm4_i[s][c]);
      end

      // one carry-save level, then a single carry chain
      for (int p = 0; p < NUM_PAIRS; p++) begin
        logic [PM_W-1:0] high;
        logic [PM_W-1:0] low_inv;
        logic [PM_W-1:0] delta;
        logic [PM_W-1:0] sum_bits;
        logic [PM_W-1:0] carry_bits;
        high = pm_q[PRED[s][PAIR_HIGH[p]]];
        low_inv = ~pm_q[PRED[s][PAIR_LOW[p]]];
        delta = PM_W'(signed'(dbm_i[s][p]));
        sum_bits = high ^ low_inv ^ delta;
        carry_bits = {
          (high[PM_W-2:0] & low_inv[PM_W-2:0]) |
                      (high[PM_W-2:0] & delta[PM_W-2:0]) |
                      (low_inv[PM_W-2:0] & delta[PM_W-2:0]),
          1'b1
        };
        diff_d[s][p] = sum_bits + carry_bits;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      cand_q      <= '0;
      diff_q      <= '0;
    end else if (flush_i) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= valid_i;
      if (valid_i) begin
        cand_q <= cand_d;
        diff_q <= diff_d;
      end
    end
  end

  // second cycle: decode and select
  logic [NUM_STATES-1:0][1:0] decision;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0] enable;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0] win;
  pm_t [NUM_STATES-1:0] pm_d;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      logic high_wins_10;
      logic high_wins_20;
      logic high_wins_21;
      enable[s] = slot_enable(s, min_run3_i);
      high_wins_10 = diff_q[s][0][PM_W-1];
      high_wins_20 = diff_q[s][1][PM_W-1];
      high_wins_21 = diff_q[s][2][PM_W-1];

      // ties go to the lower slot
      win[s][0] = enable[s][0] && !(enable[s][1] && high_wins_10) &&
          !(enable[s][2] && high_wins_20);
      win[s][1] = enable[s][1] && !(enable[s][0] && !high_wins_10) &&
          !(enable[s][2] && high_wins_21);
      win[s][2] = enable[s][2] && !(enable[s][0] && !high_wins_20) &&
          !(enable[s][1] && !high_wins_21);

      decision[s] = 2'd0;
      pm_d[s] = cand_q[s][0];
      if (win[s][1]) begin
        decision[s] = 2'd1;
        pm_d[s] = cand_q[s][1];
      end
      if (win[s][2]) begin
        decision[s] = 2'd2;
        pm_d[s] = cand_q[s][2];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_q   <= '0;
      step_o <= '0;
    end else if (flush_i) begin
      pm_q         <= '0;
      step_o.valid <= 1'b0;
    end else begin
      step_o.valid <= sum_valid_q;
      if (sum_valid_q) begin
        pm_q            <= pm_d;
        step_o.decision <= decision;
        step_o.diff     <= diff_q;
      end
    end
  end

  assign pm_o = pm_q;

  // checks
  function automatic logic spread_ok(pm_t [NUM_STATES-1:0] pm, logic min_run3);
    logic ok;
    logic [NUM_STATES-1:0] state_on;
    logic signed [PM_W-1:0] gap;
    ok = 1'b1;
    state_on = state_enable(min_run3);
    for (int i = 0; i < NUM_STATES; i++) begin
      for (int j = 0; j < NUM_STATES; j++) begin
        gap = signed'(pm[i] - pm[j]);
        if (state_on[i] && state_on[j] &&
            (gap > signed'(PM_W'(SPREAD_MAX)) || gap < -signed'(PM_W'(SPREAD_MAX))))
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic winners_ok(logic [NUM_STATES-1:0][NUM_SLOTS-1:0] enable_bits,
                                      logic [NUM_STATES-1:0][NUM_SLOTS-1:0] win_bits);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < NUM_STATES; s++) begin
      if (|enable_bits[s] && !$onehot(win_bits[s])) ok = 1'b0;
    end
    return ok;
  endfunction

  `NRC_ASSERT(single_winner, sum_valid_q |-> winners_ok(enable, win), clk_i, rst_ni)
  `NRC_ASSERT(step_spacing, valid_i |=> !valid_i, clk_i, rst_ni)
  `NRC_ASSERT(metric_spread, spread_ok(pm_q, min_run3_i), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(step_known, step_o.valid, clk_i, rst_ni)

endmodule
