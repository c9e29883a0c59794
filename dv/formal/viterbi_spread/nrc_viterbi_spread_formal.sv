// One add-compare-select step of the RTL from any metric state whose enabled spread is within
// SPREAD_MAX. The metrics, the first-stage registers and every other flop start free. In
// cycle 0 a step enters with no step in flight, and two cycles later the metric of state STATE
// must be one of its enabled candidates of cycle 0 and no enabled candidate may lie below it in
// the signed order modulo 2^PM_W. Each run checks one state, because the solver needs minutes
// for all ten at once against seconds for one.
//
// The candidates of one state lie within SPREAD_MAX + 992 = 4,960 of each other, less than
// 2^(PM_W-1), so the signed order modulo 2^PM_W is the order of unbounded metrics and the step
// gives the exact minimum. With viterbi_bound, which shows on unbounded metrics that the
// enabled spread never exceeds SPREAD_MAX, this gives the unbounded result by induction over
// steps: after a reset or flush the RTL metrics equal the reference metrics (all zero), and a
// step that starts equal up to a common offset modulo 2^PM_W ends equal in the same sense.
module nrc_viterbi_spread_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
#(
    parameter int unsigned STATE = 0
) (
    input logic                                            clk_i,
    input logic                                            min_run3_i,
    input logic [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4_i
);

  localparam int unsigned BM4_MAX = 992;

  logic [1:0] cycle_q = 2'd0;
  logic valid;
  logic min_run3_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] dbm;
  pm_t [NUM_STATES-1:0] pm;
  acs_step_t step;

  // branch-metric differences as the branch-metric stage forms them
  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        dbm[s][p] = DBM_W'(bm4_i[s][PAIR_HIGH[p]]) - DBM_W'(bm4_i[s][PAIR_LOW[p]]);
      end
    end
  end

  assign valid = (cycle_q == 2'd0);

  nrc_viterbi_acs dut (
      .clk_i     (clk_i),
      .rst_ni    (1'b1),
      .flush_i   (1'b0),
      .min_run3_i(min_run3_i),
      .valid_i   (valid),
      .bm4_i     (bm4_i),
      .dbm_i     (dbm),
      .pm_o      (pm),
      .step_o    (step)
  );

  // candidates of cycle 0
  logic [NUM_STATES-1:0] state_on;
  pm_t [NUM_STATES-1:0][NUM_SLOTS-1:0] cand_d, cand_q;

  always_comb begin
    state_on = state_enable(min_run3_i);
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int c = 0; c < NUM_SLOTS; c++) begin
        cand_d[s][c] = pm[PRED[s][c]] + PM_W'(bm4_i[s][c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) cycle_q <= cycle_q + 2'd1;
    if (valid) begin
      cand_q     <= cand_d;
      min_run3_q <= min_run3_i;
    end
  end

  // input rules: a step enters in cycle 0 with nothing in flight, from a bounded spread
  logic spread_ok;

  always_comb begin
    spread_ok = 1'b1;
    for (int i = 0; i < NUM_STATES; i++) begin
      for (int j = 0; j < NUM_STATES; j++) begin
        if (state_on[i] && state_on[j] && (signed'(pm[i] - pm[j]) > signed'(PM_W'(SPREAD_MAX)) ||
             signed'(pm[i] - pm[j]) < -signed'(PM_W'(SPREAD_MAX))))
          spread_ok = 1'b0;
      end
    end
    if (cycle_q == 2'd0) begin
      assume (!dut.sum_valid_q);
      assume (spread_ok);
    end
    if (cycle_q != 2'd0) assume (min_run3_i == min_run3_q);
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int c = 0; c < NUM_SLOTS; c++) begin
        assume (bm4_i[s][c] <= BM4_W'(BM4_MAX) && bm4_i[s][c][4:0] == 5'd0);
      end
    end
  end

  // state 0 is the base of the unbounded metrics, every enabled candidate comes from an enabled
  // state, and the step gives the exact minimum
  logic sources_ok, minimum_ok;

  always_comb begin
    sources_ok = 1'b1;
    minimum_ok = 1'b1;
    for (int s = 0; s < NUM_STATES; s++) begin
      logic [NUM_SLOTS-1:0] slot_on;
      logic taken;
      if (s != STATE) continue;
      slot_on = slot_enable(s, min_run3_i);
      taken   = 1'b0;
      for (int c = 0; c < NUM_SLOTS; c++) begin
        if (state_on[s] && slot_on[c] && !state_on[PRED[s][c]]) sources_ok = 1'b0;
        if (slot_on[c] && pm[s] == cand_q[s][c]) taken = 1'b1;
        if (state_on[s] && slot_on[c] && signed'(pm[s] - cand_q[s][c]) > 0) minimum_ok = 1'b0;
      end
      if (state_on[s] && !taken) minimum_ok = 1'b0;
    end
  end

  always_comb begin
    a_base_enabled : assert (state_on[0]);
    a_enabled_source : assert (sources_ok);
    if (cycle_q == 2'd2) a_exact_minimum : assert (minimum_ok);
  end

endmodule
