`include "nrc_assert.svh"

module nrc_beam_fade
  import nrc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  sova_cfg_t                 cfg_i,
    input  logic         [       5:0] reacq_level_i,
    input  logic         [GAIN_W-1:0] gain_code_i,
    input  lms_error_t                error_i,
    input  phase_error_t              phase_error_i,
    input  logic                      locked_i,
    input  logic                      defect_i,
    input  logic                      unreliable_i,
    output logic                      fade_o,
    output logic                      error_high_o
);

  localparam int unsigned MAG_W = 6;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam int unsigned AVG_SHIFT = 6;
  localparam int unsigned AVG_W = MAG_W + AVG_SHIFT;
  localparam int unsigned FADE_LEVEL_SHIFT = AVG_SHIFT - 2;
  localparam int unsigned FADE_ENTRY_SHIFT = AVG_SHIFT - 5;
  localparam int unsigned FADE_EXIT_SHIFT = AVG_SHIFT - 4;
  localparam int unsigned BASE_SHIFT = 12;
  localparam int unsigned BASE_W = GAIN_W + BASE_SHIFT;
  localparam int unsigned REACQ_SHIFT = 4;
  localparam int unsigned REACQ_W = MAG_W + REACQ_SHIFT;
  localparam int unsigned REACQ_LEVEL_SHIFT = REACQ_SHIFT - 2;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.llr_scale, cfg_i.guard_pre, cfg_i.guard_post};

  // error magnitude
  logic error_negative;
  logic [LMS_ERR_W-1:0] error_abs;
  logic magnitude_valid_q;
  logic [MAG_W-1:0] magnitude_q;

  assign error_negative = error_i.value[LMS_ERR_W-1];
  assign error_abs = error_negative ? LMS_ERR_W'(-error_i.value) : LMS_ERR_W'(error_i.value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      magnitude_valid_q <= 1'b0;
      magnitude_q <= '0;
    end else if (flush_i) begin
      magnitude_valid_q <= 1'b0;
      magnitude_q <= '0;
    end else begin
      magnitude_valid_q <= error_i.valid;
      if (error_i.valid) begin
        magnitude_q <= (error_abs > LMS_ERR_W'(MAG_MAX)) ? MAG_MAX : error_abs[MAG_W-1:0];
      end
    end
  end

  // short average of the magnitude and slow baseline of the gain code
  logic fade_q;
  logic base_valid_q;
  logic [AVG_W-1:0] average_q;
  logic [BASE_W-1:0] base_q;
  logic [GAIN_W-1:0] gain_q;
  logic base_load;
  logic base_update;

  // the baseline stands still over a fade, a defect or a reacquisition, so it keeps the level
  // of the good signal before them. the average is held over any of these spans and restarts
  // after any other lock loss, because the gain loop leaves lock on a fast level step and the
  // errors of the step would otherwise outlast it.
  assign base_load   = !base_valid_q && locked_i && !unreliable_i;
  assign base_update = base_valid_q && magnitude_valid_q && !fade_q && !unreliable_i;

  // gain_q runs through a clear, so a baseline loaded in the first cycle after it takes the
  // code and not 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_q <= '0;
    end else begin
      gain_q <= gain_code_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
      base_valid_q <= 1'b0;
      base_q <= '0;
    end else if (flush_i) begin
      average_q <= '0;
      base_valid_q <= 1'b0;
      base_q <= '0;
    end else begin
      if (unreliable_i || (fade_q && !locked_i)) begin
        average_q <= average_q;
      end else if (!locked_i) begin
        average_q <= '0;
      end else if (magnitude_valid_q) begin
        average_q <= average_q + AVG_W'(magnitude_q) - (average_q >> AVG_SHIFT);
      end
      if (base_load) begin
        base_valid_q <= 1'b1;
        base_q <= {gain_q, BASE_SHIFT'(0)};
      end else if (base_update) begin
        base_q <= base_q + BASE_W'(gain_q) - (base_q >> BASE_SHIFT);
      end
    end
  end

  // thresholds
  // the flag rises at seven eighths of the level and falls only below three quarters of it,
  // because the PRML detector of a fading signal already errs while the average stays some
  // tens of LSB under the level, for hundreds of strobes
  logic [GAIN_W:0] rise_threshold_q;
  logic [GAIN_W:0] gain_late_q;
  logic [AVG_W-1:0] entry_level_q;
  logic [AVG_W-1:0] exit_level_q;
  logic [AVG_W-1:0] hit_level;
  logic level_hit_q;
  logic enabled_q;

  assign hit_level = fade_q ? exit_level_q : entry_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_threshold_q <= '0;
      gain_late_q <= '0;
      entry_level_q <= '0;
      exit_level_q <= '0;
      level_hit_q <= 1'b0;
      enabled_q <= 1'b0;
    end else if (flush_i) begin
      rise_threshold_q <= '0;
      gain_late_q <= '0;
      entry_level_q <= '0;
      exit_level_q <= '0;
      level_hit_q <= 1'b0;
      enabled_q <= 1'b0;
    end else begin
      rise_threshold_q <= (GAIN_W + 1)'(base_q[BASE_W-1-:GAIN_W]) + (GAIN_W + 1)'(cfg_i.fade_rise);
      gain_late_q <= (GAIN_W + 1)'(gain_q);
      entry_level_q <= (AVG_W'(cfg_i.fade_level) << FADE_LEVEL_SHIFT) -
          (AVG_W'(cfg_i.fade_level) << FADE_ENTRY_SHIFT);
      exit_level_q <= (AVG_W'(cfg_i.fade_level) << FADE_LEVEL_SHIFT) -
          (AVG_W'(cfg_i.fade_level) << FADE_EXIT_SHIFT);
      level_hit_q <= average_q >= hit_level;
      enabled_q <= base_valid_q && (cfg_i.fade_level != '0);
    end
  end

  // fade flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fade_q <= 1'b0;
    end else if (flush_i) begin
      fade_q <= 1'b0;
    end else begin
      fade_q <= enabled_q && level_hit_q && (gain_late_q >= rise_threshold_q);
    end
  end

  assign fade_o = fade_q;

  // fast average for the reacquisition flag
  // it runs on through a span, so the span stays open until the errors that opened it have
  // left the average, and restarts only in a defect or out of lock
  logic [REACQ_W-1:0] reacq_average_q;
  logic reacq_hit_q;
  logic [REACQ_W-1:0] near_level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reacq_average_q <= '0;
      reacq_hit_q <= 1'b0;
      near_level_q <= '0;
    end else if (flush_i) begin
      reacq_average_q <= '0;
      reacq_hit_q <= 1'b0;
      near_level_q <= '0;
    end else begin
      if (defect_i || !locked_i) begin
        reacq_average_q <= '0;
      end else if (magnitude_valid_q) begin
        reacq_average_q <= reacq_average_q + REACQ_W'(magnitude_q) -
            (reacq_average_q >> REACQ_SHIFT);
      end
      reacq_hit_q <= (reacq_level_i != '0) &&
          (reacq_average_q >= (REACQ_W'(reacq_level_i) << REACQ_LEVEL_SHIFT));
      near_level_q <= (REACQ_W'(reacq_level_i) << REACQ_LEVEL_SHIFT) -
          REACQ_W'(reacq_level_i >> REACQ_LEVEL_SHIFT);
    end
  end

  // count of large errors among the newest strobes
  // a strobe is large when its magnitude reaches 1.625 times the mean that reacq_level stands
  // for. the first mistimed bits come in short bursts that can leave the average a few LSB
  // under the level for tens of strobes, while a locked beam seldom has more than four large
  // strobes in the window. the count stands at 0 while the level is 0, so a level written
  // under traffic opens no span on strobes judged against a level of 0.
  // the first burst often leaves both a little short, so half the count together with an
  // average at 15/16 of the level also opens the span. noise on a locked beam seldom raises
  // both at once. at 8x the burst can also stay just under the large magnitude while it errs
  // in most strobes, so eight moderate strobes (1.375 times the mean) among the newest 16 open
  // the span as well.
  localparam int unsigned LARGE_WINDOW = 32;
  localparam int unsigned LARGE_COUNT_W = $clog2(LARGE_WINDOW + 1);
  localparam logic [LARGE_COUNT_W-1:0] LARGE_COUNT = 6;
  localparam logic [LARGE_COUNT_W-1:0] NEAR_COUNT = 3;
  localparam int unsigned LARGE_LEVEL_W = MAG_W + 2;
  localparam int unsigned DENSE_WINDOW = 16;
  localparam int unsigned DENSE_COUNT_W = $clog2(DENSE_WINDOW + 1);
  localparam logic [DENSE_COUNT_W-1:0] DENSE_COUNT = 8;

  logic [LARGE_LEVEL_W-1:0] large_base_q;
  logic [LARGE_LEVEL_W-1:0] large_level_q;
  logic large_valid_q;
  logic large_q;
  logic [LARGE_WINDOW-1:0] large_history_q;
  logic [LARGE_COUNT_W-1:0] large_count_q;
  logic large_hit_q;
  logic near_hit_q;
  logic [LARGE_LEVEL_W-1:0] dense_level_q;
  logic dense_q;
  logic [DENSE_WINDOW-1:0] dense_history_q;
  logic [DENSE_COUNT_W-1:0] dense_count_q;
  logic dense_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      large_base_q <= '0;
      large_level_q <= '0;
      large_valid_q <= 1'b0;
      large_q <= 1'b0;
      large_history_q <= '0;
      large_count_q <= '0;
      large_hit_q <= 1'b0;
      near_hit_q <= 1'b0;
      dense_level_q <= '0;
      dense_q <= 1'b0;
      dense_history_q <= '0;
      dense_count_q <= '0;
      dense_hit_q <= 1'b0;
    end else if (flush_i) begin
      large_base_q <= '0;
      large_level_q <= '0;
      large_valid_q <= 1'b0;
      large_q <= 1'b0;
      large_history_q <= '0;
      large_count_q <= '0;
      large_hit_q <= 1'b0;
      near_hit_q <= 1'b0;
      dense_level_q <= '0;
      dense_q <= 1'b0;
      dense_history_q <= '0;
      dense_count_q <= '0;
      dense_hit_q <= 1'b0;
    end else begin
      large_base_q <= LARGE_LEVEL_W'(reacq_level_i) + LARGE_LEVEL_W'(reacq_level_i >> 1);
      large_level_q <= large_base_q + LARGE_LEVEL_W'(reacq_level_i >> 3);
      dense_level_q <= LARGE_LEVEL_W'(reacq_level_i) + LARGE_LEVEL_W'(reacq_level_i >> 2) +
          LARGE_LEVEL_W'(reacq_level_i >> 3);
      if (defect_i || !locked_i || (large_level_q == '0)) begin
        large_valid_q <= 1'b0;
        large_q <= 1'b0;
        large_history_q <= '0;
        large_count_q <= '0;
        dense_q <= 1'b0;
        dense_history_q <= '0;
        dense_count_q <= '0;
      end else begin
        large_valid_q <= magnitude_valid_q;
        large_q <= {magnitude_q, 2'b00} >= large_level_q;
        dense_q <= {magnitude_q, 2'b00} >= dense_level_q;
        if (large_valid_q) begin
          large_history_q <= {large_history_q[LARGE_WINDOW-2:0], large_q};
          if (large_q && !large_history_q[LARGE_WINDOW-1]) begin
            large_count_q <= large_count_q + 1'b1;
          end else if (!large_q && large_history_q[LARGE_WINDOW-1]) begin
            large_count_q <= large_count_q - 1'b1;
          end
          dense_history_q <= {dense_history_q[DENSE_WINDOW-2:0], dense_q};
          if (dense_q && !dense_history_q[DENSE_WINDOW-1]) begin
            dense_count_q <= dense_count_q + 1'b1;
          end else if (!dense_q && dense_history_q[DENSE_WINDOW-1]) begin
            dense_count_q <= dense_count_q - 1'b1;
          end
        end
      end
      large_hit_q <= (reacq_level_i != '0) && (large_count_q >= LARGE_COUNT);
      near_hit_q <= (reacq_level_i != '0) && (near_level_q != '0) &&
          (reacq_average_q >= near_level_q) && (large_count_q >= NEAR_COUNT);
      dense_hit_q <= (reacq_level_i != '0) && (dense_count_q >= DENSE_COUNT);
    end
  end

  // mean phase error for the reacquisition flag
  // a rate step can drag the loop through half a bit while it stays in TRACK. the shifted
  // stream agrees with its own decisions, so the LMS error stays near its locked level, but the
  // phase error runs steadily towards half a bit in one direction before the slip. the short
  // average weighs the newest crossing by one half and opens the span at a quarter bit (512).
  // crosstalk ahead of the canceller spreads the phase error of a locked beam so far that the
  // short average reaches the limit every few hundred crossings, so the test stays off while
  // the mean magnitude over about 64 crossings is an eighth of a bit (256) or more. that mean
  // restarts from half a bit with the short average, so the test waits until it has come down.
  // the mean stands still while a span is open, because a loop that keeps slipping after a rate
  // step would otherwise raise it past the limit and turn the test off for its next slip.
  localparam int unsigned PHASE_ERROR_W = 12;
  localparam int unsigned PHASE_SHIFT = 1;
  localparam int unsigned PHASE_W = PHASE_ERROR_W + PHASE_SHIFT;
  localparam int PHASE_LIMIT = 512;
  localparam int unsigned NOISE_SHIFT = 6;
  localparam int unsigned NOISE_W = PHASE_ERROR_W + NOISE_SHIFT;
  localparam logic [NOISE_W-1:0] NOISE_START = NOISE_W'(1024 << NOISE_SHIFT);
  localparam logic [NOISE_W-1:0] NOISE_QUIET = NOISE_W'(256 << NOISE_SHIFT);

  logic phase_valid_q;
  logic signed [PHASE_ERROR_W-1:0] phase_q;
  logic [PHASE_ERROR_W-1:0] phase_magnitude_q;
  logic signed [PHASE_W-1:0] phase_average_q;
  logic [NOISE_W-1:0] phase_noise_q;
  logic phase_hit_q;
  logic signed [PHASE_ERROR_W-1:0] phase_in;

  assign phase_in = signed'(phase_error_i.error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_valid_q <= 1'b0;
      phase_q <= '0;
      phase_magnitude_q <= '0;
      phase_average_q <= '0;
      phase_noise_q <= NOISE_START;
      phase_hit_q <= 1'b0;
    end else if (flush_i) begin
      phase_valid_q <= 1'b0;
      phase_q <= '0;
      phase_magnitude_q <= '0;
      phase_average_q <= '0;
      phase_noise_q <= NOISE_START;
      phase_hit_q <= 1'b0;
    end else begin
      phase_valid_q <= phase_error_i.valid;
      if (phase_error_i.valid) begin
        phase_q <= phase_in;
        phase_magnitude_q <= phase_in[PHASE_ERROR_W-1] ? PHASE_ERROR_W'(-phase_in) :
            PHASE_ERROR_W'(phase_in);
      end
      if (defect_i || !locked_i) begin
        phase_average_q <= '0;
        phase_noise_q   <= NOISE_START;
      end else if (phase_valid_q) begin
        phase_average_q <= phase_average_q + PHASE_W'(phase_q) - (phase_average_q >>> PHASE_SHIFT);
        if (!unreliable_i) begin
          phase_noise_q <= phase_noise_q + NOISE_W'(phase_magnitude_q) -
              (phase_noise_q >> NOISE_SHIFT);
        end
      end
      phase_hit_q <= (reacq_level_i != '0) && (phase_noise_q < NOISE_QUIET) &&
          (phase_average_q >= PHASE_W'(PHASE_LIMIT << PHASE_SHIFT) ||
           phase_average_q <= -PHASE_W'(PHASE_LIMIT << PHASE_SHIFT));
    end
  end

  assign error_high_o = reacq_hit_q || large_hit_q || near_hit_q || dense_hit_q || phase_hit_q;

  `NRC_ASSERT_KNOWN(a_fade_known, fade_o, clk_i, rst_ni)
  `NRC_ASSERT(a_fade_needs_base, fade_q |-> base_valid_q, clk_i, rst_ni)
  `NRC_ASSERT(a_base_still_in_fade, fade_q && !flush_i |=> $stable(base_q), clk_i, rst_ni)
  `NRC_ASSERT(a_fade_clear, flush_i |=> !fade_q && !base_valid_q, clk_i, rst_ni)
  `NRC_ASSERT(a_average_restart, !locked_i && !unreliable_i && !fade_q |=> average_q == '0, clk_i,
              rst_ni)
  `NRC_ASSERT(a_average_held, (unreliable_i || fade_q && !locked_i) && !flush_i |=> $stable
                              (average_q), clk_i, rst_ni)
  `NRC_ASSERT(a_base_from_code,
              !base_valid_q && !flush_i && locked_i && !unreliable_i |=> base_q == {$past
              (gain_code_i, 2), BASE_SHIFT'(0)}, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_error_high_known, error_high_o, clk_i, rst_ni)
  `NRC_ASSERT(a_reacq_average_restart, defect_i || !locked_i |=> reacq_average_q == '0, clk_i,
              rst_ni)
  `NRC_ASSERT(a_reacq_average_range, reacq_average_q <= (REACQ_W'(MAG_MAX) << REACQ_SHIFT), clk_i,
              rst_ni)
  `NRC_ASSERT(
      a_error_high_off,
      reacq_level_i == '0 |=> !reacq_hit_q && !large_hit_q && !near_hit_q && !dense_hit_q && !phase_hit_q,
      clk_i, rst_ni)
  `NRC_ASSERT(a_phase_average_restart,
              defect_i || !locked_i |=> phase_average_q == '0 && phase_noise_q == NOISE_START,
              clk_i, rst_ni)
  `NRC_ASSERT(a_phase_noise_in_span, !flush_i && !defect_i && locked_i && unreliable_i |=> $stable
                                     (phase_noise_q), clk_i, rst_ni)
  `NRC_ASSERT(a_phase_average_still, !flush_i && !defect_i && locked_i && !phase_valid_q |=> $stable
                                     (phase_average_q) && $stable(phase_noise_q), clk_i, rst_ni)
  `NRC_ASSERT(a_phase_noise_range, phase_noise_q <= NOISE_W'(2048 << NOISE_SHIFT), clk_i, rst_ni)
  `NRC_ASSERT(a_large_count, large_count_q == LARGE_COUNT_W'($countones(large_history_q)), clk_i,
              rst_ni)
  `NRC_ASSERT(a_dense_count, dense_count_q == DENSE_COUNT_W'($countones(dense_history_q)), clk_i,
              rst_ni)

endmodule
