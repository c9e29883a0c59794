`include "nrc_assert.svh"

module nrc_posteq
  import nrc_pkg::*;
#(
    parameter int unsigned TAPS = POSTEQ_TAPS,
    parameter bit EXTERNAL_ERROR = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_i,
    input  lms_cfg_t     cfg_i,
    // min_run3 only prunes the trellis and plays no part in the levels
    /* verilator lint_off UNUSEDSIGNAL */
    input  target_cfg_t  target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hold_t        hold_i,
    input  logic         adapt_i,
    input  strobe_t      strobe_i,
    input  tentative_t   tentative_i,
    input  lms_error_t   error_i,
    output eq_sample_t   eq_o,
    output lms_error_t   error_o,
    output posteq_coef_t coef_o     [TAPS]
);

  localparam int unsigned X_W = STB_W;
  localparam int unsigned C_W = POSTEQ_COEF_W;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned LOW_W = 5;
  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned PART_W = C_W + LOW_W;
  localparam int unsigned PROD_W = C_W + X_W;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned ERR_W = LMS_ERR_W;
  localparam int unsigned LEVEL_W = 10;
  localparam int unsigned EPART_W = ERR_W + LOW_W;
  localparam int unsigned EPROD_W = ERR_W + X_W;
  localparam int unsigned STEP_W = EPROD_W + COEF_FRAC;
  localparam int unsigned UPD_W = STEP_W + 2;
  localparam int unsigned FIFO_DEPTH = EXTERNAL_ERROR ? POSTEQ_STORE_DEPTH_XTC : 32;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned SNAP_W = 7;
  localparam int unsigned PAIRS = (TAPS + 1) / 2;
  localparam int unsigned QUADS = (PAIRS + 1) / 2;
  localparam int unsigned OCTETS = (QUADS + 1) / 2;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  typedef logic signed [X_W-1:0] sample_t;

  typedef struct packed {
    logic defect;
    logic signed [EQ_W-1:0] y;
    sample_t x;
  } entry_t;

  // coefficient state
  logic signed [ACC_W-1:0] acc_q[TAPS];
  logic signed [ACC_W-1:0] leak_q[TAPS];
  logic signed [C_W-1:0] coef[TAPS];
  logic signed [C_W-1:0] snap_new_q[TAPS];
  logic signed [C_W-1:0] snap_old_q[TAPS];
  logic [SNAP_W-1:0] snap_count_q;
  logic init_q;
  logic hold_q;

  // filter pipeline
  sample_t window_q[TAPS];
  logic [7:1] filter_valid_q;
  logic [7:1] filter_defect_q;
  sample_t filter_sample_q[7:1];
  logic signed [PART_W-1:0] partial_high_q[TAPS];
  logic signed [PART_W-1:0] partial_low_q[TAPS];

  // tree levels padded to an even count, the spare entries stay zero
  logic signed [PROD_W-1:0] product_q[2*PAIRS];
  logic signed [PROD_W:0] pair_sum_q[2*QUADS];
  logic signed [PROD_W+1:0] quad_sum_q[2*OCTETS];
  logic signed [PROD_W+2:0] octet_sum_q[2];
  logic signed [SUM_W-1:0] filter_sum_q;
  logic signed [SUM_W-1:0] filter_rounded;
  eq_sample_t eq_q;

  // pairing fifo
  entry_t fifo_q[FIFO_DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  entry_t head;
  logic push;
  logic pop_request;
  logic pop;
  logic full;
  logic write;

  // error pipeline
  logic [3:0] bits_q;
  sample_t decision_window_q[TAPS];
  logic [4:1] error_valid_q;
  logic [4:1] error_defect_q;
  logic signed [EQ_W-1:0] paired_sample_q;
  logic signed [LEVEL_W-1:0] paired_level_q;
  logic signed [ERR_W-1:0] error_q;
  sample_t error_window_q[TAPS];
  logic signed [EPART_W-1:0] error_partial_high_q[TAPS];
  logic signed [EPART_W-1:0] error_partial_low_q[TAPS];
  logic signed [STEP_W-1:0] update_term_q[TAPS];
  logic signed [LEVEL_W-1:0] level;
  logic freeze;
  logic restore;
  logic snap_take;

  for (genvar i = 0; i < TAPS; i++) begin : gen_coef
    assign coef[i]   = acc_q[i][ACC_W-1-:C_W];
    assign coef_o[i] = coef[i];
  end

  // sample window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TAPS; i++) window_q[i] <= '0;
    end else if (flush_i) begin
      for (int i = 0; i < TAPS; i++) window_q[i] <= '0;
    end else if (strobe_i.valid) begin
      window_q[0] <= strobe_i.sample;
      for (int i = 1; i < TAPS; i++) window_q[i] <= window_q[i-1];
    end
  end

  // filter valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
    end else if (flush_i) begin
      filter_valid_q <= '0;
    end else begin
      filter_valid_q <= {filter_valid_q[6:1], strobe_i.valid};
    end
  end

  // filter datapath, one add per stage
  assign filter_rounded = filter_sum_q + SUM_W'(1 << (COEF_FRAC - 1));

  // a flush leaves the data alone because each stage is written before its valid bit moves on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_defect_q <= '0;
      for (int s = 1; s <= 7; s++) filter_sample_q[s] <= '0;
      for (int i = 0; i < TAPS; i++) begin
        partial_high_q[i] <= '0;
        partial_low_q[i]  <= '0;
      end
      for (int i = 0; i < 2 * PAIRS; i++) product_q[i] <= '0;
      for (int i = 0; i < 2 * QUADS; i++) pair_sum_q[i] <= '0;
      for (int i = 0; i < 2 * OCTETS; i++) quad_sum_q[i] <= '0;
      for (int i = 0; i < 2; i++) octet_sum_q[i] <= '0;
      filter_sum_q <= '0;
    end else begin
      // the synthesis front end leaves a register that only its reset assigns undriven, so the
      // spare entries are written with zero on every clock as well
      for (int i = TAPS; i < 2 * PAIRS; i++) product_q[i] <= '0;
      for (int i = PAIRS; i < 2 * QUADS; i++) pair_sum_q[i] <= '0;
      for (int i = QUADS; i < 2 * OCTETS; i++) quad_sum_q[i] <= '0;
      for (int i = OCTETS; i < 2; i++) octet_sum_q[i] <= '0;

      if (strobe_i.valid) begin
        filter_defect_q[1] <= strobe_i.defect;
        filter_sample_q[1] <= strobe_i.sample;
      end
      for (int s = 2; s <= 7; s++) begin
        if (filter_valid_q[s-1]) begin
          filter_defect_q[s] <= filter_defect_q[s-1];
          filter_sample_q[s] <= filter_sample_q[s-1];
        end
      end

      if (filter_valid_q[1]) begin
        for (int i = 0; i < TAPS; i++) begin
          partial_high_q[i] <= coef[i] * $signed(window_q[i][X_W-1-:HIGH_W]);
          partial_low_q[i]  <= coef[i] * $signed({1'b0, window_q[i][LOW_W-1:0]});
        end
      end

      if (filter_valid_q[2]) begin
        for (int i = 0; i < TAPS; i++) begin
          product_q[i] <= (PROD_W'(partial_high_q[i]) <<< LOW_W) + PROD_W'(partial_low_q[i]);
        end
      end

      if (filter_valid_q[3]) begin
        for (int i = 0; i < PAIRS; i++) begin
          pair_sum_q[i] <= (PROD_W + 1)'(product_q[2*i]) + (PROD_W + 1)'(product_q[2*i+1]);
        end
      end

      if (filter_valid_q[4]) begin
        for (int i = 0; i < QUADS; i++) begin
          quad_sum_q[i] <= (PROD_W + 2)'(pair_sum_q[2*i]) + (PROD_W + 2)'(pair_sum_q[2*i+1]);
        end
      end

      if (filter_valid_q[5]) begin
        for (int i = 0; i < OCTETS; i++) begin
          octet_sum_q[i] <= (PROD_W + 3)'(quad_sum_q[2*i]) + (PROD_W + 3)'(quad_sum_q[2*i+1]);
        end
      end

      if (filter_valid_q[6]) begin
        filter_sum_q <= SUM_W'(octet_sum_q[0]) + SUM_W'(octet_sum_q[1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_q <= '0;
    end else if (flush_i) begin
      eq_q <= '0;
    end else begin
      eq_q.valid <= filter_valid_q[7];
      if (filter_valid_q[7]) begin
        eq_q.defect <= filter_defect_q[7];
        eq_q.sample <= eq_sample(filter_rounded);
      end
    end
  end

  assign eq_o = eq_q;
  assign error_o = '{valid: error_valid_q[2], value: error_q};

  // pairing fifo, written with each output and read with each decision
  assign push = filter_valid_q[7];
  assign pop_request = EXTERNAL_ERROR ? error_i.valid : tentative_i.valid;
  assign pop = pop_request && (count_q != '0);
  assign full = count_q == (PTR_W + 1)'(FIFO_DEPTH);
  assign write = push && (!full || pop);
  assign head = fifo_q[read_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (write) begin
        write_ptr_q <= write_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + PTR_W'(1);
      end
      if (write && !pop) begin
        count_q <= count_q + (PTR_W + 1)'(1);
      end else if (pop && !write) begin
        count_q <= count_q - (PTR_W + 1)'(1);
      end
    end
  end

  // entries need no reset, the count guards every read
  always_ff @(posedge clk_i) begin
    if (write) begin
      fifo_q[write_ptr_q] <= '{
          defect: filter_defect_q[7],
          y: eq_sample(filter_rounded),
          x: filter_sample_q[7]
      };
    end
  end

  // target level from the tentative decisions
  always_comb begin
    logic signed [7:0] term_a;
    logic signed [7:0] term_b;
    logic signed [7:0] term_c;
    logic last_a;
    logic last_b;
    last_a = target_i.five_tap ? bits_q[3] : bits_q[2];
    last_b = target_i.five_tap ? bits_q[2] : bits_q[1];
    term_a = '0;
    term_b = '0;
    term_c = '0;
    if (tentative_i.bit_value && last_a) begin
      term_a = $signed({3'b000, target_i.tap_a, 1'b0});
    end else if (!tentative_i.bit_value && !last_a) begin
      term_a = -$signed({3'b000, target_i.tap_a, 1'b0});
    end
    if (bits_q[0] && last_b) begin
      term_b = $signed({3'b000, target_i.tap_b, 1'b0});
    end else if (!bits_q[0] && !last_b) begin
      term_b = -$signed({3'b000, target_i.tap_b, 1'b0});
    end
    if (target_i.five_tap) begin
      term_c = bits_q[1] ? $signed({4'h0, target_i.tap_c}) : -$signed({4'h0, target_i.tap_c});
    end
    level = {(term_a + term_b + term_c), 2'b00};
  end

  // error pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= '0;
    end else if (flush_i) begin
      error_valid_q <= '0;
    end else begin
      error_valid_q <= {error_valid_q[3:1], pop};
    end
  end

  // decision history, cleared by a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      for (int i = 0; i < TAPS; i++) decision_window_q[i] <= '0;
    end else if (flush_i) begin
      bits_q <= '0;
      for (int i = 0; i < TAPS; i++) decision_window_q[i] <= '0;
    end else if (pop) begin
      bits_q <= EXTERNAL_ERROR ? '0 : {bits_q[2:0], tentative_i.bit_value};
      decision_window_q[0] <= head.x;
      for (int i = 1; i < TAPS; i++) decision_window_q[i] <= decision_window_q[i-1];
    end
  end

  // error datapath, guarded by the error valid chain like the filter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_defect_q <= '0;
      paired_sample_q <= '0;
      paired_level_q <= '0;
      error_q <= '0;
      for (int i = 0; i < TAPS; i++) begin
        error_window_q[i] <= '0;
        error_partial_high_q[i] <= '0;
        error_partial_low_q[i] <= '0;
        update_term_q[i] <= '0;
      end
    end else begin
      // an external error is already level - z and passes E2 unchanged
      if (pop) begin
        error_defect_q[1] <= head.defect;
        if (EXTERNAL_ERROR) begin
          paired_sample_q <= '0;
          paired_level_q  <= LEVEL_W'(error_i.value);
        end else begin
          paired_sample_q <= head.y;
          paired_level_q  <= level;
        end
      end

      if (error_valid_q[1]) begin
        error_defect_q[2] <= error_defect_q[1];
        error_q <= ERR_W'(paired_level_q - LEVEL_W'(paired_sample_q));
        for (int i = 0; i < TAPS; i++) error_window_q[i] <= decision_window_q[i];
      end

      if (error_valid_q[2]) begin
        error_defect_q[3] <= error_defect_q[2];
        for (int i = 0; i < TAPS; i++) begin
          error_partial_high_q[i] <= error_q * $signed(error_window_q[i][X_W-1-:HIGH_W]);
          error_partial_low_q[i]  <= error_q * $signed({1'b0, error_window_q[i][LOW_W-1:0]});
        end
      end

      if (error_valid_q[3]) begin
        error_defect_q[4] <= error_defect_q[3];
        for (int i = 0; i < TAPS; i++) begin
          update_term_q[i] <= ((STEP_W'(error_partial_high_q[i]) <<< (LOW_W + COEF_FRAC)) + (STEP_W'(error_partial_low_q[i]) <<< COEF_FRAC))
              >>> cfg_i.mu_shift;
        end
      end
    end
  end

  // coefficient update with leakage, restore and freeze
  assign freeze = !cfg_i.lms_en || !adapt_i || hold_i.defect || hold_i.settle || error_defect_q[4];
  assign restore = hold_i.defect && !hold_q;
  assign snap_take = (snap_count_q == '1) && !hold_i.defect && !hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      hold_q <= 1'b0;
      snap_count_q <= '0;
    end else if (flush_i) begin
      init_q <= 1'b0;
      hold_q <= 1'b0;
      snap_count_q <= '0;
    end else begin
      init_q <= 1'b0;
      hold_q <= hold_i.defect;
      snap_count_q <= snap_count_q + SNAP_W'(1);
    end
  end

  for (genvar i = 0; i < TAPS; i++) begin : gen_tap
    logic signed [UPD_W-1:0] update;

    assign update = UPD_W'(acc_q[i]) + UPD_W'(update_term_q[i]) - UPD_W'(leak_q[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[i]  <= '0;
        leak_q[i] <= '0;
      end else begin
        if (cfg_i.leak_shift == '0) begin
          leak_q[i] <= '0;
        end else begin
          leak_q[i] <= acc_q[i] >>> cfg_i.leak_shift;
        end
        if (flush_i || init_q) begin
          acc_q[i] <= {cfg_i.coef_init[i], 16'h0000};
        end else if (restore) begin
          acc_q[i] <= {snap_old_q[i], 16'h0000};
        end else if (error_valid_q[4] && !freeze) begin
          if (update > UPD_W'(ACC_MAX)) begin
            acc_q[i] <= ACC_MAX;
          end else if (update < UPD_W'(ACC_MIN)) begin
            acc_q[i] <= ACC_MIN;
          end else begin
            acc_q[i] <= ACC_W'(update);
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snap_new_q[i] <= '0;
        snap_old_q[i] <= '0;
      end else if (flush_i || init_q) begin
        snap_new_q[i] <= cfg_i.coef_init[i];
        snap_old_q[i] <= cfg_i.coef_init[i];
      end else if (snap_take) begin
        snap_new_q[i] <= coef[i];
        snap_old_q[i] <= snap_new_q[i];
      end
    end

`ifndef SYNTHESIS
    // explicit previous values keep the check independent of assertion sampling order
    logic signed [ACC_W-1:0] acc_prev_q;
    logic frozen_prev_q;

    always_ff @(posedge clk_i) begin
      acc_prev_q <= acc_q[i];
      frozen_prev_q <= (hold_i.settle || !cfg_i.lms_en || hold_i.defect) && !restore && !flush_i
          && !init_q;
    end

    `NRC_ASSERT(frozen_in_hold, !frozen_prev_q || (acc_q[i] == acc_prev_q), clk_i, rst_ni)

    // no adaptation until the beam qualifies it
    logic idle_prev_q;

    always_ff @(posedge clk_i) begin
      idle_prev_q <= !adapt_i && !restore && !flush_i && !init_q;
    end

    `NRC_ASSERT(frozen_unqualified, !idle_prev_q || (acc_q[i] == acc_prev_q), clk_i, rst_ni)
