// Add-compare-select on unbounded metrics, written from the detector
// specification and normalized after every step by subtracting the smallest
// enabled metric, which changes no decision. Every radix-4 branch metric is free
// on its own, one step is taken per cycle, and min_run3 changes only at a flush.
//
// Metrics are counted in units of 32, so branch metrics run from 0 to 31 and the
// bound is 124 (3,968 / 32). The bound q * 31 follows from the same reachability
// argument at any scale, and the solver needs minutes at full scale but seconds
// here. The viterbi_spread proof feeds the RTL branch metrics in multiples of 32
// and takes this bound as an assumption.
module nrc_viterbi_bound_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      flush_i,
    input logic                                      min_run3_i,
    input logic [NUM_STATES-1:0][NUM_SLOTS-1:0][4:0] bm_i
);

  localparam int unsigned SCALE = 32;
  localparam int unsigned BM_MAX = 992 / SCALE;
  localparam int unsigned BOUND = SPREAD_MAX / SCALE;
  localparam int unsigned REF_W = 9;

  logic started_q = 1'b0;
  logic min_run3_q;
  logic [NUM_STATES-1:0][REF_W-1:0] metric_q, metric_d;

  // input rules
  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    min_run3_q <= min_run3_i;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (started_q && !flush_i) assume (min_run3_i == min_run3_q);
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int c = 0; c < NUM_SLOTS; c++) begin
        assume (bm_i[s][c] <= 5'(BM_MAX));
      end
    end
  end

  // one step, ties to the lowest slot
  logic [NUM_STATES-1:0] state_on;
  logic [REF_W-1:0] smallest;
  logic [NUM_STATES-1:0][REF_W-1:0] best;

  always_comb begin
    state_on = state_enable(min_run3_i);
    smallest = '1;
    for (int s = 0; s < NUM_STATES; s++) begin
      logic [NUM_SLOTS-1:0] slot_on;
      slot_on = slot_enable(s, min_run3_i);
      best[s] = '1;
      for (int c = 0; c < NUM_SLOTS; c++) begin
        logic [REF_W-1:0] candidate;
        candidate = metric_q[PRED[s][c]] + REF_W'(bm_i[s][c]);
        if (slot_on[c] && candidate < best[s]) best[s] = candidate;
      end
      if (state_on[s] && best[s] < smallest) smallest = best[s];
    end
    for (int s = 0; s < NUM_STATES; s++) begin
      metric_d[s] = state_on[s] ? best[s] - smallest : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) metric_q <= '0;
    else metric_q <= metric_d;
  end

  // bound
  logic bound_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int s = 0; s < NUM_STATES; s++) begin
      if (state_on[s] && metric_q[s] > REF_W'(BOUND)) bound_ok = 1'b0;
    end
  end

  always_comb begin
    if (started_q && rst_ni) a_spread_bound : assert (bound_ok);
  end

endmodule
