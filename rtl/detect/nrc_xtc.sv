`include "nrc_assert.svh"

module nrc_xtc
  import nrc_pkg::*;
  import nrc_timing_pkg::nco_strobe_t;
#(
    parameter int unsigned TAPS = XTC_TAPS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input xtc_cfg_t cfg_i,
    input xtc_tap_write_t tap_write_i,
    // min_run3 only prunes the trellis and plays no part in the levels
    /* verilator lint_off UNUSEDSIGNAL */
    input target_cfg_t target_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input hold_t hold_i,
    input logic adapt_i,
    input osr_mode_e mode_i,
    input nco_strobe_t nco_strobe_i,
    input xtc_neighbour_t neighbour_i[XTC_NEIGHBOURS],
    input eq_sample_t eq_i,
    input tentative_t tentative_i,
    output eq_sample_t eq_o,
    output logic tick_o,
    output lms_error_t error_o,
    output xtc_coef_t coef_o[XTC_NEIGHBOURS][TAPS],
    output xtc_status_t status_o
);

  localparam int unsigned NB = XTC_NEIGHBOURS;
  localparam int unsigned CENTRE = (TAPS - 1) / 2;
  localparam int unsigned MAIN_DELAY = XTC_SKEW_MAX + CENTRE;
  localparam int unsigned REF_DEPTH = XTC_REF_DEPTH;
  localparam int unsigned SELECT_W = $clog2(REF_DEPTH + 1);
  localparam int unsigned LINE_W = $clog2(REF_DEPTH);
  localparam int unsigned X_W = STB_W;
  localparam int unsigned C_W = XTC_COEF_W;
  localparam int unsigned COEF_FRAC = XTC_COEF_FRAC;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned LOW_W = 5;
  localparam int unsigned HIGH_W = X_W - LOW_W;
  localparam int unsigned PART_W = C_W + LOW_W;
  localparam int unsigned PROD_W = C_W + X_W;
  localparam int unsigned LEAVES = 16;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned ERR_W = LMS_ERR_W;
  localparam int unsigned LEVEL_W = 10;
  localparam int unsigned EPART_W = ERR_W + LOW_W;
  localparam int unsigned EPROD_W = ERR_W + X_W;
  localparam int unsigned STEP_W = EPROD_W + COEF_FRAC;
  localparam int unsigned UPD_W = STEP_W + 2;
  localparam int unsigned STORE_DEPTH = XTC_STORE_DEPTH;
  localparam int unsigned PTR_W = $clog2(STORE_DEPTH);
  localparam int unsigned SNAP_W = 7;
  localparam logic signed [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic signed [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  localparam logic signed [XTC_SKEW_W-1:0] SKEW_HIGH = XTC_SKEW_W'(XTC_SKEW_MAX);
  localparam logic signed [XTC_SKEW_W-1:0] SKEW_LOW = -SKEW_HIGH;
  localparam int ALIGNED_OFFSET = XTC_SKEW_MAX + XTC_EQ_DELAY;

  typedef logic signed [X_W-1:0] sample_t;

  typedef struct packed {
    logic good;
    sample_t sample;
  } reference_t;

  typedef struct packed {
    logic valid;
    logic defect;
    logic signed [EQ_W-1:0] sample;
  } main_t;

  typedef struct packed {
    logic defect;
    logic signed [EQ_W-1:0] z;
    reference_t [NB-1:0] refs;
  } entry_t;

  // reference path
  xtc_neighbour_t neighbour_q[NB];
  nco_strobe_t strobe_delay_q[XTC_CROSS_CYCLES];
  osr_mode_e mode_delay_q[XTC_CROSS_CYCLES];
  logic active[NB];
  strobe_t interp_out[NB];
  logic [XTC_ALIGN_CYCLES-1:0] align_valid_q[NB];
  reference_t align_q[NB][XTC_ALIGN_CYCLES];
  logic ref_valid[NB];
  reference_t ref_in[NB];

  // strobe-indexed delays
  logic in_strobe;
  main_t main_q[MAIN_DELAY];
  reference_t ref_line_q[NB][REF_DEPTH];
  reference_t ref_window_q[NB][TAPS];
  reference_t selected[NB];
  logic [SELECT_W-1:0] offset[NB];
  logic present_q[NB];
  logic tick_q;

  // filter pipeline
  logic [7:1] filter_valid_q;
  logic [7:1] filter_defect_q;
  reference_t carry_q[7:1][NB];
  logic signed [EQ_W-1:0] main_sample_q[2:1];
  logic subtract_q[2:1];
  logic signed [PART_W-1:0] partial_high_q[NB][TAPS];
  logic signed [PART_W-1:0] partial_low_q[NB][TAPS];
  logic signed [PROD_W-1:0] term_q[LEAVES];
  logic signed [PROD_W:0] pair_sum_q[LEAVES/2];
  logic signed [PROD_W+1:0] quad_sum_q[LEAVES/4];
  logic signed [PROD_W+2:0] octet_sum_q[LEAVES/8];
  logic signed [SUM_W-1:0] filter_sum_q;
  logic signed [SUM_W-1:0] filter_rounded;
  eq_sample_t eq_q;

  // pairing store
  entry_t store_q[STORE_DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  entry_t head;
  logic push;
  logic pop;
  logic full;
  logic write;

  // error pipeline
  logic [3:0] bits_q;
  reference_t decision_window_q[NB][TAPS];
  logic [4:1] error_valid_q;
  logic [4:1] error_defect_q;
  logic [NB-1:0] window_good_q[4:2];
  logic signed [EQ_W-1:0] paired_sample_q;
  logic signed [LEVEL_W-1:0] paired_level_q;
  logic signed [ERR_W-1:0] error_q;
  logic signed [ERR_W-1:0] error_negated;
  sample_t error_window_q[NB][TAPS];
  logic signed [EPART_W-1:0] error_partial_high_q[NB][TAPS];
  logic signed [EPART_W-1:0] error_partial_low_q[NB][TAPS];
  logic signed [STEP_W-1:0] update_term_q[NB][TAPS];
  logic signed [LEVEL_W-1:0] level;

  // tap state
  logic signed [ACC_W-1:0] acc_q[NB][TAPS];
  logic signed [ACC_W-1:0] leak_q[NB][TAPS];
  logic signed [C_W-1:0] coef[NB][TAPS];
  logic signed [C_W-1:0] snap_new_q[NB][TAPS];
  logic signed [C_W-1:0] snap_old_q[NB][TAPS];
  logic [SNAP_W-1:0] snap_count_q;
  logic hold_q;
  logic freeze;
  logic restore;
  logic snap_take;

  // lanes and state cross from the neighbours through one register here
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < NB; j++) neighbour_q[j] <= '0;
    end else begin
      for (int j = 0; j < NB; j++) neighbour_q[j] <= neighbour_i[j];
    end
  end

  // own strobes delayed to meet the neighbours' lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < XTC_CROSS_CYCLES; s++) begin
        strobe_delay_q[s] <= '0;
        mode_delay_q[s]   <= MODE_4X;
      end
    end else if (flush_i) begin
      for (int s = 0; s < XTC_CROSS_CYCLES; s++) begin
        strobe_delay_q[s] <= '0;
        mode_delay_q[s]   <= MODE_4X;
      end
    end else begin
      strobe_delay_q[0] <= nco_strobe_i;
      mode_delay_q[0]   <= mode_i;
      for (int s = 1; s < XTC_CROSS_CYCLES; s++) begin
        strobe_delay_q[s] <= strobe_delay_q[s-1];
        mode_delay_q[s]   <= mode_delay_q[s-1];
      end
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_reference
    assign active[j] = neighbour_q[j].run &&
        (neighbour_q[j].lanes.mode == mode_delay_q[XTC_CROSS_CYCLES-1]);

    nrc_interp u_interp (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .flush_i (flush_i || !active[j]),
        .lanes_i (neighbour_q[j].lanes),
        .strobe_i(strobe_delay_q[XTC_CROSS_CYCLES-1]),
        .strobe_o(interp_out[j])
    );

    // alignment with the post-equalized sample of the same strobe
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        align_valid_q[j] <= '0;
        for (int s = 0; s < XTC_ALIGN_CYCLES; s++) align_q[j][s] <= '0;
      end else if (flush_i) begin
        align_valid_q[j] <= '0;
      end else begin
        align_valid_q[j] <= {align_valid_q[j][XTC_ALIGN_CYCLES-2:0], interp_out[j].valid};
        if (interp_out[j].valid) begin
          align_q[j][0] <= '{
              good: !interp_out[j].defect && neighbour_q[j].phase_lock,
              sample : interp_out[j].sample
          };
        end
        for (int s = 1; s < XTC_ALIGN_CYCLES; s++) begin
          if (align_valid_q[j][s-1]) align_q[j][s] <= align_q[j][s-1];
        end
      end
    end

    assign ref_valid[j] = align_valid_q[j][XTC_ALIGN_CYCLES-1];
    assign ref_in[j] = align_q[j][XTC_ALIGN_CYCLES-1];
  end

  // one reference per strobe from the line. A zero skew still reads it 5 strobes back,
  // because the post-equalized sample carries its bit through the centre tap.
  assign in_strobe = eq_i.valid && !flush_i;

  for (genvar j = 0; j < NB; j++) begin : gen_select
    logic signed [XTC_SKEW_W-1:0] skew;
    logic signed [XTC_SKEW_W-1:0] delta;

    assign skew = $signed(cfg_i.skew[j]);
    assign delta = (skew > SKEW_HIGH) ? SKEW_HIGH : (skew < SKEW_LOW) ? SKEW_LOW : skew;
    assign offset[j] = SELECT_W'(ALIGNED_OFFSET - int'(delta));
    assign selected[j] = ref_line_q[j][LINE_W'(offset[j]-SELECT_W'(1))];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MAIN_DELAY; i++) main_q[i] <= '0;
      for (int j = 0; j < NB; j++) begin
        present_q[j] <= 1'b0;
        for (int i = 0; i < REF_DEPTH; i++) ref_line_q[j][i] <= '0;
        for (int m = 0; m < TAPS; m++) ref_window_q[j][m] <= '0;
      end
    end else if (flush_i) begin
      for (int i = 0; i < MAIN_DELAY; i++) main_q[i] <= '0;
      for (int j = 0; j < NB; j++) begin
        present_q[j] <= 1'b0;
        for (int i = 0; i < REF_DEPTH; i++) ref_line_q[j][i] <= '0;
        for (int m = 0; m < TAPS; m++) ref_window_q[j][m] <= '0;
      end
    end else if (in_strobe) begin
      main_q[0] <= '{valid: 1'b1, defect: eq_i.defect, sample : eq_i.sample};
      for (int i = 1; i < MAIN_DELAY; i++) main_q[i] <= main_q[i-1];
      for (int j = 0; j < NB; j++) begin
        present_q[j] <= ref_valid[j];
        if (ref_valid[j]) begin
          ref_line_q[j][0] <= ref_in[j];
          for (int i = 1; i < REF_DEPTH; i++) ref_line_q[j][i] <= ref_line_q[j][i-1];
          ref_window_q[j][0] <= selected[j];
          for (int m = 1; m < TAPS; m++) ref_window_q[j][m] <= ref_window_q[j][m-1];
        end else begin
          for (int i = 0; i < REF_DEPTH; i++) ref_line_q[j][i] <= '0;
          for (int m = 0; m < TAPS; m++) ref_window_q[j][m] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= in_strobe;
    end
  end

  assign tick_o = tick_q;

  // filter valid chain, an output only once the main delay is full
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
    end else if (flush_i) begin
      filter_valid_q <= '0;
    end else begin
      filter_valid_q <= {filter_valid_q[6:1], in_strobe && main_q[MAIN_DELAY-1].valid};
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_coef
    for (genvar m = 0; m < TAPS; m++) begin : gen_tap
      assign coef[j][m]   = acc_q[j][m][ACC_W-1-:C_W];
      assign coef_o[j][m] = coef[j][m];
    end
  end

  assign filter_rounded = filter_sum_q + SUM_W'(1 << (COEF_FRAC - 1));

  // a flush leaves the data alone because each stage is written before its valid bit moves on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_defect_q <= '0;
      main_sample_q <= '{default: '0};
      subtract_q <= '{default: 1'b0};
      for (int s = 1; s <= 7; s++) begin
        for (int j = 0; j < NB; j++) carry_q[s][j] <= '0;
      end
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) begin
          partial_high_q[j][m] <= '0;
          partial_low_q[j][m]  <= '0;
        end
      end
      for (int i = 0; i < LEAVES; i++) term_q[i] <= '0;
      for (int i = 0; i < LEAVES / 2; i++) pair_sum_q[i] <= '0;
      for (int i = 0; i < LEAVES / 4; i++) quad_sum_q[i] <= '0;
      for (int i = 0; i < LEAVES / 8; i++) octet_sum_q[i] <= '0;
      filter_sum_q <= '0;
    end else begin
      if (in_strobe && main_q[MAIN_DELAY-1].valid) begin
        filter_defect_q[1] <= main_q[MAIN_DELAY-1].defect;
        main_sample_q[1] <= main_q[MAIN_DELAY-1].sample;
        subtract_q[1] <= cfg_i.subtract;
        for (int j = 0; j < NB; j++) carry_q[1][j] <= ref_valid[j] ? selected[j] : '0;
      end
      for (int s = 2; s <= 7; s++) begin
        if (filter_valid_q[s-1]) begin
          filter_defect_q[s] <= filter_defect_q[s-1];
          for (int j = 0; j < NB; j++) carry_q[s][j] <= carry_q[s-1][j];
        end
      end

      if (filter_valid_q[1]) begin
        subtract_q[2] <= subtract_q[1];
        main_sample_q[2] <= main_sample_q[1];
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            partial_high_q[j][m] <= coef[j][m] * $signed(ref_window_q[j][m].sample[X_W-1-:HIGH_W]);
            partial_low_q[j][m] <= coef[j][m] * $signed(
                {1'b0, ref_window_q[j][m].sample[LOW_W-1:0]}
            );
          end
        end
      end

      if (filter_valid_q[2]) begin
        term_q[0] <= PROD_W'(main_sample_q[2]) <<< COEF_FRAC;

        // the synthesis front end ties a register that only its reset assigns to x, so the
        // unused leaves are written with zero as well
        for (int i = 1 + NB * TAPS; i < LEAVES; i++) term_q[i] <= '0;

        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            if (subtract_q[2]) begin
              term_q[1+j*TAPS+m] <= -((PROD_W'(partial_high_q[j][m]) <<< LOW_W) +
                  PROD_W'(partial_low_q[j][m]));
            end else begin
              term_q[1+j*TAPS+m] <= '0;
            end
          end
        end
      end

      if (filter_valid_q[3]) begin
        for (int i = 0; i < LEAVES / 2; i++) begin
          pair_sum_q[i] <= (PROD_W + 1)'(term_q[2*i]) + (PROD_W + 1)'(term_q[2*i+1]);
        end
      end

      if (filter_valid_q[4]) begin
        for (int i = 0; i < LEAVES / 4; i++) begin
          quad_sum_q[i] <= (PROD_W + 2)'(pair_sum_q[2*i]) + (PROD_W + 2)'(pair_sum_q[2*i+1]);
        end
      end

      if (filter_valid_q[5]) begin
        for (int i = 0; i < LEAVES / 8; i++) begin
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

  for (genvar j = 0; j < NB; j++) begin : gen_status
    assign status_o.present[j] = present_q[j];
    assign status_o.clear[j]   = neighbour_q[j].settle;
  end

  // pairing store, written with each output and read with each decision
  assign push  = filter_valid_q[7];
  assign pop   = tentative_i.valid && (count_q != '0);
  assign full  = count_q == (PTR_W + 1)'(STORE_DEPTH);
  assign write = push && (!full || pop);
  assign head  = store_q[read_ptr_q];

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
      store_q[write_ptr_q].defect <= filter_defect_q[7];
      store_q[write_ptr_q].z <= eq_sample(filter_rounded);
      for (int j = 0; j < NB; j++) store_q[write_ptr_q].refs[j] <= carry_q[7][j];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) decision_window_q[j][m] <= '0;
      end
    end else if (flush_i) begin
      bits_q <= '0;
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) decision_window_q[j][m] <= '0;
      end
    end else if (pop) begin
      bits_q <= {bits_q[2:0], tentative_i.bit_value};
      for (int j = 0; j < NB; j++) begin
        decision_window_q[j][0] <= head.refs[j];
        for (int m = 1; m < TAPS; m++) decision_window_q[j][m] <= decision_window_q[j][m-1];
      end
    end
  end

  // the canceller descends with e = z - level, the negation of the shared error
  assign error_negated = -error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_defect_q <= '0;
      paired_sample_q <= '0;
      paired_level_q <= '0;
      error_q <= '0;
      for (int s = 2; s <= 4; s++) window_good_q[s] <= '0;
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) begin
          error_window_q[j][m] <= '0;
          error_partial_high_q[j][m] <= '0;
          error_partial_low_q[j][m] <= '0;
          update_term_q[j][m] <= '0;
        end
      end
    end else begin
      if (pop) begin
        error_defect_q[1] <= head.defect;
        paired_sample_q <= head.z;
        paired_level_q <= level;
      end

      if (error_valid_q[1]) begin
        error_defect_q[2] <= error_defect_q[1];
        error_q <= ERR_W'(paired_level_q - LEVEL_W'(paired_sample_q));
        for (int j = 0; j < NB; j++) begin
          window_good_q[2][j] <= 1'b1;
          for (int m = 0; m < TAPS; m++) begin
            error_window_q[j][m] <= decision_window_q[j][m].sample;
            if (!decision_window_q[j][m].good) window_good_q[2][j] <= 1'b0;
          end
        end
      end

      if (error_valid_q[2]) begin
        error_defect_q[3] <= error_defect_q[2];
        window_good_q[3]  <= window_good_q[2];
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            error_partial_high_q[j][m] <= error_negated * $signed(
                error_window_q[j][m][X_W-1-:HIGH_W]
            );
            error_partial_low_q[j][m] <= error_negated * $signed(
                {1'b0, error_window_q[j][m][LOW_W-1:0]}
            );
          end
        end
      end

      if (error_valid_q[3]) begin
        error_defect_q[4] <= error_defect_q[3];
        window_good_q[4]  <= window_good_q[3];
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            update_term_q[j][m] <= ((STEP_W'(error_partial_high_q[j][m]) <<< (LOW_W + COEF_FRAC))
                + (STEP_W'(error_partial_low_q[j][m]) <<< COEF_FRAC)) >>> cfg_i.mu_shift;
          end
        end
      end
    end
  end

  // tap update with leakage, restore, neighbour clear and freeze
  assign freeze = !cfg_i.adapt || !cfg_i.subtract || !adapt_i || hold_i.defect || hold_i.settle ||
      error_defect_q[4];
  assign restore = hold_i.defect && !hold_q;
  assign snap_take = (snap_count_q == '1) && !hold_i.defect && !hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      snap_count_q <= '0;
    end else if (flush_i) begin
      hold_q <= 1'b0;
      snap_count_q <= '0;
    end else begin
      hold_q <= hold_i.defect;
      snap_count_q <= snap_count_q + SNAP_W'(1);
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_neighbour_taps
    for (genvar m = 0; m < TAPS; m++) begin : gen_tap
      logic signed [UPD_W-1:0] update;
      logic tap_write;

      assign update = UPD_W'(acc_q[j][m]) + UPD_W'(update_term_q[j][m]) - UPD_W'(leak_q[j][m]);
      assign tap_write = tap_write_i.write && (tap_write_i.neighbour == XTC_NEIGHBOUR_IDX_W'(j))
          && (tap_write_i.index == XTC_TAP_IDX_W'(m));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          acc_q[j][m]  <= '0;
          leak_q[j][m] <= '0;
        end else begin
          if (cfg_i.leak_shift == '0) begin
            leak_q[j][m] <= '0;
          end else begin
            leak_q[j][m] <= acc_q[j][m] >>> cfg_i.leak_shift;
          end
          if (neighbour_q[j].settle) begin
            acc_q[j][m] <= '0;
          end else if (tap_write) begin
            acc_q[j][m] <= {tap_write_i.value, 16'h0000};
          end else if (flush_i) begin
            acc_q[j][m] <= acc_q[j][m];
          end else if (restore) begin
            acc_q[j][m] <= {snap_old_q[j][m], 16'h0000};
          end else if (error_valid_q[4] && !freeze && window_good_q[4][j]) begin
            if (update > UPD_W'(ACC_MAX)) begin
              acc_q[j][m] <= ACC_MAX;
            end else if (update < UPD_W'(ACC_MIN)) begin
              acc_q[j][m] <= ACC_MIN;
            end else begin
              acc_q[j][m] <= ACC_W'(update);
            end
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          snap_new_q[j][m] <= '0;
          snap_old_q[j][m] <= '0;
        end else if (neighbour_q[j].settle) begin
          snap_new_q[j][m] <= '0;
          snap_old_q[j][m] <= '0;
        end else if (tap_write) begin
          snap_new_q[j][m] <= tap_write_i.value;
          snap_old_q[j][m] <= tap_write_i.value;
        end else if (snap_take && !flush_i) begin
          snap_new_q[j][m] <= coef[j][m];
          snap_old_q[j][m] <= snap_new_q[j][m];
        end
      end

`ifndef SYNTHESIS
      logic cleared_q;

      always_ff @(posedge clk_i) cleared_q <= neighbour_q[j].settle;

      `NRC_ASSERT(a_clear_holds, !cleared_q || (acc_q[j][m] == '0), clk_i, rst_ni)
`endif
    end
  end

  function automatic logic signed [EQ_W-1:0] eq_sample(logic signed [SUM_W-1:0] rounded);
    if ((rounded >>> COEF_FRAC) > SUM_W'(127)) begin
      return 8'sd127;
    end else if ((rounded >>> COEF_FRAC) < -SUM_W'(128)) begin
      return -8'sd128;
    end
    return EQ_W'(rounded >>> COEF_FRAC);
  endfunction

  if (TAPS < 3 || TAPS > 7 || (TAPS % 2) == 0) begin : gen_taps_check
    $fatal(1, "nrc_xtc: TAPS must be odd, 3 to 7");
  end

  for (genvar j = 0; j < NB; j++) begin : gen_ref_checks
    `NRC_ASSERT(a_ref_with_strobe, !ref_valid[j] || eq_i.valid || flush_i, clk_i, rst_ni)
  end
  `NRC_ASSERT(a_store_write, !(push && !write), clk_i, rst_ni)
  `NRC_ASSERT(a_store_read, !(tentative_i.valid && (count_q == '0)), clk_i, rst_ni)
  `NRC_ASSERT(a_output_follows_strobe, eq_o.valid == $past(filter_valid_q[7]) || $past(flush_i),
              clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_eq_valid_known, eq_o.valid, clk_i, rst_ni)
  `NRC_ASSERT(a_eq_sample_known, !eq_o.valid || !$isunknown(eq_o.sample), clk_i, rst_ni)

`ifndef SYNTHESIS
  // output count and tick
  localparam int unsigned FILL_W = $clog2(MAIN_DELAY + 1);

  logic [FILL_W-1:0] check_fill_q;
  logic [XTC_PIPE_DEPTH-1:0] check_due_q;
  logic check_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fill_q <= '0;
      check_due_q  <= '0;
      check_tick_q <= 1'b0;
    end else begin
      check_tick_q <= eq_i.valid && !flush_i;
      if (flush_i) begin
        check_fill_q <= '0;
        check_due_q  <= '0;
      end else begin
        check_due_q <= {
          check_due_q[XTC_PIPE_DEPTH-2:0], eq_i.valid && (check_fill_q == FILL_W'(MAIN_DELAY))
        };
        if (eq_i.valid && (check_fill_q != FILL_W'(MAIN_DELAY))) begin
          check_fill_q <= check_fill_q + FILL_W'(1);
        end
      end
    end
  end

  `NRC_ASSERT(a_output_count, eq_o.valid == check_due_q[XTC_PIPE_DEPTH-1], clk_i, rst_ni)
  `NRC_ASSERT(a_tick_per_strobe, tick_o == check_tick_q, clk_i, rst_ni)

  // hold, snapshot and restore, from the observed taps
  logic check_hold_q;
  logic [SNAP_W-1:0] check_count_q;
  logic check_instant;
  logic check_restore;

  assign check_instant = (check_count_q == '1) && !hold_i.defect && !check_hold_q && !flush_i;
  assign check_restore = hold_i.defect && !check_hold_q && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_hold_q  <= 1'b0;
      check_count_q <= '0;
    end else if (flush_i) begin
      check_hold_q  <= 1'b0;
      check_count_q <= '0;
    end else begin
      check_hold_q  <= hold_i.defect;
      check_count_q <= check_count_q + SNAP_W'(1);
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_hold_checks
    logic neighbour_settle_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        neighbour_settle_q <= 1'b0;
      end else begin
        neighbour_settle_q <= neighbour_i[j].settle;
      end
    end

    for (genvar m = 0; m < TAPS; m++) begin : gen_tap
      logic written;
      logic kept;
      logic restored;
      logic signed [C_W-1:0] shadow_new_q;
      logic signed [C_W-1:0] shadow_old_q;
      logic kept_q;
      logic restored_q;
      logic signed [ACC_W-1:0] tap_before_q;
      logic signed [ACC_W-1:0] restore_value_q;

      assign written = tap_write_i.write && (tap_write_i.neighbour == XTC_NEIGHBOUR_IDX_W'(j)) &&
          (tap_write_i.index == XTC_TAP_IDX_W'(m));
      assign kept = (hold_i.defect || hold_i.settle || flush_i || !adapt_i) && !check_restore &&
          !written && !neighbour_settle_q;
      assign restored = check_restore && !written && !neighbour_settle_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow_new_q <= '0;
          shadow_old_q <= '0;
        end else if (neighbour_settle_q) begin
          shadow_new_q <= '0;
          shadow_old_q <= '0;
        end else if (written) begin
          shadow_new_q <= tap_write_i.value;
          shadow_old_q <= tap_write_i.value;
        end else if (check_instant) begin
          shadow_new_q <= coef_o[j][m];
          shadow_old_q <= shadow_new_q;
        end
      end

      // explicit previous values keep the checks independent of assertion sampling order
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          kept_q <= 1'b0;
          restored_q <= 1'b0;
          tap_before_q <= '0;
          restore_value_q <= '0;
        end else begin
          kept_q <= kept;
          restored_q <= restored;
          tap_before_q <= acc_q[j][m];
          restore_value_q <= {shadow_old_q, 16'h0000};
        end
      end

      `NRC_ASSERT(a_frozen_in_hold, !kept_q || (acc_q[j][m] == tap_before_q), clk_i, rst_ni)
      `NRC_ASSERT(a_restore_from_snapshot, !restored_q || (acc_q[j][m] == restore_value_q), clk_i,
                  rst_ni)
    end
  end

  // canceller rules
  logic update_ready;
  logic taps_nonzero;

  assign update_ready = error_valid_q[4] && !error_defect_q[4];

  always_comb begin
    taps_nonzero = 1'b0;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) taps_nonzero |= acc_q[j][m] != '0;
    end
  end

  `NRC_COVER(c_restore_taps, restore && taps_nonzero, clk_i, rst_ni)
  `NRC_COVER(c_flush_keeps_taps, flush_i && taps_nonzero, clk_i, rst_ni)

  for (genvar j = 0; j < NB; j++) begin : gen_rule_covers
    logic qualified;
    logic tap_write;
    logic settle_seen_q;

    assign qualified = update_ready && window_good_q[4][j];
    assign tap_write = tap_write_i.write && (tap_write_i.neighbour == XTC_NEIGHBOUR_IDX_W'(j));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_seen_q <= 1'b0;
      end else begin
        settle_seen_q <= neighbour_q[j].settle;
      end
    end

    `NRC_COVER(c_adapt, qualified && !freeze && update_term_q[j][0] != '0, clk_i, rst_ni)
    `NRC_COVER(c_hold_blocks_update,
               qualified && cfg_i.adapt && cfg_i.subtract && (hold_i.defect || hold_i.settle),
               clk_i, rst_ni)
    `NRC_COVER(c_subtract_off_blocks_update,
               qualified && cfg_i.adapt && !cfg_i.subtract && !hold_i.defect && !hold_i.settle,
               clk_i, rst_ni)
    `NRC_COVER(c_unqualified_blocks_update,
               update_ready && !window_good_q[4][j] &&
               cfg_i.adapt && cfg_i.subtract && !hold_i.defect && !hold_i.settle,
               clk_i, rst_ni)
    `NRC_COVER(c_neighbour_stopped, present_q[j] && !neighbour_q[j].run, clk_i, rst_ni)
    `NRC_COVER(c_neighbour_other_mode, present_q[j] && neighbour_q[j].run && !active[j], clk_i,
               rst_ni)
    `NRC_COVER(c_reference_cleared, in_strobe && present_q[j] && !ref_valid[j], clk_i, rst_ni)
    `NRC_COVER(c_swap_clears_taps, neighbour_q[j].settle && taps_nonzero, clk_i, rst_ni)
    `NRC_COVER(c_settle_ends, settle_seen_q && !neighbour_q[j].settle, clk_i, rst_ni)
    `NRC_COVER(c_write_meets_update, tap_write && qualified && !freeze, clk_i, rst_ni)
    `NRC_COVER(c_write_meets_clear, tap_write && neighbour_q[j].settle, clk_i, rst_ni)
  end
`endif

endmodule
