`include "nrc_assert.svh"

module nrc_sova_memory
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
#(
    parameter int unsigned DEPTH = PATH_DEPTH
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  logic        min_run3_i,
    input  acs_step_t   step_i,
    input  best_state_t best_i,
    output logic        valid_o,
    output logic        bit_o,
    output rel_t        rel_o
);

  localparam int unsigned STEP_FILL = DEPTH / 2 - 1;

  logic [NUM_STATES-1:0][NUM_SLOTS-1:0] enable;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      enable[s] = slot_enable(s, min_run3_i);
    end
  end

  // negated candidate differences
  logic negate_valid_q;
  logic [NUM_STATES-1:0][1:0] negate_decision_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][PM_W-1:0] diff_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][PM_W-1:0] neg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      negate_valid_q    <= 1'b0;
      negate_decision_q <= '0;
      diff_q            <= '0;
      neg_q             <= '0;
    end else if (flush_i) begin
      negate_valid_q <= 1'b0;
    end else begin
      negate_valid_q <= step_i.valid;
      if (step_i.valid) begin
        negate_decision_q <= step_i.decision;
        diff_q            <= step_i.diff;
        for (int s = 0; s < NUM_STATES; s++) begin
          for (int p = 0; p < NUM_PAIRS; p++) begin
            neg_q[s][p] <= -step_i.diff[s][p];
          end
        end
      end
    end
  end

  // loser deltas per slot, saturated, and their pairwise minima
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][REL_W-1:0] delta_d;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][REL_W-1:0] delta_min_d;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      for (int l = 0; l < NUM_SLOTS; l++) begin
        logic [PM_W-1:0] raw;
        raw = '1;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (PAIR_LOW[p] == l && PAIR_HIGH[p] == int'(negate_decision_q[s])) raw = neg_q[s][p];
          if (PAIR_HIGH[p] == l && PAIR_LOW[p] == int'(negate_decision_q[s])) raw = diff_q[s][p];
        end
        if (!enable[s][l] || int'(negate_decision_q[s]) == l || (|raw[PM_W-1:REL_W])) begin
          delta_d[s][l] = REL_MAX;
        end else begin
          delta_d[s][l] = raw[REL_W-1:0];
        end
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        delta_min_d[s][p] = (delta_d[s][PAIR_HIGH[p]] < delta_d[s][PAIR_LOW[p]]) ?
            delta_d[s][PAIR_HIGH[p]] : delta_d[s][PAIR_LOW[p]];
      end
    end
  end

  logic update_valid_q;
  logic [NUM_STATES-1:0][1:0] update_decision_q;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][REL_W-1:0] delta_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][REL_W-1:0] delta_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q    <= 1'b0;
      update_decision_q <= '0;
      delta_q           <= '0;
      delta_min_q       <= '0;
    end else if (flush_i) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= negate_valid_q;
      if (negate_valid_q) begin
        update_decision_q <= negate_decision_q;
        delta_q           <= delta_d;
        delta_min_q       <= delta_min_d;
      end
    end
  end

  // register exchange with the reliability update
  logic [NUM_STATES-1:0][DEPTH-1:0] bits_q;
  logic [NUM_STATES-1:0][DEPTH-1:0] bits_d;
  rel_t [NUM_STATES-1:0][DEPTH-1:0] rel_q;
  rel_t [NUM_STATES-1:0][DEPTH-1:0] rel_d;

  // winner survivors through a three-way select on the decision
  logic [NUM_STATES-1:0][DEPTH-1:0] win_bits;
  rel_t [NUM_STATES-1:0][DEPTH-1:0] win_rel;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      win_bits[s] = bits_q[PRED[s][0]];
      win_rel[s]  = rel_q[PRED[s][0]];
      if (update_decision_q[s] == 2'd1) begin
        win_bits[s] = bits_q[PRED[s][1]];
        win_rel[s]  = rel_q[PRED[s][1]];
      end
      if (update_decision_q[s] == 2'd2) begin
        win_bits[s] = bits_q[PRED[s][2]];
        win_rel[s]  = rel_q[PRED[s][2]];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      bits_d[s][0] = STATE_VALUE[s][0];
      bits_d[s][1] = STATE_VALUE[s][1];
      rel_d[s][0]  = REL_MAX;
      rel_d[s][1]  = REL_MAX;
      for (int n = 2; n < DEPTH; n++) begin
        logic [NUM_SLOTS-1:0] differ;
        rel_t delta;
        bits_d[s][n] = win_bits[s][n-2];
        rel_d[s][n]  = win_rel[s][n-2];
        if (n < SOVA_WR) begin
          for (int l = 0; l < NUM_SLOTS; l++) begin
            differ[l] = bits_q[PRED[s][l]][n-2] ^ win_bits[s][n-2];
          end
          case (differ)
            3'b001:  delta = delta_q[s][0];
            3'b010:  delta = delta_q[s][1];
            3'b100:  delta = delta_q[s][2];
            3'b011:  delta = delta_min_q[s][0];
            3'b101:  delta = delta_min_q[s][1];
            3'b110:  delta = delta_min_q[s][2];
            default: delta = REL_MAX;
          endcase
          if (delta < win_rel[s][n-2]) rel_d[s][n] = delta;
        end
      end
    end
  end

  // no reset, stale contents only reach positions of uncounted steps
  always_ff @(posedge clk_i) begin
    if (update_valid_q) begin
      bits_q <= bits_d;
      rel_q  <= rel_d;
    end
  end

  // read out at depth D from the best state, older bit first
  logic [NUM_STATES-1:0][1:0] tail_bits;
  rel_t [NUM_STATES-1:0][1:0] tail_rel;

  always_comb begin
    for (int s = 0; s < NUM_STATES; s++) begin
      tail_bits[s] = bits_q[s][DEPTH-1-:2];
      tail_rel[s]  = rel_q[s][DEPTH-1-:2];
    end
  end

  logic [$clog2(STEP_FILL+1)-1:0] step_count_q;
  logic out_valid_q;
  logic out_bit_q;
  logic pending_valid_q;
  logic pending_bit_q;
  rel_t out_rel_q;
  rel_t pending_rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_count_q    <= '0;
      out_valid_q     <= 1'b0;
      out_bit_q       <= 1'b0;
      out_rel_q       <= '0;
      pending_valid_q <= 1'b0;
      pending_bit_q   <= 1'b0;
      pending_rel_q   <= '0;
    end else if (flush_i) begin
      step_count_q    <= '0;
      out_valid_q     <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      out_valid_q     <= pending_valid_q;
      out_bit_q       <= pending_bit_q;
      out_rel_q       <= pending_rel_q;
      pending_valid_q <= 1'b0;
      if (best_i.valid) begin
        if (step_count_q != $bits(step_count_q)'(STEP_FILL)) begin
          step_count_q <= step_count_q + 1'b1;
        end else begin
          out_valid_q     <= 1'b1;
          out_bit_q       <= tail_bits[best_i.index][1];
          out_rel_q       <= tail_rel[best_i.index][1];
          pending_valid_q <= 1'b1;
          pending_bit_q   <= tail_bits[best_i.index][0];
          pending_rel_q   <= tail_rel[best_i.index][0];
        end
      end
    end
  end

  assign valid_o = out_valid_q;
  assign bit_o   = out_bit_q;
  assign rel_o   = out_rel_q;

  // two bits move per radix-4 step, the depth must be even
  if (DEPTH < 4 || DEPTH % 2 != 0) begin : gen_depth_check
    $fatal(1, "nrc_sova_memory: DEPTH must be even and at least 4");
  end

  // checks
`ifndef SYNTHESIS
  logic [1:0] updates_q;
  logic [1:0] reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      reads_q   <= '0;
    end else if (flush_i) begin
      updates_q <= '0;
      reads_q   <= '0;
    end else begin
      if (update_valid_q) updates_q <= updates_q + 1'b1;
      if (best_i.valid) reads_q <= reads_q + 1'b1;
    end
  end

  // the best state must meet the memory contents of its own step
  `NRC_ASSERT(read_aligned, best_i.valid |-> (updates_q == reads_q + 2'd1), clk_i, rst_ni)
`endif
  `NRC_ASSERT(pending_free, best_i.valid |-> !pending_valid_q, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)

endmodule
