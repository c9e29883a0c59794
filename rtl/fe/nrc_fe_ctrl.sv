`include "nrc_assert.svh"

module nrc_fe_ctrl
  import nrc_pkg::*;
  import nrc_fe_db_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  fe_cfg_t                     cfg_i,
    input  fe_beam_cfg_t                beam_cfg_i,
    input  osr_mode_e                   mode_i,
    input  adc_pair_t                   adc_i,
    output logic         [  GAIN_W-1:0] gain_code_o,
    output logic         [OFFSET_W-1:0] offset_code_o,
    output logic                        defect_o,
    output fe_status_t                  status_o
);

  localparam int unsigned CYC_W = 20;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned STEP_W = 18;
  localparam int unsigned ERR_W = 10;
  localparam int unsigned MAG_W = 9;
  localparam int unsigned PAIR_W = 9;
  localparam int unsigned BIT_W = 12;
  localparam int unsigned AMP_W = 11;
  localparam int unsigned SHORT_FRAC = 4;
  localparam int unsigned SHORT_W = AMP_W + SHORT_FRAC;
  localparam int unsigned LOG_W = 10;
  localparam int unsigned OCTAVE_DB = 59;
  localparam int unsigned LEVEL_OFFSET = 53;
  localparam int unsigned LEVEL_FRAC = 12;
  localparam int unsigned AVG_W = LEVEL_W + LEVEL_FRAC;
  localparam int unsigned AVG_SHIFT = 9;
  localparam int unsigned DRIFT_W = 20;
  localparam int unsigned CENTRE_FRAC = 8;
  localparam int unsigned CENTRE_AVG_W = ERR_W + CENTRE_FRAC;
  localparam int unsigned CENTRE_SHIFT = 8;
  localparam int unsigned DROP_RUN_W = 3;
  localparam logic [DROP_RUN_W-1:0] DROP_RUN_4X = 3'd3;
  localparam logic [DROP_RUN_W-1:0] DROP_RUN_8X = 3'd7;
  localparam int unsigned SETTLE_W = 3;
  localparam logic [SETTLE_W-1:0] ARM_WAIT = 3'd4;
  localparam int unsigned CATCH_SHIFT = 7;
  localparam int unsigned CATCH_W = 8;
  localparam int unsigned CATCH_SUM_W = LEVEL_W + CATCH_W;
  localparam int CATCH_DEPTH = 20;
  localparam int CATCH_MARGIN = 12;

  typedef enum logic {
    DRIFT_IDLE  = 1'b0,
    DRIFT_ARMED = 1'b1
  } drift_state_e;

  logic [CYC_W-1:0] cyc_q;
  logic warm_q;
  logic signal_q;
  logic signed [ADC_W-1:0] hi_q;
  logic signed [ADC_W-1:0] lo_q;

  logic signed [ERR_W-1:0] centre;
  logic [7:0] envelope;

  logic [DB_W-1:0] env_db_q;
  logic [DB_W-1:0] target_db_q;
  logic signed [ERR_W-1:0] gain_err_q;
  logic [MAG_W-1:0] gain_mag_q;
  logic signed [STEP_W-1:0] gain_step_q;
  logic [MAG_W-1:0] centre_mag_q;
  logic signed [STEP_W-1:0] offset_step_q;
  logic [GAIN_W-1:0] gain_lag1_q;
  logic [GAIN_W-1:0] gain_lag2_q;
  logic [GAIN_W-1:0] gain_ref_q;
  logic signed [AVG_W:0] track_diff_q;
  logic signed [AVG_W-1:0] track_avg_q;
  logic [7:0] track_count_q;
  logic track_mute_q;
  logic drop_held_q;
  logic catch_q;
  logic [CATCH_W-1:0] catch_count_q;
  logic signed [CATCH_SUM_W-1:0] catch_sum_q;
  logic catch_check_q;
  logic catch_low_q;
  logic signed [LEVEL_W-1:0] catch_target_q;

  logic signed [PAIR_W-1:0] pair_q;
  logic signed [PAIR_W-1:0] pair1_q;
  logic signed [PAIR_W-1:0] pair2_q;
  logic signed [PAIR_W-1:0] pair3_q;
  logic signed [BIT_W-1:0] bit_q;
  logic [AMP_W-1:0] amp_q;
  logic [SHORT_W-1:0] short_q;
  logic signed [CENTRE_AVG_W:0] centre_diff_q;
  logic signed [CENTRE_AVG_W-1:0] centre_avg_q;
  logic [AMP_W-1:0] amp_avg_q;
  logic [SHORT_W-1:0] short_avg_q;
  logic pick_q;
  logic [LOG_W-1:0] short_log_q;
  logic signed [LEVEL_W-1:0] short_level_q;
  logic signed [LEVEL_W-1:0] drop_rel_q;

  logic [9:0] drop_clear_q;
  logic [9:0] track_clear_q;
  logic [7:0] centre_clear_q;
  logic [7:0] drift_clear_q;
  logic [7:0] hold_limit_q;

  logic [DROP_RUN_W-1:0] drop_run_q;
  logic dropout_q;
  logic quiet_q;
  logic track_q;
  logic centre_q;
  logic drift_q;
  logic defect_q;
  logic start_q;
  logic disable_q;
  drift_state_e arm_q;
  logic [7:0] hold_count_q;
  logic [SETTLE_W-1:0] settle_q;
  logic [1:0] blank_q;

  logic mode_shift;
  logic [3:0] decay_shift;
  logic [CYC_W-1:0] tick_mask;
  logic [CYC_W-1:0] snap_mask;
  logic signed [BIT_W-1:0] bit_sum;
  logic signed [BIT_W:0] bit_dev;
  logic [BIT_W:0] bit_mag;
  logic signed [SHORT_W:0] short_diff;
  logic signed [BIT_W:0] avg_dev;
  logic [BIT_W:0] avg_mag;
  logic signed [SHORT_W:0] short_avg_diff;
  logic [3:0] short_shift;
  logic [AMP_W-1:0] short_int;
  logic [LOG_W-1:0] short_log;
  logic tick;
  logic snap_tick;
  logic [CYC_W-1:0] level_mask;
  logic level_tick;
  logic locked;
  logic warm_next;
  logic restart;
  logic [3:0] gain_shift;
  logic [3:0] offset_shift;
  logic gain_lock;
  logic offset_lock;
  logic [7:0] gain_dev;
  logic [7:0] offset_dev;
  logic signed [LEVEL_W-1:0] track_set_level;
  logic signed [LEVEL_W-1:0] quiet_set_level;
  logic signed [LEVEL_W-1:0] quiet_clear_level;
  logic drop_deep;
  logic [DROP_RUN_W-1:0] drop_run_d;
  logic drop_confirmed;
  logic dropout_d;
  logic quiet_d;
  logic track_d;
  logic centre_d;
  logic drift_d;
  logic defect_d;
  logic steered;
  logic amplitude;
  logic count_d;
  logic disable_d;
  logic arm_d;
  logic steered_run;
  logic [3:0] mask;
  logic signed [LEVEL_W-1:0] track_level;
  logic track_alone;
  logic track_count_d;
  logic mute_d;
  logic track_back;
  logic signed [DRIFT_W-1:0] gain_drift_level;
  logic held;
  logic [CATCH_W-1:0] catch_last;
  logic signed [LEVEL_W-1:0] catch_mean;
  logic signed [LEVEL_W:0] catch_floor;
  logic catch_low_d;

  // period events
  assign mode_shift = (mode_i == MODE_8X);
  assign tick_mask = ~({CYC_W{1'b1}} << (5'(cfg_i.loop_decim) + 5'd2 + 5'(mode_shift)));
  assign snap_mask = ~({CYC_W{1'b1}} << (5'(cfg_i.snap_shift) + 5'd4 + 5'(mode_shift)));
  // the loops wait for warm_q because trackers starting from 0 read as silence and would drive
  // the gain code to full scale within two updates
  assign tick = warm_q && ((cyc_q & tick_mask) == tick_mask);
  assign snap_tick = (cyc_q & snap_mask) == snap_mask;
  assign level_mask = ~({CYC_W{1'b1}} << (5'(AVG_SHIFT) + 5'(mode_shift)));
  assign level_tick = (cyc_q & level_mask) == level_mask;
  assign warm_next = mode_shift ? (cyc_q[CYC_W-1:7] != '0) : (cyc_q[CYC_W-1:6] != '0);

  // no-signal levels
  assign quiet_set_level = $signed({3'b000, cfg_i.quiet_set, 1'b0});
  assign quiet_clear_level = $signed({3'b000, cfg_i.quiet_clear, 1'b0});

  // a beam that had no signal since reset or flush warms up again when its signal arrives, so the
  // smoothed level starts from the settled short level rather than from silence
  assign restart = warm_q && !signal_q && quiet_q && (short_level_q >= quiet_clear_level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc_q  <= '0;
      warm_q <= 1'b0;
    end else if (flush_i || restart) begin
      cyc_q  <= '0;
      warm_q <= 1'b0;
    end else begin
      cyc_q  <= cyc_q + CYC_W'(1);
      warm_q <= warm_q || warm_next;
    end
  end

  // pair extremes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q <= '0;
      lo_q <= '0;
    end else if (flush_i) begin
      hi_q <= '0;
      lo_q <= '0;
    end else begin
      hi_q <= ($signed(adc_i[0]) > $signed(adc_i[1])) ? adc_i[0] : adc_i[1];
      lo_q <= ($signed(adc_i[0]) > $signed(adc_i[1])) ? adc_i[1] : adc_i[0];
    end
  end

  // envelope and centre
  assign decay_shift = (cfg_i.decay_shift < 4'd3) ? 4'd3 : cfg_i.decay_shift;

  nrc_fe_env u_env (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .hi_i          (hi_q),
      .lo_i          (lo_q),
      .attack_shift_i(cfg_i.attack_shift),
      .decay_shift_i (decay_shift),
      .decay_double_i(mode_shift),
      .envelope_o    (envelope),
      .centre_o      (centre)
  );


  // loop errors and steps
  assign gain_shift   = gain_lock ? cfg_i.gain_trk_shift : cfg_i.gain_acq_shift;
  assign offset_shift = offset_lock ? cfg_i.offset_trk_shift : cfg_i.offset_acq_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_db_q <= '0;
      target_db_q <= '0;
      gain_err_q <= '0;
      gain_mag_q <= '0;
      gain_step_q <= '0;
      centre_mag_q <= '0;
      offset_step_q <= '0;
    end else if (flush_i) begin
      env_db_q <= '0;
      gain_err_q <= '0;
      gain_mag_q <= '0;
      gain_step_q <= '0;
      centre_mag_q <= '0;
      offset_step_q <= '0;
    end else begin
      env_db_q <= DB_TABLE[envelope];
      target_db_q <= DB_TABLE[cfg_i.agc_target];
      gain_err_q <= $signed({1'b0, target_db_q}) - $signed({1'b0, env_db_q});
      gain_mag_q <= gain_err_q[ERR_W-1] ? MAG_W'(-gain_err_q) : MAG_W'(gain_err_q);
      gain_step_q <= $signed({gain_err_q, 8'h00}) >>> gain_shift;
      centre_mag_q <= centre[ERR_W-1] ? MAG_W'(-centre) : MAG_W'(centre);
      offset_step_q <= $signed({centre, 8'h00}) >>> offset_shift;
    end
  end

  // the ADC sees a new gain code only after the AFE and tracker delays, so levels are referred to
  // the lowest code of the last two loop periods to avoid a false defect while the gain climbs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_lag1_q <= GAIN_CODE_RESET;
      gain_lag2_q <= GAIN_CODE_RESET;
      gain_ref_q  <= GAIN_CODE_RESET;
    end else if (flush_i) begin
      gain_lag1_q <= beam_cfg_i.gain_init;
      gain_lag2_q <= beam_cfg_i.gain_init;
      gain_ref_q  <= beam_cfg_i.gain_init;
    end else begin
      if (tick) begin
        gain_lag1_q <= gain_code_o;
        gain_lag2_q <= gain_lag1_q;
      end
      if ((gain_code_o <= gain_lag1_q) && (gain_code_o <= gain_lag2_q)) begin
        gain_ref_q <= gain_code_o;
      end else if (gain_lag1_q <= gain_lag2_q) begin
        gain_ref_q <= gain_lag1_q;
      end else begin
        gain_ref_q <= gain_lag2_q;
      end
    end
  end

  // smoothed level
  // the average is frozen while the dropout flag holds the loops, so a dropout does not drag it
  // down and the dropout keeps its reference until the signal returns.
  assign track_level = LEVEL_W'(track_avg_q >>> LEVEL_FRAC);
  assign held = dropout_q && mask[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_diff_q <= '0;
      track_avg_q  <= '0;
    end else if (flush_i) begin
      track_diff_q <= '0;
      track_avg_q  <= '0;
    end else begin
      track_diff_q <= (AVG_W + 1)'($signed(
          {short_level_q, LEVEL_FRAC'(0)}
      )) - (AVG_W + 1)'(track_avg_q);
      if (!warm_q) begin
        track_avg_q <= {short_level_q, LEVEL_FRAC'(0)};
      end else if (held) begin
        track_avg_q <= track_avg_q;
      end else if (catch_low_q) begin
        track_avg_q <= {catch_target_q, LEVEL_FRAC'(0)};
      end else begin
        track_avg_q <= track_avg_q + AVG_W'(track_diff_q >>> (AVG_SHIFT + 32'(mode_shift)));
      end
    end
  end

  // catch-up after a dropout hold
  // a genuine fall of the level can set the dropout flag, and the frozen average then lags the
  // new level for hundreds of bits, so the short level can cross the threshold again. The mean
  // short level of the 64 bits after the hold replaces the average when it stays more than
  // CATCH_DEPTH below it, and each replacement opens another window because the gain loop is
  // still climbing back and the first mean reads high. CATCH_MARGIN keeps a low estimate clear
  // of the off-track level.
  assign catch_last = mode_shift ? CATCH_W'(255) : CATCH_W'(127);
  assign catch_mean = LEVEL_W'(catch_sum_q >>> (CATCH_SHIFT + 32'(mode_shift)));
  assign catch_floor = (LEVEL_W + 1)'(catch_mean) + (LEVEL_W + 1)'(CATCH_DEPTH);
  assign catch_low_d = warm_q && !held && catch_check_q &&
      (catch_floor < (LEVEL_W + 1)'(track_level));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_held_q <= 1'b0;
      catch_q <= 1'b0;
      catch_count_q <= '0;
      catch_sum_q <= '0;
      catch_check_q <= 1'b0;
      catch_low_q <= 1'b0;
      catch_target_q <= '0;
    end else if (flush_i) begin
      drop_held_q <= 1'b0;
      catch_q <= 1'b0;
      catch_count_q <= '0;
      catch_sum_q <= '0;
      catch_check_q <= 1'b0;
      catch_low_q <= 1'b0;
      catch_target_q <= '0;
    end else begin
      drop_held_q <= held;
      catch_check_q <= warm_q && !held && catch_q && (catch_count_q == catch_last);
      catch_low_q <= catch_low_d;
      catch_target_q <= catch_mean + LEVEL_W'(CATCH_MARGIN);
      if (!warm_q || held) begin
        catch_q <= 1'b0;
        catch_count_q <= '0;
        catch_sum_q <= '0;
      end else if (drop_held_q || catch_low_q) begin
        catch_q <= 1'b1;
        catch_count_q <= '0;
        catch_sum_q <= '0;
      end else if (catch_q) begin
        catch_q <= catch_count_q != catch_last;
        catch_count_q <= catch_count_q + CATCH_W'(1);
        catch_sum_q <= catch_sum_q + CATCH_SUM_W'(short_level_q);
      end
    end
  end

  // amplitude measure
  assign bit_sum = mode_shift ?
      BIT_W'(pair_q) + BIT_W'(pair1_q) + BIT_W'(pair2_q) + BIT_W'(pair3_q) :
      (BIT_W'(pair_q) + BIT_W'(pair1_q)) <<< 1;
  assign bit_dev = (BIT_W + 1)'(bit_q) - (BIT_W + 1)'($signed({centre, 2'b00}));
  assign bit_mag = bit_dev[BIT_W] ? (BIT_W + 1)'(-bit_dev) : (BIT_W + 1)'(bit_dev);
  assign short_shift = 4'(cfg_i.dropout_win_shift) + 4'd2 + 4'(mode_shift);
  assign short_diff = $signed({1'b0, amp_q, SHORT_FRAC'(0)}) - $signed({1'b0, short_q});
  assign avg_dev = (BIT_W + 1)'(bit_q) - (BIT_W + 1)'(centre_avg_q >>> (CENTRE_FRAC - 2));
  assign avg_mag = avg_dev[BIT_W] ? (BIT_W + 1)'(-avg_dev) : (BIT_W + 1)'(avg_dev);
  assign short_avg_diff = $signed({1'b0, amp_avg_q, SHORT_FRAC'(0)}) - $signed({1'b0, short_avg_q});
  assign short_int = pick_q ? short_avg_q[SHORT_W-1:SHORT_FRAC] : short_q[SHORT_W-1:SHORT_FRAC];

  // octave shift ahead of the table
  always_comb begin
    if (short_int[10]) begin
      short_log = LOG_W'(DB_TABLE[short_int[10:3]]) + LOG_W'(3 * OCTAVE_DB);
    end else if (short_int[9]) begin
      short_log = LOG_W'(DB_TABLE[short_int[9:2]]) + LOG_W'(2 * OCTAVE_DB);
    end else if (short_int[8]) begin
      short_log = LOG_W'(DB_TABLE[short_int[8:1]]) + LOG_W'(OCTAVE_DB);
    end else begin
      short_log = LOG_W'(DB_TABLE[short_int[7:0]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
      pair1_q <= '0;
      pair2_q <= '0;
      pair3_q <= '0;
      bit_q <= '0;
      amp_q <= '0;
      short_q <= '0;
      amp_avg_q <= '0;
      short_avg_q <= '0;
      pick_q <= 1'b0;
      short_log_q <= '0;
      short_level_q <= '0;
      drop_rel_q <= '0;
    end else if (flush_i) begin
      pair_q <= '0;
      pair1_q <= '0;
      pair2_q <= '0;
      pair3_q <= '0;
      bit_q <= '0;
      amp_q <= '0;
      short_q <= '0;
      amp_avg_q <= '0;
      short_avg_q <= '0;
      pick_q <= 1'b0;
      short_log_q <= '0;
      short_level_q <= '0;
      drop_rel_q <= '0;
    end else begin
      pair_q <= PAIR_W'(hi_q) + PAIR_W'(lo_q);
      pair1_q <= pair_q;
      pair2_q <= pair1_q;
      pair3_q <= pair2_q;
      bit_q <= bit_sum;
      amp_q <= (bit_mag > (BIT_W + 1)'(2047)) ? AMP_W'(2047) : AMP_W'(bit_mag);
      short_q <= short_q + SHORT_W'(short_diff >>> short_shift);
      amp_avg_q <= (avg_mag > (BIT_W + 1)'(2047)) ? AMP_W'(2047) : AMP_W'(avg_mag);
      short_avg_q <= short_avg_q + SHORT_W'(short_avg_diff >>> short_shift);
      pick_q <= short_avg_q < short_q;
      short_log_q <= short_log;
      short_level_q <= $signed(
          {2'b00, short_log_q}
      ) + LEVEL_W'(LEVEL_OFFSET) - $signed(
          {4'h0, gain_ref_q}
      );
      drop_rel_q <= short_level_q - track_level;
    end
  end

  // slow centre
  // the dropout measure also takes the deviation from a slow average of the centre, because
  // the trackers' own centre can sit far off after a long run just as a dropout starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centre_diff_q <= '0;
      centre_avg_q  <= '0;
    end else if (flush_i) begin
      centre_diff_q <= '0;
      centre_avg_q  <= '0;
    end else begin
      centre_diff_q <= (CENTRE_AVG_W + 1)'($signed(
          {centre, CENTRE_FRAC'(0)}
      )) - (CENTRE_AVG_W + 1)'(centre_avg_q);
      if (!warm_q) begin
        centre_avg_q <= {centre, CENTRE_FRAC'(0)};
      end else begin
        centre_avg_q <= centre_avg_q + CENTRE_AVG_W'(
            centre_diff_q >>> (CENTRE_SHIFT + 32'(mode_shift)));
      end
    end
  end

  // clear levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_clear_q   <= '0;
      track_clear_q  <= '0;
      centre_clear_q <= '0;
      drift_clear_q  <= '0;
      hold_limit_q   <= '0;
    end else begin
      drop_clear_q <= (cfg_i.dropout_thr > 8'(cfg_i.dropout_hyst)) ?
          {1'b0, cfg_i.dropout_thr - 8'(cfg_i.dropout_hyst), 1'b0} : '0;
      track_clear_q <= {(9'(cfg_i.offtrack_thr) + 9'(cfg_i.offtrack_hyst)), 1'b0};
      centre_clear_q <= (cfg_i.centre_win > 8'(cfg_i.offtrack_hyst)) ?
          cfg_i.centre_win - 8'(cfg_i.offtrack_hyst) : '0;
      drift_clear_q <= (cfg_i.drift_win > 8'(cfg_i.offtrack_hyst)) ?
          cfg_i.drift_win - 8'(cfg_i.offtrack_hyst) : '0;
      hold_limit_q <= (cfg_i.drift_hold_limit == '0) ? '0 : cfg_i.drift_hold_limit - 8'd1;
    end
  end

  // defect flags
  assign mask = cfg_i.defect_mask;
  assign track_set_level = $signed({3'b000, cfg_i.offtrack_thr, 1'b0});
  assign steered = (centre_q && mask[2]) || (drift_q && mask[3]);
  assign amplitude = (dropout_q && mask[0]) || (track_q && mask[1]);
  assign count_d = (arm_q == DRIFT_ARMED) && defect_q && steered && !amplitude && (start_q || tick);
  assign track_alone = track_q && mask[1] && !(dropout_q && mask[0]);
  assign track_count_d = defect_q && track_alone && (start_q || tick);
  assign mute_d = track_count_d && (track_count_q >= hold_limit_q);
  assign track_back = track_level >= $signed({2'b00, track_clear_q});
  assign disable_d = (count_d && (hold_count_q >= hold_limit_q)) || mute_d;
  assign locked = gain_lock && offset_lock;
  assign arm_d = (arm_q == DRIFT_IDLE) && locked && (settle_q == ARM_WAIT) && !defect_q && !flush_i;
  assign steered_run = warm_q && (arm_q == DRIFT_ARMED) && !disable_d && (blank_q == '0);

  // a fall must stay below the depth for two channel bits before it sets the flag, so a short
  // dip of the data pattern on a weak track is not taken for a dropout
  assign drop_deep = drop_rel_q < -$signed({3'b000, cfg_i.dropout_thr, 1'b0});
  assign drop_confirmed = drop_run_q >= (mode_shift ? DROP_RUN_8X : DROP_RUN_4X);

  always_comb begin
    drop_run_d = '0;
    if (warm_q && !restart && drop_deep) begin
      drop_run_d = (drop_run_q == '1) ? drop_run_q : drop_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_run_q <= '0;
    end else if (flush_i) begin
      drop_run_q <= '0;
    end else begin
      drop_run_q <= drop_run_d;
    end
  end

  always_comb begin
    dropout_d = 1'b0;
    quiet_d   = 1'b0;
    track_d   = 1'b0;
    centre_d  = 1'b0;
    drift_d   = 1'b0;
    if (warm_q && !restart) begin
      quiet_d = quiet_q ? (short_level_q < quiet_clear_level) : (short_level_q < quiet_set_level);
      dropout_d = quiet_d || (dropout_q ? (drop_rel_q < -$signed({2'b00, drop_clear_q})) :
                              (drop_deep && drop_confirmed));
      if (!track_mute_q && !mute_d) begin
        track_d = track_q ? !track_back : (track_level < track_set_level);
      end
    end
    if (steered_run && !restart) begin
      centre_d = centre_q ? (centre_mag_q > MAG_W'(centre_clear_q))
          : (centre_mag_q > MAG_W'(cfg_i.centre_win));
      drift_d = drift_q ? (gain_dev > drift_clear_q || offset_dev > drift_clear_q)
          : (gain_dev > cfg_i.drift_win || offset_dev > cfg_i.drift_win);
    end
  end

  assign defect_d = (dropout_d && mask[0]) || (track_d && mask[1]) || (centre_d && mask[2])
      || (drift_d && mask[3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropout_q <= 1'b0;
      quiet_q   <= 1'b0;
      signal_q  <= 1'b0;
      track_q   <= 1'b0;
      centre_q  <= 1'b0;
      drift_q   <= 1'b0;
      defect_q  <= 1'b0;
      start_q   <= 1'b0;
      disable_q <= 1'b0;
    end else if (flush_i) begin
      dropout_q <= 1'b0;
      quiet_q   <= 1'b0;
      signal_q  <= 1'b0;
      track_q   <= 1'b0;
      centre_q  <= 1'b0;
      drift_q   <= 1'b0;
      defect_q  <= 1'b0;
      start_q   <= 1'b0;
      disable_q <= 1'b0;
    end else begin
      dropout_q <= dropout_d;
      quiet_q   <= quiet_d;
      signal_q  <= signal_q || (warm_q && !restart && !quiet_d);
      track_q   <= track_d;
      centre_q  <= centre_d;
      drift_q   <= drift_d;
      defect_q  <= defect_d;
      start_q   <= defect_d && !defect_q;
      disable_q <= disable_d;
    end
  end

  // the trackers need a few runs to find the centre again after a defect, so the steered tests
  // stay blanked until the second snapshot tick after it to avoid a false centre flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= '0;
    end else if (flush_i) begin
      blank_q <= '0;
    end else if (defect_q && !defect_d) begin
      blank_q <= 2'd2;
    end else if (snap_tick && (blank_q != '0)) begin
      blank_q <= blank_q - 2'd1;
    end
  end

  // drift test arming and hold budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= DRIFT_IDLE;
      hold_count_q <= '0;
    end else if (flush_i || disable_d) begin
      arm_q <= DRIFT_IDLE;
      hold_count_q <= '0;
    end else if (arm_d) begin
      arm_q <= DRIFT_ARMED;
      hold_count_q <= '0;
    end else if ((arm_q == DRIFT_ARMED) && !(gain_lock && offset_lock)) begin
      arm_q <= DRIFT_IDLE;
      hold_count_q <= '0;
    end else if (count_d) begin
      hold_count_q <= hold_count_q + 8'd1;
    end
  end

  // the smoothed level still follows a genuine level change when the loops lock again, so the
  // steered tests are armed only after ARM_WAIT level periods of lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (flush_i || disable_d || !locked) begin
      settle_q <= '0;
    end else if (level_tick && (settle_q != ARM_WAIT)) begin
      settle_q <= settle_q + SETTLE_W'(1);
    end
  end

  // off-track hold budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_count_q <= '0;
      track_mute_q  <= 1'b0;
    end else if (flush_i) begin
      track_count_q <= '0;
      track_mute_q  <= 1'b0;
    end else if (mute_d) begin
      track_count_q <= '0;
      track_mute_q  <= 1'b1;
    end else if (track_back) begin
      track_count_q <= '0;
      track_mute_q  <= 1'b0;
    end else if (track_count_d) begin
      track_count_q <= track_count_q + 8'd1;
    end
  end

  // gain and offset loops
  // a genuine change of the input level moves the gain code and the smoothed level by the same
  // steps in opposite directions, so the gain drift is judged on their sum.
  assign gain_drift_level = DRIFT_W'(track_avg_q >>> (LEVEL_FRAC - 8));

  nrc_fe_loop #(
      .SIGNED_CODE(1'b0),
      .SUBTRACT   (1'b0),
      .RESET_CODE (GAIN_CODE_RESET)
  ) u_gain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .enable_i   (cfg_i.gain_en),
      .init_i     (beam_cfg_i.gain_init),
      .step_i     (gain_step_q),
      .in_window_i(gain_mag_q <= MAG_W'(cfg_i.lock_window)),
      .tick_i     (tick),
      .snap_tick_i(snap_tick),
      .defect_d_i (defect_d),
      .defect_q_i (defect_q),
      .armed_i    (arm_q == DRIFT_ARMED),
      .disable_i  (disable_d),
      .avg_shift_i(cfg_i.slow_avg_shift),
      .level_i    (gain_drift_level),
      .code_o     (gain_code_o),
      .lock_o     (gain_lock),
      .dev_o      (gain_dev)
  );

  nrc_fe_loop #(
      .SIGNED_CODE(1'b1),
      .SUBTRACT   (1'b1),
      .RESET_CODE (OFFSET_CODE_RESET)
  ) u_offset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .enable_i   (cfg_i.offset_en),
      .init_i     (beam_cfg_i.offset_init),
      .step_i     (offset_step_q),
      .in_window_i(centre_mag_q <= MAG_W'(cfg_i.lock_window)),
      .tick_i     (tick),
      .snap_tick_i(snap_tick),
      .defect_d_i (defect_d),
      .defect_q_i (defect_q),
      .armed_i    (arm_q == DRIFT_ARMED),
      .disable_i  (disable_d),
      .avg_shift_i(cfg_i.slow_avg_shift),
      .level_i    ('0),
      .code_o     (offset_code_o),
      .lock_o     (offset_lock),
      .dev_o      (offset_dev)
  );

  assign defect_o = defect_q;

  always_comb begin
    status_o = '0;
    status_o.gain_code = gain_code_o;
    status_o.offset_code = offset_code_o;
    status_o.gain_lock = gain_lock;
    status_o.offset_lock = offset_lock;
    status_o.dropout = dropout_q;
    status_o.offtrack = track_q || centre_q || drift_q;
    status_o.defect = defect_q;
    status_o.defect_start = start_q;
    status_o.drift_disable = disable_q;
  end

  `NRC_ASSERT(short_in_range, short_q <= {AMP_W'(2047), SHORT_FRAC'(0)}, clk_i, rst_ni)
  `NRC_ASSERT(start_with_defect, !start_q || (defect_q && !$past(defect_q)), clk_i, rst_ni)
  `NRC_ASSERT(steered_only_when_armed, !(centre_q || drift_q) || $past(arm_q == DRIFT_ARMED),
              clk_i, rst_ni)
  `NRC_ASSERT(count_only_when_armed, (hold_count_q == '0) || (arm_q == DRIFT_ARMED), clk_i, rst_ni)
  `NRC_ASSERT(count_only_in_hold, !count_d || defect_q, clk_i, rst_ni)
  `NRC_ASSERT(disable_clears_locks, !disable_q || (!gain_lock && !offset_lock), clk_i, rst_ni)
  `NRC_ASSERT(no_track_when_muted, !(track_mute_q && track_q), clk_i, rst_ni)
  `NRC_ASSERT(no_flag_when_cold, warm_q || !defect_q, clk_i, rst_ni)
  `NRC_ASSERT(gain_frozen_in_hold, !($past(defect_q) && $past(cfg_i.gain_en) && !$past(flush_i)
              ) || $stable(gain_code_o), clk_i, rst_ni)
  `NRC_ASSERT(offset_frozen_in_hold, !($past(defect_q) && $past(cfg_i.offset_en) && !$past(flush_i)
              ) || $stable(offset_code_o), clk_i, rst_ni)
  `NRC_ASSERT(armed_after_wait, !(arm_q == DRIFT_ARMED && $past(arm_q == DRIFT_IDLE)) || $past
              (settle_q == ARM_WAIT), clk_i, rst_ni)
  `NRC_ASSERT(level_frozen_in_dropout, !($past(held) && $past(warm_q) && !$past(flush_i)
              ) || $stable(track_avg_q), clk_i, rst_ni)
  `NRC_ASSERT(catch_only_lowers, !catch_low_q || (catch_target_q < $past(track_level)), clk_i,
              rst_ni)
  `NRC_ASSERT(catch_after_window, !catch_low_q || $past(catch_check_q), clk_i, rst_ni)
  `NRC_ASSERT(dropout_after_confirm, !dropout_d || dropout_q || quiet_d || drop_confirmed, clk_i,
              rst_ni)
  `NRC_ASSERT(no_window_after_hold, !$past(held) || !catch_q, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(defect_known, defect_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(codes_known, {gain_code_o, offset_code_o}, clk_i, rst_ni)
  `NRC_COVER(drift_disable_seen, disable_q, clk_i, rst_ni)
  `NRC_COVER(defect_seen, start_q, clk_i, rst_ni)
  `NRC_COVER(track_mute_seen, mute_d, clk_i, rst_ni)
  `NRC_COVER(restart_seen, restart, clk_i, rst_ni)
  `NRC_COVER(catch_up_seen, catch_low_q && !held, clk_i, rst_ni)

endmodule
