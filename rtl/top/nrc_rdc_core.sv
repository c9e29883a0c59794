`include "nrc_assert.svh"

module nrc_rdc_core
  import nrc_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic presetn_i,

    // beams
    input  adc_pair_t [NUM_BEAMS-1:0]               adc_i,
    output logic      [NUM_BEAMS-1:0][  GAIN_W-1:0] gain_code_o,
    output logic      [NUM_BEAMS-1:0][OFFSET_W-1:0] offset_code_o,
    output logic      [NUM_BEAMS-1:0][CUTOFF_W-1:0] cutoff_code_o,
    output logic      [NUM_BEAMS-1:0]               defect_o,

    output logic [NUM_BEAMS-1:0]              m_axis_tvalid_o,
    input  logic [NUM_BEAMS-1:0]              m_axis_tready_i,
    output logic [NUM_BEAMS-1:0][TDATA_W-1:0] m_axis_tdata_o,
    output logic [NUM_BEAMS-1:0][TUSER_W-1:0] m_axis_tuser_o,
    output logic [NUM_BEAMS-1:0]              m_axis_tlast_o,

    // apb4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o
);

  // the canceller needs neighbours, so only a multi-beam build has it
  localparam bit XTC_EN = NUM_BEAMS > 1;

  // the head frequency is shared by the beams of one head, so a single beam has none
  localparam bit HF_EN = NUM_BEAMS > 1;
  localparam int unsigned DETECT_LATENCY_VALUE =
      nrc_detect_pkg::DETECT_LATENCY + (XTC_EN ? XTC_LATENCY : 0);

  typedef xtc_coef_t [XTC_NEIGHBOURS-1:0][XTC_TAPS-1:0] xtc_taps_t;

  // resets
  logic core_rst_n;
  logic bus_rst_n;

  nrc_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  nrc_rst_sync u_bus_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(bus_rst_n)
  );

  // core reset tree
  // The synchronized reset reaches every unit through two stage flops, a branch for the shared
  // units or for one beam and then a leaf per unit, so a reset net outside a unit drives only a
  // few flops. Every unit leaves reset at the same edge.
  logic shared_rst_n;
  logic receiver_rst_n;
  logic regbank_rst_n;
  logic calseq_rst_n;
  logic qmon_rst_n;
  logic [NUM_BEAMS-1:0] beam_rst_n;

  nrc_rst_stage u_shared_rst_stage (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .rst_no(shared_rst_n)
  );

  nrc_rst_stage u_receiver_rst_stage (
      .clk_i (clk_i),
      .rst_ni(shared_rst_n),
      .rst_no(receiver_rst_n)
  );

  nrc_rst_stage u_regbank_rst_stage (
      .clk_i (clk_i),
      .rst_ni(shared_rst_n),
      .rst_no(regbank_rst_n)
  );

  nrc_rst_stage u_calseq_rst_stage (
      .clk_i (clk_i),
      .rst_ni(shared_rst_n),
      .rst_no(calseq_rst_n)
  );

  nrc_rst_stage u_qmon_rst_stage (
      .clk_i (clk_i),
      .rst_ni(shared_rst_n),
      .rst_no(qmon_rst_n)
  );

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam_rst
    nrc_rst_stage u_beam_rst_stage (
        .clk_i (clk_i),
        .rst_ni(core_rst_n),
        .rst_no(beam_rst_n[b])
    );
  end

  // apb crossing
  logic                  req;
  logic                  idle_req;
  logic                  req_write;
  logic [APB_ADDR_W-1:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [APB_STRB_W-1:0] req_strb;
  logic                  ack;
  logic                  epoch;
  logic                  core_in_reset;
  logic                  idle_ack;
  logic [APB_DATA_W-1:0] ack_rdata;
  logic                  ack_error;
  logic                  ack_reject;
  logic                  core_irq;

  nrc_apb_bridge u_bridge (
      .pclk_i    (pclk_i),
      .prst_ni   (bus_rst_n),
      .psel_i    (psel_i),
      .penable_i (penable_i),
      .pwrite_i  (pwrite_i),
      .paddr_i   (paddr_i),
      .pwdata_i  (pwdata_i),
      .pstrb_i   (pstrb_i),
      .prdata_o  (prdata_o),
      .pready_o  (pready_o),
      .pslverr_o (pslverr_o),
      .irq_o     (irq_o),
      .req_o     (req),
      .idle_req_o(idle_req),
      .write_o   (req_write),
      .addr_o    (req_addr),
      .wdata_o   (req_wdata),
      .strb_o    (req_strb),
      .ack_i     (ack),
      .epoch_i   (epoch),
      .in_reset_i(core_in_reset),
      .idle_ack_i(idle_ack),
      .rdata_i   (ack_rdata),
      .error_i   (ack_error),
      .reject_i  (ack_reject),
      .irq_i     (core_irq)
  );

  logic                  reg_access;
  logic                  reg_write;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] reg_wdata;
  logic [APB_STRB_W-1:0] reg_strb;
  logic                  reg_done;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic                  reg_error;

  nrc_apb_receiver u_receiver (
      .clk_i     (clk_i),
      .rst_ni    (receiver_rst_n),
      .req_i     (req),
      .idle_req_i(idle_req),
      .write_i   (req_write),
      .addr_i    (req_addr),
      .wdata_i   (req_wdata),
      .strb_i    (req_strb),
      .ack_o     (ack),
      .epoch_o   (epoch),
      .in_reset_o(core_in_reset),
      .idle_ack_o(idle_ack),
      .rdata_o   (ack_rdata),
      .error_o   (ack_error),
      .reject_o  (ack_reject),
      .access_o  (reg_access),
      .write_o   (reg_write),
      .addr_o    (reg_addr),
      .wdata_o   (reg_wdata),
      .strb_o    (reg_strb),
      .done_i    (reg_done),
      .rdata_i   (reg_rdata),
      .error_i   (reg_error)
  );

  // register bank
  osr_mode_e                                                         mode;
  logic                             [NUM_BEAMS-1:0]                  beam_enable;
  fe_cfg_t                                                           fe_cfg;
  peq_cfg_t                                                          peq_cfg;
  timing_cfg_t                                                       timing_cfg;
  lms_cfg_t                                                          lms_cfg;
  target_cfg_t                                                       target_cfg;
  sova_cfg_t                                                         sova_cfg;
  frame_cfg_t                                                        frame_cfg;
  fe_beam_cfg_t                     [NUM_BEAMS-1:0]                  fe_beam_cfg;
  peq_coef_write_t                  [NUM_BEAMS-1:0]                  peq_coef_write;
  peq_swap_t                        [NUM_BEAMS-1:0]                  peq_swap;
  fe_status_t                       [NUM_BEAMS-1:0]                  fe_status;
  peq_status_t                      [NUM_BEAMS-1:0]                  peq_status;
  timing_status_t                   [NUM_BEAMS-1:0]                  timing_status;
  frame_status_t                    [NUM_BEAMS-1:0]                  frame_status;
  outbuf_status_t                   [NUM_BEAMS-1:0]                  outbuf_status;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_shadow_coef;
  peq_coef_t                        [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_active_coef;
  posteq_coef_t                     [NUM_BEAMS-1:0][POSTEQ_TAPS-1:0] posteq_coef;
  xtc_cfg_t                         [NUM_BEAMS-1:0]                  xtc_cfg;
  xtc_tap_write_t                   [NUM_BEAMS-1:0]                  xtc_tap_write;
  xtc_taps_t                        [NUM_BEAMS-1:0]                  xtc_coef;
  xtc_status_t                      [NUM_BEAMS-1:0]                  xtc_status;
  logic                                                              xtc_set;
  hf_cfg_t                                                           hf_cfg;
  hf_status_t                                                        hf_status;

  nrc_shared_pkg::shared_settings_t                                  shared_settings;
  nrc_shared_pkg::shared_status_t                                    shared_status;

  nrc_regbank #(
      .NUM_BEAMS           (NUM_BEAMS),
      .XTC_EN              (XTC_EN),
      .HF_EN               (HF_EN),
      .DETECT_LATENCY_VALUE(DETECT_LATENCY_VALUE),
      .FRAMER_DELAY_VALUE  (nrc_frame_pkg::FRAME_DELAY_BITS)
  ) u_regbank (
      .clk_i            (clk_i),
      .rst_ni           (regbank_rst_n),
      .access_i         (reg_access),
      .write_i          (reg_write),
      .addr_i           (reg_addr),
      .wdata_i          (reg_wdata),
      .strb_i           (reg_strb),
      .done_o           (reg_done),
      .rdata_o          (reg_rdata),
      .error_o          (reg_error),
      .mode_o           (mode),
      .beam_enable_o    (beam_enable),
      .fe_cfg_o         (fe_cfg),
      .peq_cfg_o        (peq_cfg),
      .timing_cfg_o     (timing_cfg),
      .lms_cfg_o        (lms_cfg),
      .target_cfg_o     (target_cfg),
      .sova_cfg_o       (sova_cfg),
      .frame_cfg_o      (frame_cfg),
      .hf_cfg_o         (hf_cfg),
      .fe_beam_cfg_o    (fe_beam_cfg),
      .peq_coef_write_o (peq_coef_write),
      .peq_swap_o       (peq_swap),
      .xtc_cfg_o        (xtc_cfg),
      .xtc_tap_write_o  (xtc_tap_write),
      .xtc_set_i        (xtc_set),
      .fe_status_i      (fe_status),
      .peq_status_i     (peq_status),
      .timing_status_i  (timing_status),
      .frame_status_i   (frame_status),
      .outbuf_status_i  (outbuf_status),
      .peq_shadow_coef_i(peq_shadow_coef),
      .peq_active_coef_i(peq_active_coef),
      .posteq_coef_i    (posteq_coef),
      .xtc_coef_i       (xtc_coef),
      .xtc_status_i     (xtc_status),
      .shared_o         (shared_settings),
      .shared_i         (shared_status),
      .hf_status_i      (hf_status),
      .irq_o            (core_irq)
  );

  // calibration sequencer
  nrc_shared_pkg::cal_loop_en_t [                     NUM_BEAMS-1:0] loop_en;
  nrc_shared_pkg::cal_result_t  [                     NUM_BEAMS-1:0] cal_result;
  nrc_shared_pkg::cal_status_t                                       cal_status;
  nrc_shared_pkg::qm_status_t                                        qm_status;
  logic                         [                     NUM_BEAMS-1:0] cal_beam_enable;
  peq_coef_write_t              [                     NUM_BEAMS-1:0] cal_coef_write;
  peq_swap_t                    [                     NUM_BEAMS-1:0] cal_swap;
  fe_cfg_t                      [                     NUM_BEAMS-1:0] beam_fe_cfg;
  timing_cfg_t                  [                     NUM_BEAMS-1:0] beam_timing_cfg;
  lms_cfg_t                     [                     NUM_BEAMS-1:0] beam_lms_cfg;
  nrc_shared_pkg::cal_xtc_en_t  [                     NUM_BEAMS-1:0] xtc_en_register;
  nrc_shared_pkg::cal_xtc_en_t  [                     NUM_BEAMS-1:0] xtc_en;
  xtc_cfg_t                     [                     NUM_BEAMS-1:0] beam_xtc_cfg;
  logic                         [   nrc_shared_pkg::QM_SELECT_W-1:0] qm_select;
  logic                                                              qm_start;
  logic                         [   nrc_shared_pkg::QM_JITTER_W-1:0] qm_jitter;
  logic                         [     nrc_shared_pkg::QM_HIST_W-1:0] qm_hist_count;
  logic                         [    nrc_shared_pkg::QM_COUNT_W-1:0] qm_bits;
  logic                         [    nrc_shared_pkg::QM_COUNT_W-1:0] qm_bit_errors;
  logic                         [    nrc_shared_pkg::QM_COUNT_W-1:0] qm_error_events;
  logic                         [nrc_shared_pkg::PRESET_INDEX_W-1:0] preset_index;
  logic                         [                 PEQ_TAP_IDX_W-1:0] coef_index;
  phase_error_t                 [                     NUM_BEAMS-1:0] phase_error;
  eq_sample_t                   [                     NUM_BEAMS-1:0] eq_sample;
  beat_t                        [                     NUM_BEAMS-1:0] beat;

  nrc_calseq #(
      .NUM_BEAMS(NUM_BEAMS)
  ) u_calseq (
      .clk_i(clk_i),
      .rst_ni(calseq_rst_n),
      .start_i(shared_settings.cal_start),
      .abort_i(shared_settings.cal_abort),
      .ctrl_i(shared_settings.cal_ctrl),
      .cfg_i(shared_settings.cal_cfg),
      .mode_i(mode),
      .beam_enable_i(beam_enable),
      .beam_enable_o(cal_beam_enable),
      .loop_en_i(
      '{
          gain_en: fe_cfg.gain_en,
          offset_en: fe_cfg.offset_en,
          timing_en: timing_cfg.timing_en,
          fd_en: timing_cfg.fd_en,
          lms_en: lms_cfg.lms_en
      }
      ),
      .loop_en_o(loop_en),
      .peq_coef_write_i(peq_coef_write),
      .peq_coef_write_o(cal_coef_write),
      .peq_swap_i(peq_swap),
      .peq_swap_o(cal_swap),
      .qm_select_i(shared_settings.qm_select),
      .qm_select_o(qm_select),
      .qm_start_i(shared_settings.qm_start),
      .qm_start_o(qm_start),
      .xtc_en_i(xtc_en_register),
      .xtc_en_o(xtc_en),
      .xtc_set_o(xtc_set),
      .qm_status_i(qm_status),
      .qm_jitter_i(qm_jitter),
      .fe_status_i(fe_status),
      .timing_status_i(timing_status),
      .frame_status_i(frame_status),
      .peq_status_i(peq_status),
      .peq_active_coef_i(peq_active_coef),
      .preset_index_o(preset_index),
      .coef_index_o(coef_index),
      .preset_coef_i(shared_settings.preset_coef),
      .preset_cutoff_i(shared_settings.preset_cutoff),
      .status_o(cal_status),
      .result_o(cal_result)
  );

  // effective loop enables per beam
  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam_cfg
    always_comb begin
      beam_fe_cfg[b] = fe_cfg;
      beam_fe_cfg[b].gain_en = loop_en[b].gain_en;
      beam_fe_cfg[b].offset_en = loop_en[b].offset_en;
      beam_timing_cfg[b] = timing_cfg;
      beam_timing_cfg[b].timing_en = loop_en[b].timing_en;
      beam_timing_cfg[b].fd_en = loop_en[b].fd_en;
      beam_lms_cfg[b] = lms_cfg;
      beam_lms_cfg[b].lms_en = loop_en[b].lms_en;
      xtc_en_register[b] = '{subtract: xtc_cfg[b].subtract, adapt: xtc_cfg[b].adapt};
      beam_xtc_cfg[b] = xtc_cfg[b];
      beam_xtc_cfg[b].subtract = xtc_en[b].subtract;
      beam_xtc_cfg[b].adapt = xtc_en[b].adapt;
    end
  end

  // quality monitor
  nrc_qmon #(
      .NUM_BEAMS(NUM_BEAMS)
  ) u_qmon (
      .clk_i         (clk_i),
      .rst_ni        (qmon_rst_n),
      .start_i       (qm_start),
      .select_i      (qm_select),
      .window_shift_i(shared_settings.qm_shift),
      .pattern_en_i  (shared_settings.qm_pattern_en),
      .sync_len_i    (frame_cfg.sync_len),
      .min_run3_i    (target_cfg.min_run3),
      .phase_error_i (phase_error),
      .eq_sample_i   (eq_sample),
      .beat_i        (beat),
      .defect_i      (defect_o),
      .hist_bin_i    (shared_settings.qm_hist_bin),
      .status_o      (qm_status),
      .jitter_o      (qm_jitter),
      .hist_count_o  (qm_hist_count),
      .bits_o        (qm_bits),
      .bit_errors_o  (qm_bit_errors),
      .error_events_o(qm_error_events)
  );


  always_comb begin
    shared_status = '0;
    shared_status.cal_status = cal_status;
    for (int b = 0; b < NUM_BEAMS; b++) begin
      shared_status.cal_result[b] = cal_result[b];
    end
    shared_status.qm_status = qm_status;
    shared_status.qm_jitter = qm_jitter;
    shared_status.qm_hist_count = qm_hist_count;
    shared_status.qm_bits = qm_bits;
    shared_status.qm_bit_errors = qm_bit_errors;
    shared_status.qm_error_events = qm_error_events;
    shared_status.preset_index = preset_index;
    shared_status.coef_index = coef_index;
  end

  // beams, each canceller sees the beams on either side
  xtc_neighbour_t [NUM_BEAMS-1:0] xtc_neighbour;
  nrc_timing_pkg::hf_aid_t [NUM_BEAMS-1:0] hf_aid;
  nrc_timing_pkg::hf_beam_t [NUM_BEAMS-1:0] hf_beam;
  hf_frame_t [NUM_BEAMS-1:0] hf_frame;

  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    xtc_neighbour_t [XTC_NEIGHBOURS-1:0] neighbours;

    if (b > 0) begin : g_lower
      assign neighbours[0] = xtc_neighbour[b-1];
    end else begin : g_no_lower
      assign neighbours[0] = '0;
    end

    if (b < NUM_BEAMS - 1) begin : g_upper
      assign neighbours[1] = xtc_neighbour[b+1];
    end else begin : g_no_upper
      assign neighbours[1] = '0;
    end

    nrc_beam #(
        .XTC_EN(XTC_EN),
        .HF_EN (HF_EN)
    ) u_beam (
        .clk_i            (clk_i),
        .rst_ni           (beam_rst_n[b]),
        .enable_i         (cal_beam_enable[b]),
        .adc_i            (adc_i[b]),
        .gain_code_o      (gain_code_o[b]),
        .offset_code_o    (offset_code_o[b]),
        .cutoff_code_o    (cutoff_code_o[b]),
        .defect_o         (defect_o[b]),
        .m_axis_tvalid_o  (m_axis_tvalid_o[b]),
        .m_axis_tready_i  (m_axis_tready_i[b]),
        .m_axis_tdata_o   (m_axis_tdata_o[b]),
        .m_axis_tuser_o   (m_axis_tuser_o[b]),
        .m_axis_tlast_o   (m_axis_tlast_o[b]),
        .mode_i           (mode),
        .fe_cfg_i         (beam_fe_cfg[b]),
        .fe_beam_cfg_i    (fe_beam_cfg[b]),
        .peq_cfg_i        (peq_cfg),
        .timing_cfg_i     (beam_timing_cfg[b]),
        .lms_cfg_i        (beam_lms_cfg[b]),
        .target_cfg_i     (target_cfg),
        .sova_cfg_i       (sova_cfg),
        .frame_cfg_i      (frame_cfg),
        .peq_coef_write_i (cal_coef_write[b]),
        .peq_swap_i       (cal_swap[b]),
        .xtc_cfg_i        (beam_xtc_cfg[b]),
        .xtc_tap_write_i  (xtc_tap_write[b]),
        .hf_aid_i         (hf_aid[b]),
        .hf_beam_o        (hf_beam[b]),
        .hf_frame_o       (hf_frame[b]),
        .xtc_neighbour_i  (neighbours),
        .xtc_neighbour_o  (xtc_neighbour[b]),
        .fe_status_o      (fe_status[b]),
        .peq_status_o     (peq_status[b]),
        .timing_status_o  (timing_status[b]),
        .frame_status_o   (frame_status[b]),
        .outbuf_status_o  (outbuf_status[b]),
        .peq_shadow_coef_o(peq_shadow_coef[b]),
        .peq_active_coef_o(peq_active_coef[b]),
        .posteq_coef_o    (posteq_coef[b]),
        .xtc_coef_o       (xtc_coef[b]),
        .xtc_status_o     (xtc_status[b]),
        .phase_error_o    (phase_error[b]),
        .eq_sample_o      (eq_sample[b]),
        .beat_o           (beat[b])
    );
  end

  // head frequency, nrc_rdc4 only
  if (HF_EN) begin : g_hf
    logic head_freq_rst_n;

    nrc_rst_stage u_head_freq_rst_stage (
        .clk_i (clk_i),
        .rst_ni(shared_rst_n),
        .rst_no(head_freq_rst_n)
    );

    nrc_head_freq #(
        .NUM_BEAMS(NUM_BEAMS)
    ) u_head_freq (
        .clk_i        (clk_i),
        .rst_ni       (head_freq_rst_n),
        .cfg_i        (hf_cfg),
        .frame_beats_i(frame_cfg.frame_beats),
        .beam_i       (hf_beam),
        .frame_i      (hf_frame),
        .aid_o        (hf_aid),
        .status_o     (hf_status)
    );
  end else begin : g_no_hf
    assign hf_aid = '0;
    assign hf_status = '0;

    logic unused_hf;
    assign unused_hf = ^{hf_cfg, hf_beam, hf_frame};
  end

  if (!XTC_EN) begin : g_no_xtc
    logic unused_neighbour;
    assign unused_neighbour = ^xtc_neighbour;
  end

  // the register package states the latency that BUILD reports
  if (XTC_EN && (DETECT_LATENCY_VALUE != nrc_reg_pkg::XTC_DETECT_LATENCY)) begin : g_latency_check
    $fatal(1, "nrc_rdc_core: detection latency differs from the register package");
  end

  // pprot carries no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `NRC_ASSERT_KNOWN(a_irq_known, irq_o, pclk_i, bus_rst_n)
  `NRC_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, core_rst_n)

endmodule
