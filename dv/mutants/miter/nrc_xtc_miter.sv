module nrc_xtc_miter
  import nrc_pkg::*;
  import nrc_timing_pkg::nco_strobe_t;
#(
    parameter int unsigned TAPS = 3,
    parameter int unsigned ROW  = 32
) (
    input logic           clk_i,
    input logic           flush_i,
    input xtc_cfg_t       cfg_i,
    input xtc_tap_write_t tap_write_i,
    input target_cfg_t    target_i,
    input hold_t          hold_i,
    input logic           adapt_i,
    input osr_mode_e      mode_i,
    input nco_strobe_t    nco_strobe_i,
    input xtc_neighbour_t neighbour_i [XTC_NEIGHBOURS],
    input eq_sample_t     eq_i,
    input tentative_t     tentative_i
);

  localparam int unsigned NB = XTC_NEIGHBOURS;
  localparam int unsigned LEAVES = 16;
  localparam int unsigned FRAC = XTC_COEF_FRAC;
  localparam int unsigned STORE_DEPTH = XTC_STORE_DEPTH;
  localparam int unsigned ALIGN = XTC_ALIGN_CYCLES;
  localparam int unsigned REF_DEPTH = XTC_REF_DEPTH;
  localparam int unsigned MAIN_DELAY = XTC_SKEW_MAX + (TAPS - 1) / 2;

  // both copies
  eq_sample_t gold_eq, mutant_eq;
  logic gold_tick, mutant_tick;
  lms_error_t gold_error, mutant_error;
  xtc_coef_t gold_coef  [NB][TAPS];
  xtc_coef_t mutant_coef[NB][TAPS];
  xtc_status_t gold_status, mutant_status;

  nrc_xtc #(
      .TAPS(TAPS)
  ) gold (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .flush_i     (flush_i),
      .cfg_i       (cfg_i),
      .tap_write_i (tap_write_i),
      .target_i    (target_i),
      .hold_i      (hold_i),
      .adapt_i     (adapt_i),
      .mode_i      (mode_i),
      .nco_strobe_i(nco_strobe_i),
      .neighbour_i (neighbour_i),
      .eq_i        (eq_i),
      .tentative_i (tentative_i),
      .eq_o        (gold_eq),
      .tick_o      (gold_tick),
      .error_o     (gold_error),
      .coef_o      (gold_coef),
      .status_o    (gold_status)
  );

  nrc_xtc_mutant #(
      .TAPS(TAPS)
  ) mutant (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .flush_i     (flush_i),
      .cfg_i       (cfg_i),
      .tap_write_i (tap_write_i),
      .target_i    (target_i),
      .hold_i      (hold_i),
      .adapt_i     (adapt_i),
      .mode_i      (mode_i),
      .nco_strobe_i(nco_strobe_i),
      .neighbour_i (neighbour_i),
      .eq_i        (eq_i),
      .tentative_i (tentative_i),
      .eq_o        (mutant_eq),
      .tick_o      (mutant_tick),
      .error_o     (mutant_error),
      .coef_o      (mutant_coef),
      .status_o    (mutant_status)
  );

  // Reset is tied off and the proof script starts every register at zero, which is its reset
  // value. A reset pulse through async2sync would hide the equality of the registers behind the
  // reset mux, and induction would then not finish.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  `define NRC_SAME(name) assert (gold.name == mutant.name);

  // outputs
  logic outputs_same;

  always_comb begin
    outputs_same = gold_eq == mutant_eq && gold_tick == mutant_tick &&
        gold_error == mutant_error && gold_status == mutant_status;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (gold_coef[j][m] != mutant_coef[j][m]) outputs_same = 1'b0;
      end
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_interp
    // interpolator
    always_comb begin
      `NRC_SAME(gen_reference[j].u_interp.word_q)
      `NRC_SAME(gen_reference[j].u_interp.pending_q)
      `NRC_SAME(gen_reference[j].u_interp.shifted_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s5_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s6_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s7_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s8_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.out_valid_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_mu_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_v1_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_v2_q)
      `NRC_SAME(gen_reference[j].u_interp.s1_v3_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_mu_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_v1_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_v2_q)
      `NRC_SAME(gen_reference[j].u_interp.s2_p3_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_mu_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_v1_q)
      `NRC_SAME(gen_reference[j].u_interp.s3_g2_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_mu_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_v1_q)
      `NRC_SAME(gen_reference[j].u_interp.s4_p2_q)
      `NRC_SAME(gen_reference[j].u_interp.s5_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s5_mu_q)
      `NRC_SAME(gen_reference[j].u_interp.s5_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s5_g1_q)
      `NRC_SAME(gen_reference[j].u_interp.s6_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s6_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s6_p1_q)
      `NRC_SAME(gen_reference[j].u_interp.s7_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s7_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s7_t_q)
      `NRC_SAME(gen_reference[j].u_interp.s8_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.s8_x0_q)
      `NRC_SAME(gen_reference[j].u_interp.s8_q_q)
      `NRC_SAME(gen_reference[j].u_interp.out_defect_q)
      `NRC_SAME(gen_reference[j].u_interp.out_sample_q)
    end
  end

  // the pairing store is a memory without reset, so both copies start it from the same free value
  always_comb begin
    if (!started_q) begin
      for (int i = 0; i < STORE_DEPTH; i++) assume (gold.store_q[i] == mutant.store_q[i]);
    end
  end

  // reference path
  always_comb begin
    for (int s = 0; s < XTC_CROSS_CYCLES; s++) begin
      `NRC_SAME(strobe_delay_q[s])
      `NRC_SAME(mode_delay_q[s])
    end
    for (int j = 0; j < NB; j++) begin
      `NRC_SAME(neighbour_q[j])
      `NRC_SAME(align_valid_q[j])
      `NRC_SAME(present_q[j])
      for (int s = 0; s < ALIGN; s++) `NRC_SAME(align_q[j][s])
      for (int i = 0; i < REF_DEPTH; i++) `NRC_SAME(ref_line_q[j][i])
      for (int m = 0; m < TAPS; m++) `NRC_SAME(ref_window_q[j][m])
    end
    for (int i = 0; i < MAIN_DELAY; i++) `NRC_SAME(main_q[i])
  end

  // filter stage 1, matched while it holds a sample
  logic stage1_same;

  always_comb begin
    stage1_same = gold.filter_defect_q[1] == mutant.filter_defect_q[1] &&
        gold.main_sample_q[1] == mutant.main_sample_q[1] &&
        gold.subtract_q[1] == mutant.subtract_q[1];
    for (int j = 0; j < NB; j++) begin
      if (gold.carry_q[1][j] != mutant.carry_q[1][j]) stage1_same = 1'b0;
    end
    if (ROW == 32 && !gold.filter_valid_q[1]) stage1_same = 1'b1;
    assert (stage1_same);
  end

  // filter stages 2 to 7 apart from the adder tree
  always_comb begin
    `NRC_SAME(tick_q)
    `NRC_SAME(filter_valid_q)
    `NRC_SAME(filter_defect_q[7:2])
    `NRC_SAME(main_sample_q[2])
    `NRC_SAME(subtract_q[2])
    `NRC_SAME(eq_q)
    for (int s = 2; s <= 7; s++) begin
      for (int j = 0; j < NB; j++) `NRC_SAME(carry_q[s][j])
    end
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        `NRC_SAME(partial_high_q[j][m])
        `NRC_SAME(partial_low_q[j][m])
      end
    end
  end
  // adder tree, equal or offset by the neighbour leaves of a sample taken with subtraction off
  function automatic int leaves_below(int first, int count);
    int total = 0;
    for (int i = first; i < first + count; i++) begin
      if (i >= 1 && i <= NB * TAPS) total++;
    end
    return total;
  endfunction

  // a main sample shifted up by the fraction bits
  function automatic logic main_only(logic signed [39:0] value);
    return value[FRAC-1:0] == '0 && (value >>> FRAC) <= 127 && (value >>> FRAC) >= -128;
  endfunction

  logic term_same, term_off;
  logic pair_same, pair_off;
  logic quad_same, quad_off;
  logic octet_same, octet_off;
  logic sum_same, sum_off;
  logic tree_same;

  always_comb begin
    term_same = 1'b1;
    term_off  = main_only(40'(gold.term_q[0]));
    for (int i = 0; i < LEAVES; i++) begin
      if (gold.term_q[i] != mutant.term_q[i]) term_same = 1'b0;
      if (i > 0 && gold.term_q[i] != '0) term_off = 1'b0;
      if (40'(mutant.term_q[i]) != 40'(gold.term_q[i]) - 40'(leaves_below(i, 1))) term_off = 1'b0;
    end

    pair_same = 1'b1;
    pair_off  = main_only(40'(gold.pair_sum_q[0]));
    for (int i = 0; i < LEAVES / 2; i++) begin
      if (gold.pair_sum_q[i] != mutant.pair_sum_q[i]) pair_same = 1'b0;
      if (i > 0 && gold.pair_sum_q[i] != '0) pair_off = 1'b0;
      if (40'(mutant.pair_sum_q[i]) != 40'(gold.pair_sum_q[i]) - 40'(leaves_below(2 * i, 2)))
        pair_off = 1'b0;
    end

    quad_same = 1'b1;
    quad_off  = main_only(40'(gold.quad_sum_q[0]));
    for (int i = 0; i < LEAVES / 4; i++) begin
      if (gold.quad_sum_q[i] != mutant.quad_sum_q[i]) quad_same = 1'b0;
      if (i > 0 && gold.quad_sum_q[i] != '0) quad_off = 1'b0;
      if (40'(mutant.quad_sum_q[i]) != 40'(gold.quad_sum_q[i]) - 40'(leaves_below(4 * i, 4)))
        quad_off = 1'b0;
    end

    octet_same = 1'b1;
    octet_off  = main_only(40'(gold.octet_sum_q[0]));
    for (int i = 0; i < LEAVES / 8; i++) begin
      if (gold.octet_sum_q[i] != mutant.octet_sum_q[i]) octet_same = 1'b0;
      if (i > 0 && gold.octet_sum_q[i] != '0) octet_off = 1'b0;
      if (40'(mutant.octet_sum_q[i]) != 40'(gold.octet_sum_q[i]) - 40'(leaves_below(8 * i, 8)))
        octet_off = 1'b0;
    end

    sum_same = gold.filter_sum_q == mutant.filter_sum_q;
    sum_off = main_only(40'(gold.filter_sum_q)) &&
        40'(mutant.filter_sum_q) == 40'(gold.filter_sum_q) - 40'(leaves_below(0, LEAVES));

    if (ROW == 36) begin
      tree_same = (term_same || term_off) && (pair_same || pair_off) &&
          (quad_same || quad_off) && (octet_same || octet_off) && (sum_same || sum_off);
      assert (tree_same);
    end else begin
      assert (term_same);
      assert (pair_same);
      assert (quad_same);
      assert (octet_same);
      assert (sum_same);
    end
  end

  // pairing store
  always_comb begin
    `NRC_SAME(write_ptr_q)
    `NRC_SAME(read_ptr_q)
    `NRC_SAME(count_q)
    for (int i = 0; i < STORE_DEPTH; i++) `NRC_SAME(store_q[i])
  end

  // error pipeline and taps
  always_comb begin
    `NRC_SAME(bits_q)
    `NRC_SAME(error_valid_q)
    `NRC_SAME(error_defect_q)
    `NRC_SAME(paired_sample_q)
    `NRC_SAME(paired_level_q)
    `NRC_SAME(error_q)
    `NRC_SAME(hold_q)
    `NRC_SAME(snap_count_q)
    for (int s = 2; s <= 4; s++) `NRC_SAME(window_good_q[s])
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        `NRC_SAME(decision_window_q[j][m])
        `NRC_SAME(error_window_q[j][m])
        `NRC_SAME(error_partial_high_q[j][m])
        `NRC_SAME(error_partial_low_q[j][m])
        `NRC_SAME(update_term_q[j][m])
        `NRC_SAME(acc_q[j][m])
        `NRC_SAME(leak_q[j][m])
        `NRC_SAME(snap_new_q[j][m])
        `NRC_SAME(snap_old_q[j][m])
      end
    end
  end

  always_comb a_outputs : assert (outputs_same);

  `undef NRC_SAME

endmodule
