module nrc_timing_phasor_miter
  import nrc_timing_pkg::*;
  import nrc_phasor_pkg::*;
#(
    parameter int unsigned ROW = 59
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   run_i,
    input logic                   hold_i,
    input logic                   pull_i,
    input logic                   start_i,
    input logic [ HF_BLOCK_W-1:0] block_i,
    input logic [HF_WINDOW_W-1:0] window_i,
    input logic                   error_valid_i,
    input logic [ PH_INDEX_W-1:0] index_i,
    input logic                   strobe_i
);

  logic gold_result, mutant_result;
  logic signed [PH_SUM_W-1:0] gold_re, gold_im, mutant_re, mutant_im;

  nrc_timing_phasor gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .hold_i       (hold_i),
      .pull_i       (pull_i),
      .start_i      (start_i),
      .block_i      (block_i),
      .window_i     (window_i),
      .error_valid_i(error_valid_i),
      .index_i      (index_i),
      .strobe_i     (strobe_i),
      .result_o     (gold_result),
      .re_o         (gold_re),
      .im_o         (gold_im)
  );

  nrc_timing_phasor_mutant mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .hold_i       (hold_i),
      .pull_i       (pull_i),
      .start_i      (start_i),
      .block_i      (block_i),
      .window_i     (window_i),
      .error_valid_i(error_valid_i),
      .index_i      (index_i),
      .strobe_i     (strobe_i),
      .result_o     (mutant_result),
      .re_o         (mutant_re),
      .im_o         (mutant_im)
  );

  // reset in the first cycle only, because the rows of this unit change reset values
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // first block end that loads prev_y_q
  logic seen_q = 1'b0;

  always_ff @(posedge clk_i) if (started_q && gold.live && gold.block_end) seen_q <= 1'b1;

  // the shot fields that the head frequency unit gives a beam
  always_comb begin
    assume (block_i >= HF_BLOCK_W'(HF_BLOCK_MIN));
    assume (window_i <= HF_WINDOW_W'(HF_WINDOW_MAX));
  end

  `define NRC_SAME(name) assert (gold.name == mutant.name);

  always_comb begin
    if (started_q) begin
      assert (gold_result == mutant_result && gold_re == mutant_re && gold_im == mutant_im);

      `NRC_SAME(count_q)
      `NRC_SAME(acc_x_q)
      `NRC_SAME(acc_y_q)
      `NRC_SAME(cur_q)
      `NRC_SAME(cur_x_q)
      `NRC_SAME(cur_y_q)
      `NRC_SAME(prev_x_q)
      `NRC_SAME(product_q)
      `NRC_SAME(close_q)
      `NRC_SAME(window_re_q)
      `NRC_SAME(window_im_q)
      `NRC_SAME(result_q)
      `NRC_SAME(re_q)
      `NRC_SAME(im_q)
    end
  end

  // m59: nothing enters the products before the first block end, and prev_y_q is equal from it
  // on. Both hold in the reset cycle as well, so they are not gated by started_q.
  always_comb begin
    if (ROW == 59) begin
      assert (seen_q || (!gold.cur_q && gold.product_q == '0));
      assert (!seen_q || (started_q && gold.prev_y_q == mutant.prev_y_q));
    end
  end

  // the product registers have no reset, so both copies start them from the same free value
  always_comb begin
    if (!started_q) begin
      for (int i = 0; i < 4; i++) begin
        assume (gold.low_q[i] == mutant.low_q[i]);
        assume (gold.high_q[i] == mutant.high_q[i]);
        assume (gold.product_value_q[i] == mutant.product_value_q[i]);
      end
      assume (gold.term_re_q == mutant.term_re_q && gold.term_im_q == mutant.term_im_q);
    end
  end

  always_comb begin
    if (started_q) begin
      `NRC_SAME(low_q[0])
      `NRC_SAME(high_q[0])
      `NRC_SAME(product_value_q[0])
      `NRC_SAME(low_q[2])
      `NRC_SAME(high_q[2])
      `NRC_SAME(product_value_q[2])

      // m59: the reset value of prev_y_q is replaced at the block end that sets cur_q, before a
      // product reads it, so a difference runs down the products only beside a clear stage flag
      if (ROW == 59) begin
        assert ((gold.low_q[1] == mutant.low_q[1] && gold.high_q[1] == mutant.high_q[1] &&
                 gold.low_q[3] == mutant.low_q[3] && gold.high_q[3] == mutant.high_q[3]) ||
                !gold.product_q[1]);
        assert ((gold.product_value_q[1] == mutant.product_value_q[1] &&
                 gold.product_value_q[3] == mutant.product_value_q[3]) || !gold.product_q[2]);
        assert ((gold.term_re_q == mutant.term_re_q && gold.term_im_q == mutant.term_im_q) ||
                !gold.product_q[3]);
      end else begin
        `NRC_SAME(prev_y_q)
        `NRC_SAME(low_q[1])
        `NRC_SAME(high_q[1])
        `NRC_SAME(product_value_q[1])
        `NRC_SAME(low_q[3])
        `NRC_SAME(high_q[3])
        `NRC_SAME(product_value_q[3])
        `NRC_SAME(term_re_q)
        `NRC_SAME(term_im_q)
      end
    end
  end

endmodule
