// Branch metrics are free for every candidate on its own, in multiples of 32 up
// to 992, the scale of the viterbi_bound reference. Steps arrive back to back
// (one every other cycle). A cycle without a step changes no metric, so a sparser
// stream reaches no other metric state. The target may change only while the
// detector is flushed, and nrc_viterbi registers min_run3, so min_run3_i here
// changes only in the cycle after a flush.
//
// The check is bounded at 12 cycles (five steps after reset, one more than the
// four steps in which every state reaches every other). An unbounded induction
// that ran the ACS in lockstep with the reference did not end within 5 minutes.
module nrc_viterbi_spread_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            flush_i,
    input logic                                            min_run3_i,
    input logic [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4_i
);

  localparam int unsigned BM4_MAX = 992;
  localparam int unsigned CAND_W = PM_W + 2;

  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] dbm;
  pm_t [NUM_STATES-1:0] pm;
  acs_step_t step;
  logic valid_q = 1'b0;
  logic min_run3_q;
  logic flush_q;
  logic started_q = 1'b0;

  // branch-metric differences as the branch-metric stage forms them
  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        dbm[s][p] = DBM_W'(bm4_i[s][PAIR_HIGH[p]]) - DBM_W'(bm4_i[s][PAIR_LOW[p]]);
      end
    end
  end

  nrc_viterbi_acs dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .min_run3_i(min_run3_i),
      .valid_i   (!valid_q),
      .bm4_i     (bm4_i),
      .dbm_i     (dbm),
      .pm_o      (pm),
      .step_o    (step)
  );

  // input rules
  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    valid_q    <= !valid_q;
    min_run3_q <= min_run3_i;
    flush_q    <= flush_i;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (started_q && !flush_q) assume (min_run3_i == min_run3_q);
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int c = 0; c < NUM_SLOTS; c++) begin
        assume (bm4_i[s][c] <= BM4_W'(BM4_MAX) && bm4_i[s][c][4:0] == 5'd0);
      end
    end
  end

  // spread of the enabled metrics, and every compare inside the signed range
  logic [NUM_STATES-1:0] state_on;
  logic spread_ok, compare_ok;

  always_comb begin
    state_on   = state_enable(min_run3_i);
    spread_ok  = 1'b1;
    compare_ok = 1'b1;
    for (int i = 0; i < NUM_STATES; i++) begin
      for (int j = 0; j < NUM_STATES; j++) begin
        if (state_on[i] && state_on[j] && signed'(pm[i] - pm[j]) > signed'(PM_W'(SPREAD_MAX)))
          spread_ok = 1'b0;
      end
    end
    for (int s = 0; s < NUM_STATES; s++) begin
      logic [NUM_SLOTS-1:0] slot_on;
      slot_on = slot_enable(s, min_run3_i);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        logic signed [CAND_W-1:0] wide;
        wide = CAND_W'(signed'(pm[PRED[s][PAIR_HIGH[p]]] - pm[PRED[s][PAIR_LOW[p]]])) +
            CAND_W'(signed'(dbm[s][p]));
        if (state_on[s] && slot_on[PAIR_HIGH[p]] && slot_on[PAIR_LOW[p]] &&
            (wide >= (1 <<< (PM_W - 1)) || wide < -(1 <<< (PM_W - 1))))
          compare_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      a_spread : assert (spread_ok);
      a_compare_in_range : assert (compare_ok);
    end
  end

endmodule
