`include "nrc_assert.svh"

module nrc_qmon
  import nrc_pkg::*;
  import nrc_shared_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // control
    input logic                     start_i,
    input logic [  QM_SELECT_W-1:0] select_i,
    input logic [   QM_SHIFT_W-1:0] window_shift_i,
    input logic                     pattern_en_i,
    input logic [QM_SYNC_LEN_W-1:0] sync_len_i,
    input logic                     min_run3_i,

    // beam taps
    input phase_error_t [NUM_BEAMS-1:0] phase_error_i,
    input eq_sample_t   [NUM_BEAMS-1:0] eq_sample_i,
    input beat_t        [NUM_BEAMS-1:0] beat_i,
    input logic         [NUM_BEAMS-1:0] defect_i,

    // results
    input  logic       [QM_HIST_BIN_W-1:0] hist_bin_i,
    output qm_status_t                     status_o,
    output logic       [  QM_JITTER_W-1:0] jitter_o,
    output logic       [    QM_HIST_W-1:0] hist_count_o,
    output logic       [   QM_COUNT_W-1:0] bits_o,
    output logic       [   QM_COUNT_W-1:0] bit_errors_o,
    output logic       [   QM_COUNT_W-1:0] error_events_o
);

  localparam int unsigned HALF_W = QM_ERROR_W / 2;
  localparam int unsigned SQUARE_W = 2 * QM_ERROR_W - 1;
  localparam int unsigned REM_W = QM_ROOT_W + 1;
  localparam int unsigned STEP_W = $clog2(QM_ROOT_W);
  localparam int unsigned SCALED_W = QM_ROOT_W + 6;
  localparam int unsigned DRAIN_STEPS = 3;

  typedef enum logic [2:0] {
    QM_IDLE,
    QM_MEASURE,
    QM_DRAIN,
    QM_ROOT,
    QM_SCALE,
    QM_DONE
  } qm_state_e;

  // selected taps
  phase_error_t tap_phase;
  eq_sample_t tap_eq;
  logic tap_defect;
  logic tap_beat_valid;
  logic tap_frame_start;
  logic [BEAT_BITS-1:0] tap_bits;
  logic [BEAT_BITS-1:0] tap_erasures;

  phase_error_t tap_phase_q;
  eq_sample_t tap_eq_q;
  logic tap_defect_q;
  logic tap_beat_valid_q;
  logic tap_frame_start_q;
  logic [BEAT_BITS-1:0] tap_bits_q;
  logic [BEAT_BITS-1:0] tap_erasures_q;

  always_comb begin
    tap_phase = '0;
    tap_eq = '0;
    tap_defect = 1'b0;
    tap_beat_valid = 1'b0;
    tap_frame_start = 1'b0;
    tap_bits = '0;
    tap_erasures = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (select_i == QM_SELECT_W'(beam)) begin
        tap_phase = phase_error_i[beam];
        tap_eq = eq_sample_i[beam];
        tap_defect = defect_i[beam];
        tap_beat_valid = beat_i[beam].valid;
        tap_frame_start = beat_i[beam].user[TUSER_FRAME_START];
        tap_bits = beat_i[beam].data[BEAT_BITS-1:0];
        tap_erasures = beat_i[beam].data[TDATA_W-BEAT_BITS+:BEAT_BITS];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_phase_q <= '0;
      tap_eq_q <= '0;
      tap_defect_q <= 1'b0;
      tap_beat_valid_q <= 1'b0;
      tap_frame_start_q <= 1'b0;
      tap_bits_q <= '0;
      tap_erasures_q <= '0;
    end else begin
      tap_phase_q <= tap_phase;
      tap_eq_q <= tap_eq;
      tap_defect_q <= tap_defect;
      tap_beat_valid_q <= tap_beat_valid;
      tap_frame_start_q <= tap_frame_start;
      tap_bits_q <= tap_bits;
      tap_erasures_q <= tap_erasures;
    end
  end

  // start and window
  qm_state_e state_q;
  logic [QM_SELECT_W-1:0] select_q;
  logic [QM_SHIFT_W-1:0] shift_q;
  logic [QM_CROSS_W-1:0] crossings_q;
  logic [QM_CROSS_W-1:0] final_crossing;
  logic [STEP_W-1:0] step_q;
  logic invalid_q;
  logic start;
  logic measuring;
  logic crossing;
  logic window_end;

  assign start = start_i || (select_i != select_q);
  assign measuring = (state_q == QM_MEASURE);
  assign crossing = measuring && tap_phase_q.valid;
  assign final_crossing = ~({QM_CROSS_W{1'b1}} << shift_q);
  assign window_end = crossing && (crossings_q == final_crossing);

  // squares from 6-bit halves
  logic signed [HALF_W-1:0] error_high;
  logic [HALF_W-1:0] error_low;
  logic [2*HALF_W-1:0] high_high_q;
  logic signed [2*HALF_W:0] high_low_q;
  logic [2*HALF_W-1:0] low_low_q;
  logic products_valid_q;
  logic [SQUARE_W-1:0] square_q;
  logic square_valid_q;
  logic [SQUARE_W-1:0] square_sum;
  logic [QM_ACC_W-1:0] acc_q;

  assign error_high = tap_phase_q.error[QM_ERROR_W-1:HALF_W];
  assign error_low = tap_phase_q.error[HALF_W-1:0];

  // the true square fits, so the sum is taken modulo 2^SQUARE_W
  assign square_sum = (SQUARE_W'(high_high_q) << (2 * HALF_W)) +
      (SQUARE_W'(high_low_q) << (HALF_W + 1)) + SQUARE_W'(low_low_q);

  // root and scaling
  logic [QM_RADICAND_W-1:0] radicand_q;
  logic [REM_W-1:0] rem_q;
  logic [QM_ROOT_W-1:0] root_q;
  logic [REM_W+1:0] rem_shifted;
  logic [REM_W+1:0] trial;
  logic [REM_W+2:0] difference;
  logic [SCALED_W-1:0] scaled_q;
  logic [SCALED_W-1:0] rounded;
  logic [QM_JITTER_W-1:0] jitter_q;

  assign rem_shifted = {rem_q, radicand_q[QM_RADICAND_W-1-:2]};
  assign trial = (REM_W + 2)'({root_q, 2'b01});
  assign difference = {1'b0, rem_shifted} - {1'b0, trial};
  assign rounded = scaled_q + SCALED_W'(root_q) + SCALED_W'(256);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= QM_IDLE;
      select_q <= '0;
      shift_q <= '0;
      crossings_q <= '0;
      step_q <= '0;
      invalid_q <= 1'b0;
      high_high_q <= '0;
      high_low_q <= '0;
      low_low_q <= '0;
      products_valid_q <= 1'b0;
      square_q <= '0;
      square_valid_q <= 1'b0;
      acc_q <= '0;
      radicand_q <= '0;
      rem_q <= '0;
      root_q <= '0;
      scaled_q <= '0;
      jitter_q <= '0;
    end else if (start) begin
      state_q <= QM_MEASURE;
      select_q <= select_i;
      shift_q <= window_shift_i;
      crossings_q <= '0;
      step_q <= '0;
      invalid_q <= 1'b0;
      products_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      acc_q <= '0;
      jitter_q <= '0;
    end else begin
      // square pipeline
      products_valid_q <= crossing;
      high_high_q <= (2 * HALF_W)'($signed(error_high) * $signed(error_high));
      high_low_q <= $signed(error_high) * $signed({1'b0, error_low});
      low_low_q <= error_low * error_low;
      square_valid_q <= products_valid_q;
      square_q <= square_sum;
      if (square_valid_q) begin
        acc_q <= acc_q + QM_ACC_W'(square_q);
      end

      if (measuring && (tap_defect_q || (tap_eq_q.valid && tap_eq_q.defect))) begin
        invalid_q <= 1'b1;
      end

      unique case (state_q)
        QM_MEASURE: begin
          if (crossing) begin
            crossings_q <= crossings_q + 1'b1;
          end
          if (window_end) begin
            state_q <= QM_DRAIN;
            step_q  <= '0;
          end
        end
        QM_DRAIN: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(DRAIN_STEPS - 1)) begin
            state_q <= QM_ROOT;
            step_q <= '0;
            radicand_q <= QM_RADICAND_W'(acc_q) << (QM_SHIFT_W + 1)'(16 - shift_q);
            rem_q <= '0;
            root_q <= '0;
          end
        end
        QM_ROOT: begin
          radicand_q <= radicand_q << 2;
          if (!difference[REM_W+2]) begin
            rem_q  <= REM_W'(difference);
            root_q <= {root_q[QM_ROOT_W-2:0], 1'b1};
          end else begin
            rem_q  <= REM_W'(rem_shifted);
            root_q <= {root_q[QM_ROOT_W-2:0], 1'b0};
          end
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(QM_ROOT_W - 1)) begin
            state_q <= QM_SCALE;
            step_q  <= '0;
          end
        end
        QM_SCALE: begin
          step_q <= step_q + 1'b1;
          if (step_q == '0) begin
            scaled_q <= (SCALED_W'(root_q) << 4) + (SCALED_W'(root_q) << 3);
          end else begin
            jitter_q <= QM_JITTER_W'(rounded >> 9);
            state_q  <= QM_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // histogram
  nrc_qmon_hist u_hist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start),
      .count_i     (measuring && tap_eq_q.valid),
      .sample_i    (tap_eq_q.sample),
      .read_bin_i  (hist_bin_i),
      .read_count_o(hist_count_o)
  );

  // pattern check
  logic pattern_busy;

  nrc_qmon_pattern u_pattern (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start),
      .load_i       (measuring && tap_beat_valid_q),
      .frame_start_i(tap_frame_start_q),
      .bits_i       (tap_bits_q),
      .erasures_i   (tap_erasures_q),
      .enable_i     (pattern_en_i),
      .sync_len_i   (sync_len_i),
      .min_run3_i   (min_run3_i),
      .busy_o       (pattern_busy),
      .bits_o       (bits_o),
      .errors_o     (bit_errors_o),
      .events_o     (error_events_o)
  );

  assign status_o = '{
          busy: (state_q != QM_IDLE) && (state_q != QM_DONE),
          done: (state_q == QM_DONE),
          invalid: invalid_q
      };
  assign jitter_o = jitter_q;

  // beat fields the monitor does not check
  logic unused_beat;
  always_comb begin
    unused_beat = 1'b0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      unused_beat = unused_beat ^ beat_i[beam].last ^ (^beat_i[beam].user) ^
          (^beat_i[beam].data[TDATA_W-BEAT_BITS-1:BEAT_BITS]);
    end
  end

  `NRC_ASSERT(a_busy_done, !(status_o.busy && status_o.done), clk_i, rst_ni)
  `NRC_ASSERT(a_crossings_bounded, measuring |-> (crossings_q <= final_crossing), clk_i, rst_ni)
  `NRC_ASSERT(a_root_length, (state_q == QM_ROOT) |-> (step_q <= STEP_W'(QM_ROOT_W - 1)), clk_i,
              rst_ni)
  `NRC_ASSERT(
      a_root_ends,
      ((state_q == QM_ROOT) && (step_q == STEP_W'(QM_ROOT_W - 1)) && !start) |=> (state_q == QM_SCALE),
      clk_i, rst_ni)
  `NRC_ASSERT(a_pattern_drained, (state_q == QM_DONE) |-> !pattern_busy, clk_i, rst_ni)
  `NRC_ASSERT(a_square_bound,
              square_valid_q |-> (square_q <= SQUARE_W'(1 << (2 * QM_ERROR_W - 2))), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_control_known, {start_i, select_i, window_shift_i}, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_status_known, status_o, clk_i, rst_ni)

endmodule
