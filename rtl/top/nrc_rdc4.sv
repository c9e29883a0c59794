`include "nrc_assert.svh"

module nrc_rdc4
  import nrc_pkg::*;
#(
    localparam int unsigned NUM_BEAMS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic presetn_i,

    input logic [NUM_BEAMS-1:0][ADC_LANES-1:0][ADC_W-1:0] adc_i,
    output logic [NUM_BEAMS-1:0][GAIN_W-1:0] gain_code_o,
    output logic [NUM_BEAMS-1:0][OFFSET_W-1:0] offset_code_o,
    output logic [NUM_BEAMS-1:0][CUTOFF_W-1:0] cutoff_code_o,
    output logic [NUM_BEAMS-1:0] defect_o,

    output logic [NUM_BEAMS-1:0] m_axis_tvalid_o,
    input logic [NUM_BEAMS-1:0] m_axis_tready_i,
    output logic [NUM_BEAMS-1:0][TDATA_W-1:0] m_axis_tdata_o,
    output logic [NUM_BEAMS-1:0][TUSER_W-1:0] m_axis_tuser_o,
    output logic [NUM_BEAMS-1:0] m_axis_tlast_o,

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

  nrc_rdc_core #(
      .NUM_BEAMS(NUM_BEAMS)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pclk_i         (pclk_i),
      .presetn_i      (presetn_i),
      .adc_i          (adc_i),
      .gain_code_o    (gain_code_o),
      .offset_code_o  (offset_code_o),
      .cutoff_code_o  (cutoff_code_o),
      .defect_o       (defect_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

`ifndef SYNTHESIS
  // canceller control refused while the calibration sequencer owns it
  localparam int unsigned WINDOW_W = APB_ADDR_W - nrc_reg_pkg::WINDOW_SHIFT;

  logic [WINDOW_W-1:0] window;
  logic xtc_ctrl_access;

  assign window = paddr_i[APB_ADDR_W-1:nrc_reg_pkg::WINDOW_SHIFT];
  assign xtc_ctrl_access = psel_i && penable_i && pready_o && pwrite_i &&
      (paddr_i[nrc_reg_pkg::WINDOW_SHIFT-1:0] == nrc_reg_pkg::BEAM_XTC_CTRL) &&
      (window != '0) && (window <= WINDOW_W'(NUM_BEAMS));

  `NRC_COVER(c_xtc_ctrl_owned, xtc_ctrl_access && pslverr_o && rst_ni, pclk_i, presetn_i)
`endif

endmodule