`endif
  end

  function automatic logic signed [EQ_W-1:0] eq_sample(logic signed [SUM_W-1:0] rounded);
    if ((rounded >>> COEF_FRAC) > SUM_W'(127)) begin
      return 8'sd127;
    end else if ((rounded >>> COEF_FRAC) < -SUM_W'(128)) begin
      return -8'sd128;
    end
    return EQ_W'(rounded >>> COEF_FRAC);
  endfunction

  // the other source of the error is left open
  if (EXTERNAL_ERROR) begin : gen_external
    logic unused_tentative;
    assign unused_tentative = ^{tentative_i, level, head.y};
  end else begin : gen_internal
    logic unused_error;
    assign unused_error = ^error_i;
  end

  // the pipeline has three tree levels and the initial values come from the package table
  if (TAPS < 1 || TAPS > POSTEQ_TAPS || OCTETS > 2) begin : gen_taps_check
    $fatal(1, "nrc_posteq: TAPS out of range");
  end

  `NRC_ASSERT(fifo_no_overflow, !(push && !write), clk_i, rst_ni)
  `NRC_ASSERT(fifo_no_underflow, !(pop_request && (count_q == '0)), clk_i, rst_ni)
  `NRC_ASSERT(fifo_count_bounded, count_q <= (PTR_W + 1)'(FIFO_DEPTH), clk_i, rst_ni)
  `NRC_ASSERT(output_follows_strobe, eq_o.valid == $past(filter_valid_q[7]) || $past(flush_i),
              clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(eq_valid_known, eq_o.valid, clk_i, rst_ni)
  `NRC_ASSERT(eq_sample_known, !eq_o.valid || !$isunknown(eq_o.sample), clk_i, rst_ni)
  `NRC_COVER(restore_seen, restore, clk_i, rst_ni)

endmodule
