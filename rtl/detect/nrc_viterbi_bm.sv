`include "nrc_assert.svh"

module nrc_viterbi_bm
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   flush_i,
    input  target_cfg_t                                            target_i,
    input  eq_sample_t                                             eq_i,
    output logic                                                   valid_o,
    output logic        [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4_o,
    output logic        [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] dbm_o
);

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [ERR_W-1:0] error_t;

  logic unused_inputs;
  assign unused_inputs = target_i.min_run3 ^ eq_i.defect;

  // target levels
  level_t [NUM_BRANCHES-1:0] level_d;
  level_t [NUM_BRANCHES-1:0] level_q;
  logic [NUM_TAPS-1:0][TARGET_TAP_W-1:0] tap;

  always_comb begin
    tap = {4'd0, target_i.tap_a, target_i.tap_b, target_i.tap_b, target_i.tap_a};
    if (target_i.five_tap) begin
      tap = {target_i.tap_a, target_i.tap_b, target_i.tap_c, target_i.tap_b, target_i.tap_a};
    end
  end

  typedef logic [LEVEL_W-3:0] quarter_t;

  function automatic logic [2*(LEVEL_W-2)-1:0] carry_save(quarter_t a, quarter_t b, quarter_t c);
    quarter_t sum_bits;
    quarter_t carry_bits;
    sum_bits = a ^ b ^ c;
    carry_bits = {
      (a[LEVEL_W-4:0] & b[LEVEL_W-4:0]) | (a[LEVEL_W-4:0] & c[LEVEL_W-4:0]) |
                  (b[LEVEL_W-4:0] & c[LEVEL_W-4:0]),
      1'b0
    };
    return {sum_bits, carry_bits};
  endfunction

  // a level over four is the sum of +t or ~t per tap plus one for every ~t, so the
  // five operands and the constant go through a carry-save tree and a single adder
  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      quarter_t [NUM_TAPS-1:0] operand;
      quarter_t ones;
      quarter_t s1;
      quarter_t c1;
      quarter_t s2;
      quarter_t c2;
      quarter_t s3;
      quarter_t c3;
      quarter_t s4;
      quarter_t c4;
      ones = '0;
      for (int i = 0; i < NUM_TAPS; i++) begin
        operand[i] = BRANCH_PATTERN[b][i] ? quarter_t'(tap[i]) : ~quarter_t'(tap[i]);
        if (!BRANCH_PATTERN[b][i]) ones = ones + 1'b1;
      end
      {s1, c1}   = carry_save(operand[0], operand[1], operand[2]);
      {s2, c2}   = carry_save(operand[3], operand[4], ones);
      {s3, c3}   = carry_save(s1, c1, s2);
      {s4, c4}   = carry_save(s3, c3, c2);
      level_d[b] = level_t'({s4 + c4, 2'b00});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // input register and pair parity
  logic   in_valid_q;
  logic   in_second_q;
  logic   parity_q;
  error_t in_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_second_q <= 1'b0;
      parity_q    <= 1'b0;
      in_sample_q <= '0;
    end else if (flush_i) begin
      in_valid_q  <= 1'b0;
      in_second_q <= 1'b0;
      parity_q    <= 1'b0;
    end else begin
      in_valid_q <= eq_i.valid;
      if (eq_i.valid) begin
        in_second_q <= parity_q;
        parity_q    <= ~parity_q;
        in_sample_q <= error_t'(signed'(eq_i.sample));
      end
    end
  end

  // error in both signs
  logic err_valid_q;
  logic err_second_q;
  error_t [NUM_BRANCHES-1:0] err_pos_q;
  error_t [NUM_BRANCHES-1:0] err_neg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q  <= 1'b0;
      err_second_q <= 1'b0;
      err_pos_q    <= '0;
      err_neg_q    <= '0;
    end else if (flush_i) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= in_valid_q;
      if (in_valid_q) begin
        err_second_q <= in_second_q;
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          err_pos_q[b] <= in_sample_q - error_t'(level_q[b]);
          err_neg_q[b] <= error_t'(level_q[b]) - in_sample_q;
        end
      end
    end
  end

  // clipped square
  logic bm_valid_q;
  logic bm_second_q;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] bm_q;
  logic [NUM_BRANCHES-1:0][BM_W-1:0] bm_d;

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      logic [  ERR_W-1:0] magnitude;
      logic [  MAG_W-1:0] clipped;
      logic [2*MAG_W-1:0] square;
      magnitude = err_pos_q[b][ERR_W-1] ? err_neg_q[b] : err_pos_q[b];
      clipped = (|magnitude[ERR_W-1:MAG_W]) ? MAG_W'(ERR_CLIP) : magnitude[MAG_W-1:0];
      square = clipped * clipped;
      bm_d[b] = BM_W'(square >> BM_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm_valid_q  <= 1'b0;
      bm_second_q <= 1'b0;
      bm_q        <= '0;
    end else if (flush_i) begin
      bm_valid_q <= 1'b0;
    end else begin
      bm_valid_q <= err_valid_q;
      if (err_valid_q) begin
        bm_second_q <= err_second_q;
        bm_q        <= bm_d;
      end
    end
  end

  // pair buffer and radix-4 sums
  logic [NUM_BRANCHES-1:0][BM_W-1:0] pair_q;
  logic bm4_valid_q;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] bm4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q      <= '0;
      bm4_valid_q <= 1'b0;
      bm4_q       <= '0;
    end else if (flush_i) begin
      bm4_valid_q <= 1'b0;
    end else begin
      bm4_valid_q <= bm_valid_q && bm_second_q;
      if (bm_valid_q && !bm_second_q) begin
        pair_q <= bm_q;
      end
      if (bm_valid_q && bm_second_q) begin
        for (int s = 0; s < NUM_STATES; s++) begin
          for (int c = 0; c < NUM_SLOTS; c++) begin
            if (SLOT_EXISTS[s][c]) begin
              bm4_q[s][c] <= BM4_W'(pair_q[first_branch(s, c)]) + BM4_W'(bm_q[second_branch(s, c)]);
            end else begin
              bm4_q[s][c] <= '0;
            end
          end
        end
      end
    end
  end

  // branch metric differences
  logic out_valid_q;
  logic [NUM_STATES-1:0][NUM_SLOTS-1:0][BM4_W-1:0] out_bm4_q;
  logic [NUM_STATES-1:0][NUM_PAIRS-1:0][DBM_W-1:0] out_dbm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_bm4_q   <= '0;
      out_dbm_q   <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= bm4_valid_q;
      if (bm4_valid_q) begin
        out_bm4_q <= bm4_q;
        for (int s = 0; s < NUM_STATES; s++) begin
          for (int p = 0; p < NUM_PAIRS; p++) begin
            out_dbm_q[s][p] <= DBM_W'(bm4_q[s][PAIR_HIGH[p]]) - DBM_W'(bm4_q[s][PAIR_LOW[p]]);
          end
        end
      end
    end
  end

  assign valid_o = out_valid_q;
  assign bm4_o   = out_bm4_q;
  assign dbm_o   = out_dbm_q;

  // checks
  `NRC_ASSERT(pair_spacing, out_valid_q |=> !out_valid_q, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(valid_known, out_valid_q, clk_i, rst_ni)

endmodule
