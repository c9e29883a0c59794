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
      .rst_ni    (core_rst_n),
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
  osr_mode_e                                        mode;
  logic            [NUM_BEAMS-1:0]                  beam_enable;
  fe_cfg_t                                          fe_cfg;
  peq_cfg_t                                         peq_cfg;
  timing_cfg_t                                      timing_cfg;
  lms_cfg_t                                         lms_cfg;
  target_cfg_t                                      target_cfg;
  sova_cfg_t                                        sova_cfg;
  frame_cfg_t                                       frame_cfg;
  fe_beam_cfg_t    [NUM_BEAMS-1:0]                  fe_beam_cfg;
  peq_coef_write_t [NUM_BEAMS-1:0]                  peq_coef_write;
  peq_swap_t       [NUM_BEAMS-1:0]                  peq_swap;
  fe_status_t      [NUM_BEAMS-1:0]                  fe_status;
  peq_status_t     [NUM_BEAMS-1:0]                  peq_status;
  timing_status_t  [NUM_BEAMS-1:0]                  timing_status;
  frame_status_t   [NUM_BEAMS-1:0]                  frame_status;
  outbuf_status_t  [NUM_BEAMS-1:0]                  outbuf_status;
  peq_coef_t       [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_shadow_coef;
  peq_coef_t       [NUM_BEAMS-1:0][   PEQ_TAPS-1:0] peq_active_coef;
  posteq_coef_t    [NUM_BEAMS-1:0][POSTEQ_TAPS-1:0] posteq_coef;

  nrc_regbank #(
      .NUM_BEAMS           (NUM_BEAMS),
      .DETECT_LATENCY_VALUE(nrc_detect_pkg::DETECT_LATENCY),
      .FRAMER_DELAY_VALUE  (nrc_frame_pkg::FRAME_DELAY_BITS)
  ) u_regbank (
      .clk_i            (clk_i),
      .rst_ni           (core_rst_n),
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
      .fe_beam_cfg_o    (fe_beam_cfg),
      .peq_coef_write_o (peq_coef_write),
      .peq_swap_o       (peq_swap),
      .fe_status_i      (fe_status),
      .peq_status_i     (peq_status),
      .timing_status_i  (timing_status),
      .frame_status_i   (frame_status),
      .outbuf_status_i  (outbuf_status),
      .peq_shadow_coef_i(peq_shadow_coef),
      .peq_active_coef_i(peq_active_coef),
      .posteq_coef_i    (posteq_coef),
      .irq_o            (core_irq)
  );

  // beams
  for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
    // quality monitor taps, left open until the monitor is built
    /* verilator lint_off UNUSEDSIGNAL */
    phase_error_t phase_error;
    eq_sample_t   eq_sample;
    soft_bit_t    soft_bit;
    /* verilator lint_on UNUSEDSIGNAL */

    nrc_beam u_beam (
        .clk_i            (clk_i),
        .rst_ni           (core_rst_n),
        .enable_i         (beam_enable[b]),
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
        .fe_cfg_i         (fe_cfg),
        .fe_beam_cfg_i    (fe_beam_cfg[b]),
        .peq_cfg_i        (peq_cfg),
        .timing_cfg_i     (timing_cfg),
        .lms_cfg_i        (lms_cfg),
        .target_cfg_i     (target_cfg),
        .sova_cfg_i       (sova_cfg),
        .frame_cfg_i      (frame_cfg),
        .peq_coef_write_i (peq_coef_write[b]),
        .peq_swap_i       (peq_swap[b]),
        .fe_status_o      (fe_status[b]),
        .peq_status_o     (peq_status[b]),
        .timing_status_o  (timing_status[b]),
        .frame_status_o   (frame_status[b]),
        .outbuf_status_o  (outbuf_status[b]),
        .peq_shadow_coef_o(peq_shadow_coef[b]),
        .peq_active_coef_o(peq_active_coef[b]),
        .posteq_coef_o    (posteq_coef[b]),
        .phase_error_o    (phase_error),
        .eq_sample_o      (eq_sample),
        .soft_bit_o       (soft_bit)
    );
  end

  // pprot carries no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `NRC_ASSERT_KNOWN(a_irq_known, irq_o, pclk_i, bus_rst_n)
  `NRC_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, core_rst_n)

endmodule
