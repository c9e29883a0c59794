`include "nrc_assert.svh"

module nrc_preeq
  import nrc_pkg::*;
  import nrc_preeq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  peq_cfg_t                       cfg_i,
    input  osr_mode_e                      mode_req_i,
    input  peq_coef_write_t                coef_write_i,
    input  peq_swap_t                      swap_i,
    input  adc_pair_t                      adc_i,
    input  logic                           defect_i,
    output peq_lanes_t                     lanes_o,
    output logic            [CUTOFF_W-1:0] cutoff_code_o,
    output logic                           settle_o,
    output logic                           mode_flush_o,
    output peq_coef_t                      shadow_coef_o[PEQ_TAPS],
    output peq_coef_t                      active_coef_o[PEQ_TAPS],
    output peq_status_t                    status_o
);

  localparam int unsigned STAGES = PEQ_LATENCY - 1;
  localparam int unsigned LANE_ROWS = PEQ_TAPS_4X * BOOTH_DIGITS;

  osr_mode_e mode;
  logic mode_clear;
  peq_coef_t active_coef[PEQ_TAPS];

  adc_sample_t window[PEQ_TAPS];
  adc_sample_t history_q[PEQ_HIST];

  peq_coef_t gen_coef[PEQ_GENS];
  adc_sample_t gen_sample[PEQ_GENS];
  booth_pp_t gen_pp[PEQ_GENS];

  logic [STAGES:1] valid_q;
  logic [STAGES:1] defect_q;
  osr_mode_e mode_q[STAGES:1];

  logic [ADC_LANES-1:0][TREE_ROWS-1:0][PEQ_ACC_W-1:0] tree_rows;
  logic [ADC_LANES-1:0][TREE_MID_ROWS-1:0][PEQ_ACC_W-1:0] mid_rows;
  logic [2*TREE_MID_ROWS-1:0][PEQ_ACC_W-1:0] merge_rows;
  logic [ADC_LANES-1:0][1:0][PEQ_ACC_W-1:0] final_rows;
  peq_acc_t acc_q[ADC_LANES];
  peq_lanes_t lanes_d;
  peq_lanes_t lanes_q;

  nrc_preeq_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .mode_req_i   (mode_req_i),
      .coef_write_i (coef_write_i),
      .swap_i       (swap_i),
      .mode_o       (mode),
      .mode_clear_o (mode_clear),
      .cutoff_code_o(cutoff_code_o),
      .settle_o     (settle_o),
      .mode_flush_o (mode_flush_o),
      .shadow_coef_o(shadow_coef_o),
      .active_coef_o(active_coef),
      .status_o     (status_o)
  );

  assign active_coef_o = active_coef;

  // sample window, newest first
  assign window[0] = adc_i[1];
  assign window[1] = adc_i[0];
  for (genvar tap = ADC_LANES; tap < PEQ_TAPS; tap++) begin : g_window
    assign window[tap] = history_q[tap-ADC_LANES];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < PEQ_HIST; tap++) history_q[tap] <= '0;
    end else if (flush_i || mode_clear) begin
      for (int tap = 0; tap < PEQ_HIST; tap++) history_q[tap] <= '0;
    end else begin
      for (int tap = 0; tap < PEQ_HIST; tap++) history_q[tap] <= window[tap];
    end
  end

  // stage 1: generator operands
  // generators 0 to 16 serve lane 1, and 17 to 33 serve lane 0 at 4x or taps 17 to 32 at 8x
  for (genvar tap = 0; tap < PEQ_TAPS_4X; tap++) begin : g_operands
    assign gen_coef[tap]   = active_coef[tap];
    assign gen_sample[tap] = window[tap];

    if (tap + PEQ_TAPS_4X < PEQ_TAPS) begin : g_shared
      assign gen_coef[PEQ_TAPS_4X+tap] =
          (mode == MODE_8X) ? active_coef[PEQ_TAPS_4X+tap] : active_coef[tap];
      assign gen_sample[PEQ_TAPS_4X+tap] =
          (mode == MODE_8X) ? window[PEQ_TAPS_4X+tap] : window[tap+1];
    end else begin : g_spare
      assign gen_coef[PEQ_TAPS_4X+tap]   = (mode == MODE_8X) ? '0 : active_coef[tap];
      assign gen_sample[PEQ_TAPS_4X+tap] = window[tap+1];
    end
  end

  for (genvar gen = 0; gen < PEQ_GENS; gen++) begin : g_gen
    nrc_booth_pp u_booth_pp (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .coef_i  (gen_coef[gen]),
        .sample_i(gen_sample[gen]),
        .pp_o    (gen_pp[gen])
    );
  end

  // sideband pipeline, flush drops every slot in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      defect_q <= '0;
      for (int stage = 1; stage <= STAGES; stage++) mode_q[stage] <= MODE_4X;
    end else begin
      valid_q   <= {valid_q[STAGES-1:1], 1'b1} & {STAGES{!flush_i}};
      defect_q  <= {defect_q[STAGES-1:1], defect_i};
      mode_q[1] <= mode;
      for (int stage = 2; stage <= STAGES; stage++) mode_q[stage] <= mode_q[stage-1];
    end
  end

  // stage 2: tree rows, lane 1 from generators 0 to 16 and lane 0 from 17 to 33
  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane_rows
    localparam int unsigned FIRST_GEN = (lane == 0) ? PEQ_TAPS_4X : 0;

    for (genvar tap = 0; tap < PEQ_TAPS_4X; tap++) begin : g_tap
      logic [2*BOOTH_DIGITS-1:0] negate_bits;

      for (genvar digit = 0; digit < BOOTH_DIGITS; digit++) begin : g_digit
        assign tree_rows[lane][BOOTH_DIGITS*tap+digit] = PEQ_ACC_W'(
            signed'(gen_pp[FIRST_GEN+tap].row[digit])) << (2 * digit);
        assign negate_bits[2*digit] = gen_pp[FIRST_GEN+tap].negate[digit];
        assign negate_bits[2*digit+1] = 1'b0;
      end

      assign tree_rows[lane][LANE_ROWS+tap] = PEQ_ACC_W'(negate_bits);
    end

    // rounding constant, once per output
    if (lane == 0) begin : g_round
      assign tree_rows[lane][TREE_ROWS-1] = PEQ_ROUND;
    end else begin : g_round_4x
      assign tree_rows[lane][TREE_ROWS-1] = (mode_q[1] == MODE_4X) ? PEQ_ROUND : '0;
    end

    nrc_csa_tree #(
        .ROWS_IN (TREE_ROWS),
        .ROWS_OUT(TREE_MID_ROWS),
        .WIDTH   (PEQ_ACC_W)
    ) u_tree_head (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rows_i(tree_rows[lane]),
        .rows_o(mid_rows[lane])
    );
  end

  // stage 3: tree tails, lane 0 also takes the lane 1 tree at 8x
  assign merge_rows[TREE_MID_ROWS-1:0] = mid_rows[0];
  assign merge_rows[2*TREE_MID_ROWS-1:TREE_MID_ROWS] = (mode_q[2] == MODE_8X) ? mid_rows[1] : '0;

  nrc_csa_tree #(
      .ROWS_IN (2 * TREE_MID_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (PEQ_ACC_W)
  ) u_tree_tail_merge (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rows_i(merge_rows),
      .rows_o(final_rows[0])
  );

  nrc_csa_tree #(
      .ROWS_IN (TREE_MID_ROWS),
      .ROWS_OUT(2),
      .WIDTH   (PEQ_ACC_W)
  ) u_tree_tail (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rows_i(mid_rows[1]),
      .rows_o(final_rows[1])
  );

  // stage 4: carry-propagate adder
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < ADC_LANES; lane++) begin
      acc_q[lane] <= final_rows[lane][0] + final_rows[lane][1];
    end
  end

  // stage 5: shift, saturate, gate
  always_comb begin
    lanes_d.valid  = valid_q[STAGES] && !flush_i;
    lanes_d.defect = lanes_d.valid && defect_q[STAGES];
    lanes_d.mode   = mode_q[STAGES];

    for (int lane = 0; lane < ADC_LANES; lane++) begin
      logic [PEQ_SAT_W-1:0] scaled;
      logic overflow;

      scaled   = acc_q[lane][PEQ_ACC_W-1:PEQ_COEF_FRAC];
      overflow = (scaled[PEQ_SAT_W-1:PEQ_W-1] != '0) && (scaled[PEQ_SAT_W-1:PEQ_W-1] != '1);
      if (overflow) begin
        lanes_d.sample[lane] = {scaled[PEQ_SAT_W-1], {(PEQ_W - 1) {!scaled[PEQ_SAT_W-1]}}};
      end else begin
        lanes_d.sample[lane] = scaled[PEQ_W-1:0];
      end
    end

    if (!lanes_d.valid) begin
      lanes_d.sample = '0;
    end else if (mode_q[STAGES] == MODE_8X) begin
      lanes_d.sample[1] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
    end else begin
      lanes_q <= lanes_d;
    end
  end

  assign lanes_o = lanes_q;

  // invariants
  `NRC_ASSERT_KNOWN(lanes_known, lanes_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(flags_known, {cutoff_code_o, settle_o, mode_flush_o}, clk_i, rst_ni)
  `NRC_ASSERT(idle_lanes_zero, !lanes_o.valid |-> (lanes_o.sample == '0) && !lanes_o.defect, clk_i,
              rst_ni)
  `NRC_ASSERT(lane1_zero_at_8x, (lanes_o.mode == MODE_8X) |-> (lanes_o.sample[1] == '0), clk_i,
              rst_ni)
  `NRC_ASSERT(mode_changes_with_flush, (lanes_o.mode != $past(lanes_o.mode)) |-> mode_flush_o,
              clk_i, rst_ni)
  `NRC_ASSERT(flush_empties_pipeline, flush_i |=> !lanes_o.valid, clk_i, rst_ni)

  `NRC_COVER(saturated_high, lanes_o.valid && (lanes_o.sample[0] == PEQ_W'(2 ** (PEQ_W - 1) - 1)),
             clk_i, rst_ni)
  `NRC_COVER(first_new_mode, mode_flush_o && lanes_o.valid, clk_i, rst_ni)

endmodule
