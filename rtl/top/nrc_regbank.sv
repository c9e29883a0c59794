`include "nrc_assert.svh"

module nrc_regbank
  import nrc_pkg::*;
  import nrc_reg_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 1,
    parameter bit XTC_EN = 1'b0,
    parameter bit HF_EN = 1'b0,
    parameter int unsigned DETECT_LATENCY_VALUE = nrc_reg_pkg::DETECT_LATENCY,
    parameter int unsigned FRAMER_DELAY_VALUE = nrc_reg_pkg::FRAMER_DELAY
) (
    input logic clk_i,
    input logic rst_ni,

    // access from the bridge, response two cycles later
    input  logic                           access_i,
    input  logic                           write_i,
    input  logic [nrc_reg_pkg::ADDR_W-1:0] addr_i,
    input  logic [              REG_W-1:0] wdata_i,
    input  logic [            REG_W/8-1:0] strb_i,
    output logic                           done_o,
    output logic [              REG_W-1:0] rdata_o,
    output logic                           error_o,

    // shared settings
    output osr_mode_e                   mode_o,
    output logic        [NUM_BEAMS-1:0] beam_enable_o,
    output fe_cfg_t                     fe_cfg_o,
    output peq_cfg_t                    peq_cfg_o,
    output timing_cfg_t                 timing_cfg_o,
    output lms_cfg_t                    lms_cfg_o,
    output target_cfg_t                 target_cfg_o,
    output sova_cfg_t                   sova_cfg_o,
    output frame_cfg_t                  frame_cfg_o,
    output hf_cfg_t                     hf_cfg_o,

    // per beam
    output fe_beam_cfg_t    [NUM_BEAMS-1:0] fe_beam_cfg_o,
    output peq_coef_write_t [NUM_BEAMS-1:0] peq_coef_write_o,
    output peq_swap_t       [NUM_BEAMS-1:0] peq_swap_o,
    output xtc_cfg_t        [NUM_BEAMS-1:0] xtc_cfg_o,
    output xtc_tap_write_t  [NUM_BEAMS-1:0] xtc_tap_write_o,
    input  logic                            xtc_set_i,

    input fe_status_t     [NUM_BEAMS-1:0]                                   fe_status_i,
    input peq_status_t    [NUM_BEAMS-1:0]                                   peq_status_i,
    input timing_status_t [NUM_BEAMS-1:0]                                   timing_status_i,
    input frame_status_t  [NUM_BEAMS-1:0]                                   frame_status_i,
    input outbuf_status_t [NUM_BEAMS-1:0]                                   outbuf_status_i,
    input peq_coef_t      [NUM_BEAMS-1:0][      PEQ_TAPS-1:0]               peq_shadow_coef_i,
    input peq_coef_t      [NUM_BEAMS-1:0][      PEQ_TAPS-1:0]               peq_active_coef_i,
    input posteq_coef_t   [NUM_BEAMS-1:0][   POSTEQ_TAPS-1:0]               posteq_coef_i,
    input xtc_coef_t      [NUM_BEAMS-1:0][XTC_NEIGHBOURS-1:0][XTC_TAPS-1:0] xtc_coef_i,
    input xtc_status_t    [NUM_BEAMS-1:0]                                   xtc_status_i,

    // shared units
    output nrc_shared_pkg::shared_settings_t shared_o,
    input  nrc_shared_pkg::shared_status_t   shared_i,
    input  hf_status_t                       hf_status_i,

    output logic irq_o
);

  localparam int unsigned WINDOW_W = ADDR_W - WINDOW_SHIFT;
  localparam int unsigned BEAM_INDEX_W = (NUM_BEAMS > 1) ? $clog2(NUM_BEAMS) : 1;
  localparam int unsigned POSTEQ_INDEX_W = 4;
  localparam int unsigned WORD_W = WINDOW_OFFSET_W - 2;
  localparam logic [REG_W-1:0] CTRL_MASK = ctrl_mask(NUM_BEAMS);

  // window decode
  logic [WINDOW_W-1:0] window;
  logic [WORD_W-1:0] word;
  logic global_hit;
  logic [NUM_BEAMS-1:0] beam_hit;

  assign window = addr_i[ADDR_W-1:WINDOW_SHIFT];
  assign word = addr_i[WINDOW_OFFSET_W-1:2];
  assign global_hit = (window == '0);

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_hit
    assign beam_hit[b] = (window == WINDOW_W'(b + 1));
  end

  // global registers
  logic [REG_W-1:0] ctrl_q;
  logic [REG_W-1:0] fe_ctrl_q;
  logic [REG_W-1:0] fe_gain_q;
  logic [REG_W-1:0] fe_dropout_q;
  logic [REG_W-1:0] fe_offtrack_q;
  logic [REG_W-1:0] fe_defect_q;
  logic [REG_W-1:0] fe_quiet_q;
  logic [REG_W-1:0] tim_ctrl_q;
  logic [REG_W-1:0] tim_gain_q;
  logic [REG_W-1:0] tim_lock_q;
  logic [REG_W-1:0] tim_track_q;
  logic [REG_W-1:0] tim_settle_q;
  logic [REG_W-1:0] hf_ctrl_q;
  logic [REG_W-1:0] hf_pull_q;
  logic [REG_W-1:0] peq_cfg_q;
  logic [REG_W-1:0] target_q;
  logic [REG_W-1:0] lms_q;
  logic [REG_W-1:0] sova_q;
  logic [REG_W-1:0] sync_pattern_q;
  logic [REG_W-1:0] sync_mask_q;
  logic [REG_W-1:0] frame_ctrl_q;
  logic [REG_W-1:0] frame_len_q;
  logic [POSTEQ_INIT_REGS-1:0][REG_W-1:0] posteq_init_q;

  logic [NUM_BEAMS-1:0] beam_irq;
  logic [REG_W-1:0] build_value;
  logic [REG_W-1:0] irq_status_value;
  logic [REG_W-1:0] hf_status_value;
  logic [REG_W-1:0] hf_freq_value;
  logic [REG_W-1:0] hf_shared_value;

  always_comb begin
    build_value = '0;
    build_value[BUILD_BEAMS_LSB+:BUILD_BEAMS_W] = BUILD_BEAMS_W'(NUM_BEAMS);
    build_value[BUILD_DETECT_LATENCY_LSB+:BUILD_DETECT_LATENCY_W] =
        BUILD_DETECT_LATENCY_W'(DETECT_LATENCY_VALUE);
    build_value[BUILD_FRAMER_DELAY_LSB+:BUILD_FRAMER_DELAY_W] =
        BUILD_FRAMER_DELAY_W'(FRAMER_DELAY_VALUE);
    irq_status_value = '0;
    irq_status_value[IRQ_STATUS_BEAM_LSB+:NUM_BEAMS] = beam_irq;
    hf_status_value = '0;
    hf_status_value[HF_STATUS_VALID_LSB] = hf_status_i.valid;
    hf_status_value[HF_STATUS_CONFIRMED_LSB] = hf_status_i.confirmed;
    hf_status_value[HF_STATUS_SHOT_LSB+:HF_STATUS_SHOT_W] = hf_status_i.shot;
    hf_status_value[HF_STATUS_CONFIRMED_SET_LSB+:NUM_BEAMS] = hf_status_i.confirmed_set[NUM_BEAMS-1:0];
    hf_status_value[HF_STATUS_SHARED_SET_LSB+:NUM_BEAMS] = hf_status_i.shared_set[NUM_BEAMS-1:0];
    hf_status_value[HF_STATUS_ALONE_SET_LSB+:NUM_BEAMS] = hf_status_i.alone_set[NUM_BEAMS-1:0];
    hf_freq_value = '0;
    hf_freq_value[FREQ_FIELD_LSB+:FREQ_FIELD_W] = hf_status_i.freq;
    hf_shared_value = '0;
    hf_shared_value[FREQ_FIELD_LSB+:FREQ_FIELD_W] = hf_status_i.shared_freq;
  end

  // global read mux
  logic [POSTEQ_INDEX_W-1:0] posteq_index;
  logic in_posteq_init;
  logic [REG_W-1:0] global_value;
  logic global_mapped;
  logic global_read_only;

  // the table starts on a 16-word boundary
  assign posteq_index = word[POSTEQ_INDEX_W-1:0];
  assign in_posteq_init = (word[WORD_W-1:POSTEQ_INDEX_W] ==
      ADDR_POSTEQ_INIT[WINDOW_OFFSET_W-1:POSTEQ_INDEX_W+2]) &&
      (posteq_index < POSTEQ_INDEX_W'(POSTEQ_INIT_REGS));

  always_comb begin
    global_value = '0;
    global_mapped = 1'b1;
    global_read_only = 1'b0;
    if (in_posteq_init) begin
      global_value = posteq_init_q[posteq_index];
    end else begin
      unique case ({
        {(ADDR_W - WINDOW_OFFSET_W) {1'b0}}, word, 2'b00
      })
        ADDR_ID: begin
          global_value = ID_VALUE;
          global_read_only = 1'b1;
        end
        ADDR_BUILD: begin
          global_value = build_value;
          global_read_only = 1'b1;
        end
        ADDR_CTRL: global_value = ctrl_q;
        ADDR_IRQ_STATUS: begin
          global_value = irq_status_value;
          global_read_only = 1'b1;
        end
        ADDR_FE_CTRL: global_value = fe_ctrl_q;
        ADDR_FE_GAIN: global_value = fe_gain_q;
        ADDR_FE_DROPOUT: global_value = fe_dropout_q;
        ADDR_FE_OFFTRACK: global_value = fe_offtrack_q;
        ADDR_FE_DEFECT: global_value = fe_defect_q;
        ADDR_FE_QUIET: global_value = fe_quiet_q;
        ADDR_TIM_CTRL: global_value = tim_ctrl_q;
        ADDR_TIM_GAIN: global_value = tim_gain_q;
        ADDR_TIM_LOCK: global_value = tim_lock_q;
        ADDR_TIM_TRACK: global_value = tim_track_q;
        ADDR_TIM_SETTLE: global_value = tim_settle_q;
        ADDR_PEQ_CFG: global_value = peq_cfg_q;
        ADDR_TARGET: global_value = target_q;
        ADDR_LMS: global_value = lms_q;
        ADDR_SOVA: global_value = sova_q;
        ADDR_HF_PULL: begin
          global_value  = hf_pull_q;
          global_mapped = HF_EN;
        end
        ADDR_HF_CTRL: begin
          global_value  = hf_ctrl_q;
          global_mapped = HF_EN;
        end
        ADDR_HF_STATUS: begin
          global_value = hf_status_value;
          global_mapped = HF_EN;
          global_read_only = 1'b1;
        end
        ADDR_HF_FREQ: begin
          global_value = hf_freq_value;
          global_mapped = HF_EN;
          global_read_only = 1'b1;
        end
        ADDR_HF_SHARED: begin
          global_value = hf_shared_value;
          global_mapped = HF_EN;
          global_read_only = 1'b1;
        end
        ADDR_SYNC_PATTERN: global_value = sync_pattern_q;
        ADDR_SYNC_MASK: global_value = sync_mask_q;
        ADDR_FRAME_CTRL: global_value = frame_ctrl_q;
        ADDR_FRAME_LEN: global_value = frame_len_q;
        default: global_mapped = 1'b0;
      endcase
    end
  end

  // calibration, quality monitor and preset table
  logic cal_hit;
  logic [REG_W-1:0] cal_rdata;
  logic cal_error;
  logic cal_busy;
  logic global_owned;

  assign cal_busy = shared_i.cal_status.busy;

  nrc_regbank_cal #(
      .NUM_BEAMS(NUM_BEAMS)
  ) u_cal (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .access_i(access_i && global_hit),
      .write_i (write_i),
      .word_i  (word),
      .wdata_i (wdata_i),
      .strb_i  (strb_i),
      .hit_o   (cal_hit),
      .rdata_o (cal_rdata),
      .error_o (cal_error),
      .shared_o(shared_o),
      .shared_i(shared_i)
  );

  // registers holding fields that the running sequencer owns, HF_CTRL and HF_PULL because they
  // set aiding
  assign global_owned = (word == ADDR_CTRL[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_FE_CTRL[WINDOW_OFFSET_W-1:2]) || (word == ADDR_TIM_CTRL[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_LMS[WINDOW_OFFSET_W-1:2]) || (word == ADDR_HF_CTRL[WINDOW_OFFSET_W-1:2]) ||
      (HF_EN && word == ADDR_HF_PULL[WINDOW_OFFSET_W-1:2]);

  // no-signal levels, detector and framer settings, refused while a beam runs
  logic held_setting;
  logic beams_running;

  assign held_setting = (word == ADDR_FE_QUIET[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_TARGET[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_SOVA[WINDOW_OFFSET_W-1:2]) || (word == ADDR_SYNC_PATTERN[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_SYNC_MASK[WINDOW_OFFSET_W-1:2]) ||
      (word == ADDR_FRAME_CTRL[WINDOW_OFFSET_W-1:2]) || (word == ADDR_FRAME_LEN[WINDOW_OFFSET_W-1:2]);
  assign beams_running = (|ctrl_q[CTRL_BEAM_EN_LSB+:NUM_BEAMS]) || cal_busy;

  logic global_error;
  logic global_write;

  assign global_error = cal_hit ? cal_error :
      (!global_mapped || (write_i && global_read_only) || (write_i && global_owned && cal_busy) ||
       (write_i && held_setting && beams_running));
  assign global_write = access_i && global_hit && write_i && !global_error && !cal_hit;

  function automatic logic [REG_W-1:0] written(logic [REG_W-1:0] value, logic [REG_W-1:0] writable);
    return merge_write(value, wdata_i, strb_i, writable);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CTRL_RESET;
      fe_ctrl_q <= FE_CTRL_RESET;
      fe_gain_q <= FE_GAIN_RESET;
      fe_dropout_q <= FE_DROPOUT_RESET;
      fe_offtrack_q <= FE_OFFTRACK_RESET;
      fe_defect_q <= FE_DEFECT_RESET;
      fe_quiet_q <= FE_QUIET_RESET;
      tim_ctrl_q <= TIM_CTRL_RESET;
      tim_gain_q <= TIM_GAIN_RESET;
      tim_lock_q <= TIM_LOCK_RESET;
      tim_track_q <= TIM_TRACK_RESET;
      tim_settle_q <= TIM_SETTLE_RESET;
      peq_cfg_q <= PEQ_CFG_RESET;
      target_q <= TARGET_RESET;
      lms_q <= LMS_RESET;
      sova_q <= SOVA_RESET;
      sync_pattern_q <= SYNC_PATTERN_RESET;
      sync_mask_q <= SYNC_MASK_RESET;
      frame_ctrl_q <= FRAME_CTRL_RESET;
      frame_len_q <= FRAME_LEN_RESET;
      for (int k = 0; k < POSTEQ_INIT_REGS; k++) begin
        posteq_init_q[k] <= (k == POSTEQ_INIT_CENTRE) ? POSTEQ_INIT_CENTRE_RESET : POSTEQ_INIT_RESET;
      end
    end else if (global_write) begin
      if (in_posteq_init) begin
        posteq_init_q[posteq_index] <= written(posteq_init_q[posteq_index], POSTEQ_INIT_MASK);
      end
      unique case ({
        {(ADDR_W - WINDOW_OFFSET_W) {1'b0}}, word, 2'b00
      })
        ADDR_CTRL: ctrl_q <= written(ctrl_q, CTRL_MASK);
        ADDR_FE_CTRL: fe_ctrl_q <= written(fe_ctrl_q, FE_CTRL_MASK);
        ADDR_FE_GAIN: fe_gain_q <= written(fe_gain_q, FE_GAIN_MASK);
        ADDR_FE_DROPOUT: fe_dropout_q <= written(fe_dropout_q, FE_DROPOUT_MASK);
        ADDR_FE_OFFTRACK: fe_offtrack_q <= written(fe_offtrack_q, FE_OFFTRACK_MASK);
        ADDR_FE_DEFECT: fe_defect_q <= written(fe_defect_q, FE_DEFECT_MASK);
        ADDR_FE_QUIET: fe_quiet_q <= written(fe_quiet_q, FE_QUIET_MASK);
        ADDR_TIM_CTRL: tim_ctrl_q <= written(tim_ctrl_q, TIM_CTRL_MASK);
        ADDR_TIM_GAIN: tim_gain_q <= written(tim_gain_q, TIM_GAIN_MASK);
        ADDR_TIM_LOCK: tim_lock_q <= written(tim_lock_q, TIM_LOCK_MASK);
        ADDR_TIM_TRACK: tim_track_q <= written(tim_track_q, TIM_TRACK_MASK);
        ADDR_TIM_SETTLE: tim_settle_q <= written(tim_settle_q, TIM_SETTLE_MASK);
        ADDR_PEQ_CFG: peq_cfg_q <= written(peq_cfg_q, PEQ_CFG_MASK);
        ADDR_TARGET: target_q <= written(target_q, TARGET_MASK);
        ADDR_LMS: lms_q <= written(lms_q, LMS_MASK);
        ADDR_SOVA: sova_q <= written(sova_q, SOVA_MASK);
        ADDR_SYNC_PATTERN: sync_pattern_q <= written(sync_pattern_q, SYNC_PATTERN_MASK);
        ADDR_SYNC_MASK: sync_mask_q <= written(sync_mask_q, SYNC_MASK_MASK);
        ADDR_FRAME_CTRL: frame_ctrl_q <= written(frame_ctrl_q, FRAME_CTRL_MASK);
        ADDR_FRAME_LEN: frame_len_q <= written(frame_len_q, FRAME_LEN_MASK);
        default: ;
      endcase
    end
  end

  // head frequency control of nrc_rdc4
  logic hf_ctrl_write;
  logic hf_pull_write;

  assign hf_ctrl_write = global_write && (word == ADDR_HF_CTRL[WINDOW_OFFSET_W-1:2]);
  assign hf_pull_write = global_write && (word == ADDR_HF_PULL[WINDOW_OFFSET_W-1:2]);

  if (HF_EN) begin : g_hf
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hf_ctrl_q <= HF_CTRL_RESET;
        hf_pull_q <= HF_PULL_RESET;
      end else begin
        if (hf_ctrl_write) hf_ctrl_q <= written(hf_ctrl_q, HF_CTRL_MASK);
        if (hf_pull_write) hf_pull_q <= written(hf_pull_q, HF_PULL_MASK);
      end
    end
  end else begin : g_no_hf
    assign hf_ctrl_q = '0;
    assign hf_pull_q = '0;

    logic unused_hf;
    assign unused_hf = ^{hf_status_i, hf_ctrl_write, hf_pull_write};
  end

  assign hf_cfg_o.aid_en = hf_ctrl_q[HF_CTRL_AID_EN_LSB];
  assign hf_cfg_o.step_shift = hf_ctrl_q[HF_CTRL_STEP_SHIFT_LSB+:HF_CTRL_STEP_SHIFT_W];
  assign hf_cfg_o.confirm_frames = hf_ctrl_q[HF_CTRL_CONFIRM_FRAMES_LSB+:HF_CTRL_CONFIRM_FRAMES_W];
  assign hf_cfg_o.window = hf_ctrl_q[HF_CTRL_WINDOW_LSB+:HF_CTRL_WINDOW_W];
  assign hf_cfg_o.aided_limit = hf_ctrl_q[HF_CTRL_AIDED_LIMIT_LSB+:HF_CTRL_AIDED_LIMIT_W];
  assign hf_cfg_o.block[0] = hf_pull_q[HF_PULL_BLOCK0_LSB+:HF_PULL_BLOCK_W];
  assign hf_cfg_o.block[1] = hf_pull_q[HF_PULL_BLOCK1_LSB+:HF_PULL_BLOCK_W];
  assign hf_cfg_o.block[2] = hf_pull_q[HF_PULL_BLOCK2_LSB+:HF_PULL_BLOCK_W];
  assign hf_cfg_o.shots = hf_pull_q[HF_PULL_SHOTS_LSB+:HF_PULL_SHOTS_W];
  assign hf_cfg_o.shot_results = hf_pull_q[HF_PULL_SHOT_RESULTS_LSB+:HF_PULL_SHOT_RESULTS_W];
  assign hf_cfg_o.win_shift = hf_pull_q[HF_PULL_WIN_SHIFT_LSB+:HF_PULL_WIN_SHIFT_W];

  // beam windows
  logic [NUM_BEAMS-1:0][REG_W-1:0] beam_rdata;
  logic [NUM_BEAMS-1:0] beam_error;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    nrc_regbank_beam #(
        .XTC_EN   (XTC_EN),
        .HAS_LOWER(XTC_EN && (b > 0)),
        .HAS_UPPER(XTC_EN && (b < NUM_BEAMS - 1))
    ) u_beam (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .access_i         (access_i && beam_hit[b]),
        .write_i          (write_i),
        .word_i           (word),
        .wdata_i          (wdata_i),
        .strb_i           (strb_i),
        .rdata_o          (beam_rdata[b]),
        .error_o          (beam_error[b]),
        .owned_i          (cal_busy),
        .fe_beam_cfg_o    (fe_beam_cfg_o[b]),
        .peq_coef_write_o (peq_coef_write_o[b]),
        .peq_swap_o       (peq_swap_o[b]),
        .xtc_cfg_o        (xtc_cfg_o[b]),
        .xtc_tap_write_o  (xtc_tap_write_o[b]),
        .xtc_set_i        (xtc_set_i),
        .fe_status_i      (fe_status_i[b]),
        .peq_status_i     (peq_status_i[b]),
        .timing_status_i  (timing_status_i[b]),
        .frame_status_i   (frame_status_i[b]),
        .outbuf_status_i  (outbuf_status_i[b]),
        .peq_shadow_coef_i(peq_shadow_coef_i[b]),
        .peq_active_coef_i(peq_active_coef_i[b]),
        .posteq_coef_i    (posteq_coef_i[b]),
        .xtc_coef_i       (xtc_coef_i[b]),
        .xtc_status_i     (xtc_status_i[b]),
        .irq_o            (beam_irq[b])
    );
  end

  // first response stage
  logic access_q;
  logic global_hit_q;
  logic beam_valid_q;
  logic [BEAM_INDEX_W-1:0] beam_index_q;
  logic [REG_W-1:0] global_rdata_q;
  logic global_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      global_hit_q <= 1'b0;
      beam_valid_q <= 1'b0;
      beam_index_q <= '0;
      global_rdata_q <= '0;
      global_error_q <= 1'b0;
    end else begin
      access_q <= access_i;
      if (access_i) begin
        global_hit_q   <= global_hit;
        beam_valid_q   <= |beam_hit;
        beam_index_q   <= BEAM_INDEX_W'(window - WINDOW_W'(1));
        global_rdata_q <= global_error ? '0 : (cal_hit ? cal_rdata : global_value);
        global_error_q <= global_error;
      end
    end
  end

  // second response stage
  logic done_q;
  logic [REG_W-1:0] rdata_q;
  logic error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      done_q <= access_q;
      if (access_q) begin
        if (global_hit_q) begin
          rdata_q <= global_rdata_q;
          error_q <= global_error_q;
        end else if (beam_valid_q) begin
          rdata_q <= beam_rdata[beam_index_q];
          error_q <= beam_error[beam_index_q];
        end else begin
          rdata_q <= '0;
          error_q <= 1'b1;
        end
      end
    end
  end

  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |beam_irq;
    end
  end

  assign done_o = done_q;
  assign rdata_o = rdata_q;
  assign error_o = error_q;
  assign irq_o = irq_q;

  // settings
  assign mode_o = osr_mode_e'(ctrl_q[CTRL_MODE_LSB]);
  assign beam_enable_o = ctrl_q[CTRL_BEAM_EN_LSB+:NUM_BEAMS];

  assign fe_cfg_o.gain_en = fe_ctrl_q[FE_CTRL_GAIN_EN_LSB];
  assign fe_cfg_o.offset_en = fe_ctrl_q[FE_CTRL_OFFSET_EN_LSB];
  assign fe_cfg_o.loop_decim = fe_ctrl_q[FE_CTRL_LOOP_DECIM_LSB+:FE_CTRL_LOOP_DECIM_W];
  assign fe_cfg_o.attack_shift = fe_ctrl_q[FE_CTRL_ATTACK_SHIFT_LSB+:FE_CTRL_ATTACK_SHIFT_W];
  assign fe_cfg_o.decay_shift = fe_ctrl_q[FE_CTRL_DECAY_SHIFT_LSB+:FE_CTRL_DECAY_SHIFT_W];
  assign fe_cfg_o.agc_target = fe_ctrl_q[FE_CTRL_AGC_TARGET_LSB+:FE_CTRL_AGC_TARGET_W];
  assign fe_cfg_o.lock_window = fe_ctrl_q[FE_CTRL_LOCK_WINDOW_LSB+:FE_CTRL_LOCK_WINDOW_W];
  assign fe_cfg_o.gain_acq_shift = fe_gain_q[FE_GAIN_GAIN_ACQ_SHIFT_LSB+:FE_GAIN_GAIN_ACQ_SHIFT_W];
  assign fe_cfg_o.gain_trk_shift = fe_gain_q[FE_GAIN_GAIN_TRK_SHIFT_LSB+:FE_GAIN_GAIN_TRK_SHIFT_W];
  assign fe_cfg_o.offset_acq_shift =
      fe_gain_q[FE_GAIN_OFFSET_ACQ_SHIFT_LSB+:FE_GAIN_OFFSET_ACQ_SHIFT_W];
  assign fe_cfg_o.offset_trk_shift =
      fe_gain_q[FE_GAIN_OFFSET_TRK_SHIFT_LSB+:FE_GAIN_OFFSET_TRK_SHIFT_W];
  assign fe_cfg_o.dropout_thr = fe_dropout_q[FE_DROPOUT_THR_LSB+:FE_DROPOUT_THR_W];
  assign fe_cfg_o.dropout_hyst = fe_dropout_q[FE_DROPOUT_HYST_LSB+:FE_DROPOUT_HYST_W];
  assign fe_cfg_o.dropout_win_shift =
      fe_dropout_q[FE_DROPOUT_WIN_SHIFT_LSB+:FE_DROPOUT_WIN_SHIFT_W];
  assign fe_cfg_o.offtrack_thr = fe_offtrack_q[FE_OFFTRACK_THR_LSB+:FE_OFFTRACK_THR_W];
  assign fe_cfg_o.offtrack_hyst = fe_offtrack_q[FE_OFFTRACK_HYST_LSB+:FE_OFFTRACK_HYST_W];
  assign fe_cfg_o.centre_win = fe_offtrack_q[FE_OFFTRACK_CENTRE_WIN_LSB+:FE_OFFTRACK_CENTRE_WIN_W];
  assign fe_cfg_o.drift_win = fe_offtrack_q[FE_OFFTRACK_DRIFT_WIN_LSB+:FE_OFFTRACK_DRIFT_WIN_W];
  assign fe_cfg_o.drift_hold_limit =
      fe_defect_q[FE_DEFECT_DRIFT_HOLD_LIMIT_LSB+:FE_DEFECT_DRIFT_HOLD_LIMIT_W];
  assign fe_cfg_o.defect_mask = fe_defect_q[FE_DEFECT_MASK_LSB+:FE_DEFECT_MASK_W];
  assign fe_cfg_o.snap_shift = fe_defect_q[FE_DEFECT_SNAP_SHIFT_LSB+:FE_DEFECT_SNAP_SHIFT_W];
  assign fe_cfg_o.slow_avg_shift =
      fe_defect_q[FE_DEFECT_SLOW_AVG_SHIFT_LSB+:FE_DEFECT_SLOW_AVG_SHIFT_W];
  assign fe_cfg_o.quiet_set = fe_quiet_q[FE_QUIET_SET_LSB+:FE_QUIET_SET_W];
  assign fe_cfg_o.quiet_clear = fe_quiet_q[FE_QUIET_CLEAR_LSB+:FE_QUIET_CLEAR_W];

  assign peq_cfg_o.afe_latency = peq_cfg_q[PEQ_CFG_AFE_LATENCY_LSB+:PEQ_CFG_AFE_LATENCY_W];
  assign peq_cfg_o.settle_span = peq_cfg_q[PEQ_CFG_SETTLE_SPAN_LSB+:PEQ_CFG_SETTLE_SPAN_W];

  assign timing_cfg_o.timing_en = tim_ctrl_q[TIM_CTRL_TIMING_EN_LSB];
  assign timing_cfg_o.fd_en = tim_ctrl_q[TIM_CTRL_FD_EN_LSB];
  assign timing_cfg_o.exp_phase = tim_ctrl_q[TIM_CTRL_EXP_PHASE_LSB+:TIM_CTRL_EXP_PHASE_W];
  assign timing_cfg_o.pd_amp_thr = tim_ctrl_q[TIM_CTRL_PD_AMP_THR_LSB+:TIM_CTRL_PD_AMP_THR_W];
  assign timing_cfg_o.kp_acq_shift = tim_gain_q[TIM_GAIN_KP_ACQ_SHIFT_LSB+:TIM_GAIN_KP_ACQ_SHIFT_W];
  assign timing_cfg_o.kp_trk_shift = tim_gain_q[TIM_GAIN_KP_TRK_SHIFT_LSB+:TIM_GAIN_KP_TRK_SHIFT_W];
  assign timing_cfg_o.ki_acq_shift = tim_gain_q[TIM_GAIN_KI_ACQ_SHIFT_LSB+:TIM_GAIN_KI_ACQ_SHIFT_W];
  assign timing_cfg_o.ki_trk_shift = tim_gain_q[TIM_GAIN_KI_TRK_SHIFT_LSB+:TIM_GAIN_KI_TRK_SHIFT_W];
  assign timing_cfg_o.fd_win_shift = tim_lock_q[TIM_LOCK_FD_WIN_SHIFT_LSB+:TIM_LOCK_FD_WIN_SHIFT_W];
  assign timing_cfg_o.fd_lock_thr = tim_lock_q[TIM_LOCK_FD_LOCK_THR_LSB+:TIM_LOCK_FD_LOCK_THR_W];
  assign timing_cfg_o.ph_lock_thr = tim_lock_q[TIM_LOCK_PH_LOCK_THR_LSB+:TIM_LOCK_PH_LOCK_THR_W];
  assign timing_cfg_o.favg_shift = tim_lock_q[TIM_LOCK_FAVG_SHIFT_LSB+:TIM_LOCK_FAVG_SHIFT_W];
  assign timing_cfg_o.ph_exit_thr = tim_track_q[TIM_TRACK_PH_EXIT_THR_LSB+:TIM_TRACK_PH_EXIT_THR_W];
  assign timing_cfg_o.ph_exit_shift =
      tim_track_q[TIM_TRACK_PH_EXIT_SHIFT_LSB+:TIM_TRACK_PH_EXIT_SHIFT_W];
  assign timing_cfg_o.fd_grid_thr = tim_track_q[TIM_TRACK_FD_GRID_THR_LSB+:TIM_TRACK_FD_GRID_THR_W];
  assign timing_cfg_o.reacq_level = tim_track_q[TIM_TRACK_REACQ_LEVEL_LSB+:TIM_TRACK_REACQ_LEVEL_W];
  assign timing_cfg_o.reacq_confirm = tim_track_q[TIM_TRACK_REACQ_CONFIRM_LSB];
  assign timing_cfg_o.settle_en = tim_settle_q[TIM_SETTLE_EN_LSB];
  assign timing_cfg_o.settle_shift = tim_settle_q[TIM_SETTLE_SHIFT_LSB+:TIM_SETTLE_SHIFT_W];
  assign timing_cfg_o.settle_thr = tim_settle_q[TIM_SETTLE_THR_LSB+:TIM_SETTLE_THR_W];

  assign lms_cfg_o.lms_en = lms_q[LMS_EN_LSB];
  assign lms_cfg_o.mu_shift = lms_q[LMS_MU_SHIFT_LSB+:LMS_MU_SHIFT_W];
  assign lms_cfg_o.leak_shift = lms_q[LMS_LEAK_SHIFT_LSB+:LMS_LEAK_SHIFT_W];
  for (genvar k = 0; k < POSTEQ_TAPS; k++) begin : g_posteq_init
    assign lms_cfg_o.coef_init[k] = posteq_init_q[k][POSTEQ_INIT_COEF_LSB+:POSTEQ_INIT_COEF_W];
  end

  assign target_cfg_o.tap_a = target_q[TARGET_TAP_A_LSB+:TARGET_TAP_A_W];
  assign target_cfg_o.tap_b = target_q[TARGET_TAP_B_LSB+:TARGET_TAP_B_W];
  assign target_cfg_o.tap_c = target_q[TARGET_TAP_C_LSB+:TARGET_TAP_C_W];
  assign target_cfg_o.five_tap = target_q[TARGET_FIVE_TAP_LSB];
  assign target_cfg_o.min_run3 = target_q[TARGET_MIN_RUN3_LSB];

  assign sova_cfg_o.llr_scale = sova_q[SOVA_LLR_SCALE_LSB+:SOVA_LLR_SCALE_W];
  assign sova_cfg_o.guard_pre = sova_q[SOVA_GUARD_PRE_LSB+:SOVA_GUARD_PRE_W];
  assign sova_cfg_o.guard_post = sova_q[SOVA_GUARD_POST_LSB+:SOVA_GUARD_POST_W];
  assign sova_cfg_o.fade_rise = sova_q[SOVA_FADE_RISE_LSB+:SOVA_FADE_RISE_W];
  assign sova_cfg_o.fade_level = sova_q[SOVA_FADE_LEVEL_LSB+:SOVA_FADE_LEVEL_W];

  assign frame_cfg_o.enable = frame_ctrl_q[FRAME_CTRL_ENABLE_LSB];
  assign frame_cfg_o.sync_pattern = sync_pattern_q;
  assign frame_cfg_o.sync_mask = sync_mask_q;
  assign frame_cfg_o.sync_len = frame_ctrl_q[FRAME_CTRL_SYNC_LEN_LSB+:FRAME_CTRL_SYNC_LEN_W];
  assign frame_cfg_o.err_tol = frame_ctrl_q[FRAME_CTRL_ERR_TOL_LSB+:FRAME_CTRL_ERR_TOL_W];
  assign frame_cfg_o.frame_beats = frame_len_q[FRAME_LEN_FRAME_BEATS_LSB+:FRAME_LEN_FRAME_BEATS_W];
  assign frame_cfg_o.window = frame_ctrl_q[FRAME_CTRL_WINDOW_LSB+:FRAME_CTRL_WINDOW_W];
  assign frame_cfg_o.loss_limit = frame_ctrl_q[FRAME_CTRL_LOSS_LIMIT_LSB+:FRAME_CTRL_LOSS_LIMIT_W];

  `NRC_ASSERT(a_done_follows_access, access_q |=> done_q, clk_i, rst_ni)
  `NRC_ASSERT(a_held_while_running,
              beams_running |=> $stable({fe_quiet_q, target_q, sova_q, sync_pattern_q, sync_mask_q,
                                         frame_ctrl_q, frame_len_q}), clk_i, rst_ni)
  `NRC_ASSERT(a_hf_ctrl_held, cal_busy |=> $stable(hf_ctrl_q), clk_i, rst_ni)
  `NRC_ASSERT(a_one_window, $onehot0({global_hit, beam_hit}), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_access_known, access_i, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_payload_known, access_i ? {write_i, addr_i} : '0, clk_i, rst_ni)

  initial begin
    if (NUM_BEAMS < 1 || NUM_BEAMS > MAX_BEAMS) $fatal(1, "nrc_regbank: NUM_BEAMS out of range");
  end

endmodule
