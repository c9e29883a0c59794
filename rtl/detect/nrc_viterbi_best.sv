`include "nrc_assert.svh"

module nrc_viterbi_best
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  logic                         min_run3_i,
    input  logic                         valid_i,
    input  pm_t         [NUM_STATES-1:0] pm_i,
    output best_state_t                  best_o
);

  typedef struct packed {
    logic valid;
    state_index_t index;
    pm_t metric;
  } entry_t;

  // left wins ties, so the lowest index wins overall
  function automatic entry_t pick(entry_t left, entry_t right);
    pm_t gap;
    gap = right.metric - left.metric;
    if (!right.valid) return left;
    if (!left.valid) return right;
    return gap[PM_W-1] ? right : left;
  endfunction

  logic [NUM_STATES-1:0] enable;
  assign enable = state_enable(min_run3_i);

  logic [3:0] valid_q;
  entry_t [4:0] level1_q;
  entry_t [2:0] level2_q;
  entry_t [1:0] level3_q;
  state_index_t best_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      level1_q <= '0;
      level2_q <= '0;
      level3_q <= '0;
      best_index_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};

      for (int i = 0; i < 5; i++) begin
        level1_q[i] <= pick(
            '{valid: enable[2*i], index: state_index_t'(2 * i), metric: pm_i[2*i]},
            '{valid: enable[2*i+1], index: state_index_t'(2 * i + 1), metric: pm_i[2*i+1]}
        );
      end

      level2_q[0]  <= pick(level1_q[0], level1_q[1]);
      level2_q[1]  <= pick(level1_q[2], level1_q[3]);
      level2_q[2]  <= level1_q[4];

      level3_q[0]  <= pick(level2_q[0], level2_q[1]);
      level3_q[1]  <= level2_q[2];

      best_index_q <= pick(level3_q[0], level3_q[1]).index;
    end
  end

  assign best_o.valid = valid_q[3];
  assign best_o.index = best_index_q;

  // checks
  `NRC_ASSERT(best_enabled, best_o.valid |-> enable[best_o.index], clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(best_known, best_o.valid, clk_i, rst_ni)

endmodule
