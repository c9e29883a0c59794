`include "nrc_assert.svh"

module nrc_beam
  import nrc_pkg::*;
#(
    parameter bit XTC_EN = 1'b0,
    parameter bit HF_EN  = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // adc and analog front-end codes
    input  adc_pair_t                adc_i,
    output logic      [  GAIN_W-1:0] gain_code_o,
    output logic      [OFFSET_W-1:0] offset_code_o,
    output logic      [CUTOFF_W-1:0] cutoff_code_o,
    output logic                     defect_o,

    // output stream
    output logic               m_axis_tvalid_o,
    input  logic               m_axis_tready_i,
    output logic [TDATA_W-1:0] m_axis_tdata_o,
    output logic [TUSER_W-1:0] m_axis_tuser_o,
    output logic               m_axis_tlast_o,

    // settings
    input osr_mode_e       mode_i,
    input fe_cfg_t         fe_cfg_i,
    input fe_beam_cfg_t    fe_beam_cfg_i,
    input peq_cfg_t        peq_cfg_i,
    input timing_cfg_t     timing_cfg_i,
    input lms_cfg_t        lms_cfg_i,
    input target_cfg_t     target_cfg_i,
    input sova_cfg_t       sova_cfg_i,
    input frame_cfg_t      frame_cfg_i,
    input peq_coef_write_t peq_coef_write_i,
    input peq_swap_t       peq_swap_i,
    input xtc_cfg_t        xtc_cfg_i,
    input xtc_tap_write_t  xtc_tap_write_i,

    // head frequency of nrc_rdc4
    input  nrc_timing_pkg::hf_aid_t  hf_aid_i,
    output nrc_timing_pkg::hf_beam_t hf_beam_o,
    output hf_frame_t                hf_frame_o,

    // crosstalk canceller neighbours, 0 below and 1 above
    input  xtc_neighbour_t [XTC_NEIGHBOURS-1:0] xtc_neighbour_i,
    output xtc_neighbour_t                      xtc_neighbour_o,

    // status
    output fe_status_t                                        fe_status_o,
    output peq_status_t                                       peq_status_o,
    output timing_status_t                                    timing_status_o,
    output frame_status_t                                     frame_status_o,
    output outbuf_status_t                                    outbuf_status_o,
    output peq_coef_t      [      PEQ_TAPS-1:0]               peq_shadow_coef_o,
    output peq_coef_t      [      PEQ_TAPS-1:0]               peq_active_coef_o,
    output posteq_coef_t   [   POSTEQ_TAPS-1:0]               posteq_coef_o,
    output xtc_coef_t      [XTC_NEIGHBOURS-1:0][XTC_TAPS-1:0] xtc_coef_o,
    output xtc_status_t                                       xtc_status_o,

    // quality monitor taps
    output phase_error_t phase_error_o,
    output eq_sample_t   eq_sample_o,
    output beat_t        beat_o
);

  adc_pair_t adc_q;
  logic beam_flush_q;
  logic datapath_flush;

  logic fe_defect;
  peq_lanes_t lanes;
  logic peq_settle;
  logic peq_mode_flush;
  peq_coef_t peq_shadow_coef[PEQ_TAPS];
  peq_coef_t peq_active_coef[PEQ_TAPS];
  posteq_coef_t posteq_coef[POSTEQ_TAPS];
  hold_t hold;

  nrc_timing_pkg::nco_strobe_t nco_strobe;
  logic [NCO_W-1:0] nco_remainder;
  logic signed [FREQ_W-1:0] timing_freq;
  logic signed [NCO_W-1:0] timing_corr;
  strobe_t strobe;

  localparam int unsigned LATENCY = nrc_detect_pkg::DETECT_LATENCY + (XTC_EN ? XTC_LATENCY : 0);

  eq_sample_t equalized;
  eq_sample_t detect_sample;
  logic detect_tick;
  lms_error_t posteq_error;
  lms_error_t xtc_error;
  tentative_t tentative;
  nrc_detect_pkg::acs_step_t acs_step;
  nrc_detect_pkg::best_state_t best_state;
  soft_bit_t soft_bit;
  logic phase_lock_q;
  logic lock_lost;
  logic loops_locked;
  logic reacquire_set;
  logic reacquire_q;
  logic error_high;
  logic grid_moved;
  logic grid_mark;
  logic grid;
  logic grid_seen_q;
  lms_error_t lms_error;
  logic fade;
  logic lms_adapt_q;
  logic unreliable;
  logic sync_search_en;
  beat_t beat;

  // reset leaves
  // Each leaf is placed with the unit it resets, and that unit's layout times the net from its
  // reset port.
  logic local_rst_n;
  logic fe_rst_n;
  logic preeq_rst_n;
  logic nco_rst_n;
  logic interp_rst_n;
  logic timing_rst_n;
  logic posteq_rst_n;
  logic viterbi_rst_n;
  logic fade_rst_n;
  logic sova_rst_n;
  logic framer_rst_n;
  logic outbuf_rst_n;

  nrc_rst_stage u_local_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(local_rst_n)
  );

  nrc_rst_stage u_fe_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(fe_rst_n)
  );

  nrc_rst_stage u_preeq_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(preeq_rst_n)
  );

  nrc_rst_stage u_nco_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(nco_rst_n)
  );

  nrc_rst_stage u_interp_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(interp_rst_n)
  );

  nrc_rst_stage u_timing_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(timing_rst_n)
  );

  nrc_rst_stage u_posteq_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(posteq_rst_n)
  );

  nrc_rst_stage u_viterbi_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(viterbi_rst_n)
  );

  nrc_rst_stage u_fade_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(fade_rst_n)
  );

  nrc_rst_stage u_sova_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(sova_rst_n)
  );

  nrc_rst_stage u_framer_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(framer_rst_n)
  );

  nrc_rst_stage u_outbuf_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(outbuf_rst_n)
  );

  // adc input register
  always_ff @(posedge clk_i or negedge local_rst_n) begin
    if (!local_rst_n) begin
      adc_q <= '0;
      beam_flush_q <= 1'b1;
    end else begin
      adc_q <= adc_i;
      beam_flush_q <= !enable_i;
    end
  end

  // a mode change flushes everything behind the pre-equalizer
  assign datapath_flush = beam_flush_q || peq_mode_flush;

  assign hold = '{defect: fe_defect, settle: peq_settle};

  // front end
  nrc_fe_ctrl u_fe_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (fe_rst_n),
      .flush_i      (beam_flush_q),
      .cfg_i        (fe_cfg_i),
      .beam_cfg_i   (fe_beam_cfg_i),
      .mode_i       (peq_status_o.mode),
      .adc_i        (adc_q),
      .gain_code_o  (gain_code_o),
      .offset_code_o(offset_code_o),
      .defect_o     (fe_defect),
      .status_o     (fe_status_o)
  );

  assign defect_o = fe_defect;

  nrc_preeq u_preeq (
      .clk_i        (clk_i),
      .rst_ni       (preeq_rst_n),
      .flush_i      (beam_flush_q),
      .cfg_i        (peq_cfg_i),
      .mode_req_i   (mode_i),
      .coef_write_i (peq_coef_write_i),
      .swap_i       (peq_swap_i),
      .adc_i        (adc_q),
      .defect_i     (fe_defect),
      .lanes_o      (lanes),
      .cutoff_code_o(cutoff_code_o),
      .settle_o     (peq_settle),
      .mode_flush_o (peq_mode_flush),
      .shadow_coef_o(peq_shadow_coef),
      .active_coef_o(peq_active_coef),
      .status_o     (peq_status_o)
  );

  for (genvar tap = 0; tap < PEQ_TAPS; tap++) begin : g_peq_coef
    assign peq_shadow_coef_o[tap] = peq_shadow_coef[tap];
    assign peq_active_coef_o[tap] = peq_active_coef[tap];
  end

  // timing recovery
  nrc_nco u_nco (
      .clk_i      (clk_i),
      .rst_ni     (nco_rst_n),
      .flush_i    (datapath_flush),
      .lanes_i    (lanes),
      .freq_i     (timing_freq),
      .corr_i     (timing_corr),
      .strobe_o   (nco_strobe),
      .remainder_o(nco_remainder)
  );

  nrc_interp u_interp (
      .clk_i   (clk_i),
      .rst_ni  (interp_rst_n),
      .flush_i (datapath_flush),
      .lanes_i (lanes),
      .strobe_i(nco_strobe),
      .strobe_o(strobe)
  );

  nrc_timing #(
      .HF_EN(HF_EN)
  ) u_timing (
      .clk_i        (clk_i),
      .rst_ni       (timing_rst_n),
      .flush_i      (datapath_flush),
      .cfg_i        (timing_cfg_i),
      .hold_i       (hold),
      .lanes_i      (lanes),
      .remainder_i  (nco_remainder),
      .strobe_i     (nco_strobe),
      .hf_i         (hf_aid_i),
      .freq_o       (timing_freq),
      .corr_o       (timing_corr),
      .status_o     (timing_status_o),
      .phase_error_o(phase_error_o),
      .hf_o         (hf_beam_o)
  );

  // equalizer, canceller and detector
  // the lms learns only on a beam whose loops are all locked, outside a reacquisition span and a
  // fade, because it can settle on a wrong solution that its own decisions then support
  always_ff @(posedge clk_i or negedge local_rst_n) begin
    if (!local_rst_n) begin
      lms_adapt_q <= 1'b0;
    end else if (datapath_flush) begin
      lms_adapt_q <= 1'b0;
    end else begin
      lms_adapt_q <= loops_locked && !reacquire_q && !fade;
    end
  end

  nrc_posteq #(
      .EXTERNAL_ERROR(XTC_EN)
  ) u_posteq (
      .clk_i      (clk_i),
      .rst_ni     (posteq_rst_n),
      .flush_i    (datapath_flush),
      .cfg_i      (lms_cfg_i),
      .target_i   (target_cfg_i),
      .hold_i     (hold),
      .adapt_i    (lms_adapt_q),
      .strobe_i   (strobe),
      .tentative_i(tentative),
      .error_i    (xtc_error),
      .eq_o       (equalized),
      .error_o    (posteq_error),
      .coef_o     (posteq_coef)
  );

  if (XTC_EN) begin : g_xtc
    xtc_neighbour_t neighbour_q;
    xtc_neighbour_t neighbour[XTC_NEIGHBOURS];
    xtc_coef_t xtc_coef[XTC_NEIGHBOURS][XTC_TAPS];

    // the neighbours' cancellers see this beam through one register stage
    always_ff @(posedge clk_i or negedge local_rst_n) begin
      if (!local_rst_n) begin
        neighbour_q <= '0;
      end else begin
        neighbour_q <= '{
            lanes: lanes,
            run: !datapath_flush,
            phase_lock: timing_status_o.phase_lock,
            settle: peq_settle
        };
      end
    end

    for (genvar j = 0; j < XTC_NEIGHBOURS; j++) begin : g_neighbour
      assign neighbour[j] = xtc_neighbour_i[j];
      for (genvar m = 0; m < XTC_TAPS; m++) begin : g_tap
        assign xtc_coef_o[j][m] = xtc_coef[j][m];
      end
    end

    logic xtc_rst_n;

    nrc_rst_stage u_xtc_rst_stage (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(xtc_rst_n)
    );

    nrc_xtc u_xtc (
        .clk_i       (clk_i),
        .rst_ni      (xtc_rst_n),
        .flush_i     (datapath_flush),
        .cfg_i       (xtc_cfg_i),
        .tap_write_i (xtc_tap_write_i),
        .target_i    (target_cfg_i),
        .hold_i      (hold),
        .adapt_i     (lms_adapt_q),
        .mode_i      (lanes.mode),
        .nco_strobe_i(nco_strobe),
        .neighbour_i (neighbour),
        .eq_i        (equalized),
        .tentative_i (tentative),
        .eq_o        (detect_sample),
        .tick_o      (detect_tick),
        .error_o     (xtc_error),
        .coef_o      (xtc_coef),
        .status_o    (xtc_status_o)
    );

    assign lms_error = xtc_error;
    assign xtc_neighbour_o = neighbour_q;

    logic unused_posteq_error;
    assign unused_posteq_error = ^posteq_error;
  end else begin : g_no_xtc
    assign detect_sample = equalized;
    assign detect_tick = equalized.valid;
    assign lms_error = posteq_error;
    assign xtc_error = '0;
    assign xtc_coef_o = '0;
    assign xtc_status_o = '0;
    assign xtc_neighbour_o = '0;

    logic unused_xtc;
    assign unused_xtc = ^{xtc_cfg_i, xtc_tap_write_i, xtc_neighbour_i};
  end

  nrc_viterbi u_viterbi (
      .clk_i      (clk_i),
      .rst_ni     (viterbi_rst_n),
      .flush_i    (datapath_flush),
      .target_i   (target_cfg_i),
      .eq_i       (detect_sample),
      .tentative_o(tentative),
      .step_o     (acs_step),
      .best_o     (best_state)
  );

  // reacquisition span
  // a gain or offset lock loss alone opens no span, because the gain loop leaves lock whenever
  // it follows a fast level change while the bits stay good
  assign lock_lost = phase_lock_q && !timing_status_o.phase_lock && timing_cfg_i.timing_en;
  assign loops_locked = (fe_status_o.gain_lock || !fe_cfg_i.gain_en) &&
      (fe_status_o.offset_lock || !fe_cfg_i.offset_en) &&
      (timing_status_o.phase_lock || !timing_cfg_i.timing_en);
  assign reacquire_set = lock_lost || fe_status_o.drift_disable || error_high;

  // the bit stream can be a bit off after a lock loss, so a span ends only once the framer has
  // accepted a mark with the loops locked. a sync loss confirms nothing, because marks missed
  // while the loop was out of lock count towards it.
  // with reacq_confirm set a realignment or a slip only moves the grid, and the loop can still
  // be slipping, so the span waits for a mark found in its window with no slip
  assign grid_moved = timing_cfg_i.reacq_confirm && (frame_status_o.realign || frame_status_o.slip);
  assign grid_mark = frame_status_o.sync_found && !grid_moved;
  assign grid = grid_mark || (frame_status_o.state == SYNC_SEARCH) || !frame_cfg_i.enable;

  always_ff @(posedge clk_i or negedge local_rst_n) begin
    if (!local_rst_n) begin
      phase_lock_q <= 1'b0;
      grid_seen_q  <= 1'b0;
      reacquire_q  <= 1'b0;
    end else if (datapath_flush) begin
      phase_lock_q <= 1'b0;
      grid_seen_q  <= 1'b0;
      reacquire_q  <= 1'b0;
    end else begin
      phase_lock_q <= timing_status_o.phase_lock;
      if (reacquire_set) begin
        grid_seen_q <= 1'b0;
        reacquire_q <= 1'b1;
      end else if (loops_locked && grid_seen_q) begin
        reacquire_q <= 1'b0;
      end else if (loops_locked) begin
        grid_seen_q <= grid;
      end else begin
        grid_seen_q <= 1'b0;
      end
    end
  end

  // faded span, judged on the signal itself while every loop stays locked
  nrc_beam_fade u_fade (
      .clk_i        (clk_i),
      .rst_ni       (fade_rst_n),
      .flush_i      (datapath_flush),
      .cfg_i        (sova_cfg_i),
      .reacq_level_i(timing_cfg_i.reacq_level),
      .gain_code_i  (gain_code_o),
      .error_i      (lms_error),
      .phase_error_i(phase_error_o),
      .locked_i     (loops_locked),
      .defect_i     (fe_defect),
      .unreliable_i (fe_defect || reacquire_q || lock_lost || fe_status_o.drift_disable),
      .fade_o       (fade),
      .error_high_o (error_high)
  );

  assign unreliable = reacquire_q || fade;

  nrc_sova #(
      .LATENCY(LATENCY),
      .TICKED (XTC_EN)
  ) u_sova (
      .clk_i      (clk_i),
      .rst_ni     (sova_rst_n),
      .flush_i    (datapath_flush),
      .target_i   (target_cfg_i),
      .cfg_i      (sova_cfg_i),
      .eq_i       (detect_sample),
      .tick_i     (detect_tick),
      .reacquire_i(unreliable),
      .step_i     (acs_step),
      .best_i     (best_state),
      .bit_o      (soft_bit)
  );

  // sync search waits for phase lock, because bits slip while the loop pulls in
  assign sync_search_en = timing_status_o.phase_lock || !timing_cfg_i.timing_en;

  // framing and output
  nrc_framer u_framer (
      .clk_i      (clk_i),
      .rst_ni     (framer_rst_n),
      .flush_i    (datapath_flush),
      .search_en_i(sync_search_en),
      .cfg_i      (frame_cfg_i),
      .bit_i      (soft_bit),
      .beat_o     (beat),
      .status_o   (frame_status_o)
  );

  nrc_outbuf u_outbuf (
      .clk_i          (clk_i),
      .rst_ni         (outbuf_rst_n),
      .beat_i         (beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .status_o       (outbuf_status_o)
  );

  // framing events for the head frequency
  assign hf_frame_o = '{
          active: !datapath_flush,
          strobe: nco_strobe.valid,
          mark: frame_status_o.window_mark,
          lost:
          frame_status_o.miss_counted
          ||
          frame_status_o.slip
          ||
          frame_status_o.realign
          ||
          frame_status_o.sync_lost
      };

  for (genvar tap = 0; tap < POSTEQ_TAPS; tap++) begin : g_posteq_coef
    assign posteq_coef_o[tap] = posteq_coef[tap];
  end

  assign eq_sample_o = detect_sample;
  assign beat_o      = beat;

  `NRC_ASSERT_KNOWN(a_codes_known, {gain_code_o, offset_code_o, cutoff_code_o, defect_o}, clk_i,
                    rst_ni)
  `NRC_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, rst_ni)

  // reacquisition span
  `NRC_ASSERT(a_reacquire_start, !datapath_flush && reacquire_set |=> reacquire_q, clk_i, rst_ni)
  `NRC_ASSERT(a_reacquire_end,
              !datapath_flush && !reacquire_set && loops_locked && grid_seen_q |=> !reacquire_q,
              clk_i, rst_ni)
  `NRC_ASSERT(a_reacquire_stays,
              reacquire_q && !datapath_flush && !(loops_locked && grid_seen_q) |=> reacquire_q,
              clk_i, rst_ni)
  `NRC_ASSERT(a_reacquire_rise, !reacquire_q && !reacquire_set |=> !reacquire_q, clk_i, rst_ni)
  `NRC_ASSERT(a_reacquire_clear, datapath_flush |=> !reacquire_q, clk_i, rst_ni)
  `NRC_ASSERT(a_grid_seen_rise, !grid_seen_q && !grid |=> !grid_seen_q, clk_i, rst_ni)
  `NRC_ASSERT(a_grid_seen_drop, datapath_flush || reacquire_set || !loops_locked |=> !grid_seen_q,
              clk_i, rst_ni)
  `NRC_ASSERT(a_grid_seen_keep,
              grid_seen_q && !datapath_flush && !reacquire_set && loops_locked |=> grid_seen_q,
              clk_i, rst_ni)

  `NRC_ASSERT(a_grid_not_by_realign,
              !grid_seen_q && grid_moved && frame_cfg_i.enable |=> !grid_seen_q, clk_i, rst_ni)

  // the sync_lost pulse comes with state SYNC_LOST
  `NRC_ASSERT(
      a_grid_not_by_loss,
      !grid_seen_q && frame_cfg_i.enable && frame_status_o.state == SYNC_LOST |=> !grid_seen_q,
      clk_i, rst_ni)

endmodule
