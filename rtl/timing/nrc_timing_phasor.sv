`include "nrc_assert.svh"

module nrc_timing_phasor
  import nrc_timing_pkg::*;
  import nrc_phasor_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          run_i,
    input  logic                          hold_i,
    input  logic                          pull_i,
    input  logic                          start_i,
    input  logic        [ HF_BLOCK_W-1:0] block_i,
    input  logic        [HF_WINDOW_W-1:0] window_i,
    input  logic                          error_valid_i,
    input  logic        [ PH_INDEX_W-1:0] index_i,
    input  logic                          strobe_i,
    output logic                          result_o,
    output logic signed [   PH_SUM_W-1:0] re_o,
    output logic signed [   PH_SUM_W-1:0] im_o
);

  localparam int unsigned COUNT_W = HF_WINDOW_MAX + 1;
  localparam int unsigned HALF_W = PH_BLOCK_W / 2;
  localparam int unsigned LOW_W = PH_BLOCK_W + HALF_W + 1;
  localparam int unsigned HIGH_W = PH_BLOCK_W + HALF_W;
  localparam int unsigned PRODUCT_W = 2 * PH_BLOCK_W;
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned STAGES = 4;

  typedef logic signed [PH_ACC_W-1:0] acc_t;
  typedef logic signed [PH_BLOCK_W-1:0] block_t;

  // window and block ends, tested on the count before the strobe
  logic live, count, strobe;
  logic window_end, block_end;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] window_last;
  logic [COUNT_W-1:0] block_mask;
  acc_t offset;

  assign live = pull_i && run_i && !start_i;
  assign count = live && !hold_i;
  assign strobe = count && strobe_i;

  assign window_last = (COUNT_W'(1) << window_i) - 1'b1;
  assign block_mask = (COUNT_W'(1) << block_i) - 1'b1;
  assign offset = acc_t'(1) <<< (block_i - 1'b1);

  assign window_end = strobe && count_q == window_last;
  assign block_end = strobe && ((count_q & block_mask) == block_mask || window_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else if (!live || window_end) count_q <= '0;
    else if (strobe) count_q <= count_q + 1'b1;
  end

  // block accumulators, started at half a step of the block shift so the shift rounds
  logic signed [PHASOR_W-1:0] phasor_x, phasor_y;
  acc_t acc_x_q, acc_y_q;
  acc_t sum_x, sum_y;
  block_t cur_x_q, cur_y_q, prev_x_q, prev_y_q;
  logic cur_q;

  // the sums are taken only in counted cycles, so the hold selects the register input and stays
  // off the adder path
  assign phasor_x = error_valid_i ? PHASOR_COS[index_i] : '0;
  assign phasor_y = error_valid_i ? PHASOR_SIN[index_i] : '0;
  assign sum_x = acc_x_q + acc_t'(phasor_x);
  assign sum_y = acc_y_q + acc_t'(phasor_y);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_x_q <= '0;
      acc_y_q <= '0;
      cur_q   <= 1'b0;
    end else if (!live || hold_i) begin
      acc_x_q <= offset;
      acc_y_q <= offset;
      cur_q   <= 1'b0;
    end else if (block_end) begin
      acc_x_q <= offset;
      acc_y_q <= offset;
      cur_q   <= 1'b1;
    end else begin
      acc_x_q <= sum_x;
      acc_y_q <= sum_y;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_x_q  <= '0;
      cur_y_q  <= '0;
      prev_x_q <= '0;
      prev_y_q <= '0;
    end else if (live && block_end) begin
      cur_x_q  <= block_t'(sum_x >>> block_i);
      cur_y_q  <= block_t'(sum_y >>> block_i);
      prev_x_q <= cur_x_q;
      prev_y_q <= cur_y_q;
    end
  end

  // product pipeline: partial products, products, terms, window sum
  logic [STAGES-1:0] product_q;
  logic [STAGES-1:0] close_q;
  block_t left[PRODUCTS];
  block_t right[PRODUCTS];
  logic signed [LOW_W-1:0] low_q[PRODUCTS];
  logic signed [HIGH_W-1:0] high_q[PRODUCTS];
  logic signed [PRODUCT_W-1:0] product_value_q[PRODUCTS];
  logic signed [PH_TERM_W-1:0] term_re_q, term_im_q;

  // re = Xp Xc + Yp Yc and im = Xp Yc - Yp Xc
  assign left[0]  = prev_x_q;
  assign right[0] = cur_x_q;
  assign left[1]  = prev_y_q;
  assign right[1] = cur_y_q;
  assign left[2]  = prev_x_q;
  assign right[2] = cur_y_q;
  assign left[3]  = prev_y_q;
  assign right[3] = cur_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      close_q   <= '0;
    end else if (!live) begin
      product_q <= '0;
      close_q   <= '0;
    end else begin
      product_q <= {product_q[STAGES-2:0], block_end && cur_q};
      close_q   <= {close_q[STAGES-2:0], window_end};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < PRODUCTS; i++) begin
      low_q[i] <= LOW_W'(left[i]) * $signed({1'b0, right[i][HALF_W-1:0]});
      high_q[i] <= HIGH_W'(left[i]) * HIGH_W'($signed(right[i][PH_BLOCK_W-1:HALF_W]));
      product_value_q[i] <= (PRODUCT_W'(high_q[i]) <<< HALF_W) + PRODUCT_W'(low_q[i]);
    end
    term_re_q <= PH_TERM_W'(product_value_q[0]) + PH_TERM_W'(product_value_q[1]);
    term_im_q <= PH_TERM_W'(product_value_q[2]) - PH_TERM_W'(product_value_q[3]);
  end

  logic signed [PH_SUM_W-1:0] window_re_q, window_im_q;
  logic signed [PH_SUM_W-1:0] window_re, window_im;
  logic result_q;
  logic signed [PH_SUM_W-1:0] re_q, im_q;

  assign window_re = window_re_q + (product_q[STAGES-1] ? PH_SUM_W'(term_re_q) : '0);
  assign window_im = window_im_q + (product_q[STAGES-1] ? PH_SUM_W'(term_im_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_re_q <= '0;
      window_im_q <= '0;
      result_q    <= 1'b0;
      re_q        <= '0;
      im_q        <= '0;
    end else begin
      result_q <= live && close_q[STAGES-1];
      re_q     <= (live && close_q[STAGES-1]) ? window_re : '0;
      im_q     <= (live && close_q[STAGES-1]) ? window_im : '0;
      if (!live || close_q[STAGES-1]) begin
        window_re_q <= '0;
        window_im_q <= '0;
      end else begin
        window_re_q <= window_re;
        window_im_q <= window_im;
      end
    end
  end

  assign result_o = result_q;
  assign re_o = re_q;
  assign im_o = im_q;

  // checks
  logic acc_in_bound;
  logic signed [PH_ACC_W-1:0] block_x, block_y;

  assign acc_in_bound = acc_x_q[PH_ACC_W-1] == acc_x_q[PH_ACC_W-2] &&
      acc_y_q[PH_ACC_W-1] == acc_y_q[PH_ACC_W-2];
  assign block_x = sum_x >>> block_i;
  assign block_y = sum_y >>> block_i;

  `NRC_ASSERT(
      a_shot_fields,
      live |-> block_i >= HF_BLOCK_W'(HF_BLOCK_MIN) && window_i <= HF_WINDOW_W'(HF_WINDOW_MAX),
      clk_i, rst_ni)
  `NRC_ASSERT(a_acc_bound, acc_in_bound, clk_i, rst_ni)
  `NRC_ASSERT(
      a_block_fits,
      live && block_end |-> block_x == PH_ACC_W'(block_t'(block_x)) && block_y == PH_ACC_W'(block_t'(block_y)),
      clk_i, rst_ni)
  `NRC_ASSERT(a_count_in_window, live |-> count_q <= window_last, clk_i, rst_ni)
  `NRC_ASSERT(
      a_idle_empty,
      !live |=> count_q == '0 && !cur_q && product_q == '0 && close_q == '0 && window_re_q == '0 && window_im_q == '0 && !result_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_hold_not_counted, hold_i && live |=> $stable(count_q) && !cur_q, clk_i, rst_ni)
  `NRC_ASSERT(a_result_zero_when_low, !result_q |-> re_q == '0 && im_q == '0, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_result_known, {result_o, re_o, im_o}, clk_i, rst_ni)

endmodule
