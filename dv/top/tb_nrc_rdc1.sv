`timescale 1ps / 1ps

`include "nrc_tb_paths.svh"

module tb_nrc_rdc1;
  import nrc_tb_pkg::*;

  localparam int unsigned ClkPeriod = 1666;

  // clocks and resets
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  int unsigned pclk_period;
  longint unsigned cycle;
  longint unsigned max_cycles;
  bit twin_enable;
  logic twin_clk;
  logic twin_pclk;

  // dut ports
  logic [1:0][7:0] adc;
  logic [1:0][7:0] twin_adc;
  logic [7:0] gain_code;
  logic [7:0] offset_code;
  logic [3:0] cutoff_code;
  logic defect;
  logic irq;
  logic afe_run;

  // twin outputs, compared only through the timing observation point
  logic [7:0] twin_gain_code;
  logic [7:0] twin_offset_code;
  logic [3:0] twin_cutoff_code;
  logic twin_defect;
  logic twin_tvalid;
  logic [127:0] twin_tdata;
  logic [4:0] twin_tuser;
  logic twin_tlast;
  logic [31:0] twin_prdata;
  logic twin_pready;
  logic twin_pslverr;
  logic twin_irq;

  // perturbation of one twin sample
  longint unsigned perturb_cycle;
  int perturb_lane;

  nrc_apb_if apb (
      .pclk   (pclk),
      .presetn(presetn)
  );
  nrc_axis_if axis (
      .clk  (clk),
      .rst_n(rst_n)
  );

  nrc_rdc1 u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pclk_i         (pclk),
      .presetn_i      (presetn),
      .adc_i          (adc),
      .gain_code_o    (gain_code),
      .offset_code_o  (offset_code),
      .cutoff_code_o  (cutoff_code),
      .defect_o       (defect),
      .m_axis_tvalid_o(axis.tvalid),
      .m_axis_tready_i(axis.tready),
      .m_axis_tdata_o (axis.tdata),
      .m_axis_tuser_o (axis.tuser),
      .m_axis_tlast_o (axis.tlast),
      .psel_i         (apb.psel),
      .penable_i      (apb.penable),
      .pwrite_i       (apb.pwrite),
      .paddr_i        (apb.paddr),
      .pwdata_i       (apb.pwdata),
      .pstrb_i        (apb.pstrb),
      .pprot_i        (apb.pprot),
      .prdata_o       (apb.prdata),
      .pready_o       (apb.pready),
      .pslverr_o      (apb.pslverr),
      .irq_o          (irq)
  );

  // the twin stays unclocked unless a test needs it
  assign twin_clk  = clk & twin_enable;
  assign twin_pclk = pclk & twin_enable;

  nrc_rdc1 u_twin (
      .clk_i          (twin_clk),
      .rst_ni         (rst_n),
      .pclk_i         (twin_pclk),
      .presetn_i      (presetn),
      .adc_i          (twin_adc),
      .gain_code_o    (twin_gain_code),
      .offset_code_o  (twin_offset_code),
      .cutoff_code_o  (twin_cutoff_code),
      .defect_o       (twin_defect),
      .m_axis_tvalid_o(twin_tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (twin_tdata),
      .m_axis_tuser_o (twin_tuser),
      .m_axis_tlast_o (twin_tlast),
      .psel_i         (apb.psel),
      .penable_i      (apb.penable),
      .pwrite_i       (apb.pwrite),
      .paddr_i        (apb.paddr),
      .pwdata_i       (apb.pwdata),
      .pstrb_i        (apb.pstrb),
      .pprot_i        (apb.pprot),
      .prdata_o       (twin_prdata),
      .pready_o       (twin_pready),
      .pslverr_o      (twin_pslverr),
      .irq_o          (twin_irq)
  );

  nrc_afe_model u_afe (
      .clk        (clk),
      .run        (afe_run),
      .gain_code  (gain_code),
      .offset_code(offset_code),
      .cutoff_code(cutoff_code),
      .adc        (adc)
  );

  always_comb begin
    twin_adc = adc;
    if (cycle == perturb_cycle) twin_adc[perturb_lane] = adc[perturb_lane][7] ? 8'sd100 : -8'sd100;
  end

  nrc_axis_checker u_axis_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(axis.tvalid),
      .tready(axis.tready),
      .tdata (axis.tdata),
      .tuser (axis.tuser),
      .tlast (axis.tlast)
  );

  // clocks
  initial begin
    real ratio = plusarg_real("pclk_ratio", 3.0);
    pclk_period = int'(real'(ClkPeriod) * ratio);
    if (pclk_period < 200) pclk_period = 200;
    pclk_period += pclk_period % 2;
    twin_enable = 1'b0;
    clk = 1'b0;
    pclk = 1'b0;
    fork
      forever #(ClkPeriod / 2) clk = ~clk;
      begin
        #($urandom_range(pclk_period - 1) + 1);
        forever #(pclk_period / 2) pclk = ~pclk;
      end
    join_none
  end

  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  initial begin
    cycle = 0;
    max_cycles = plusarg_int("max_cycles", 200000);
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("watchdog: %0d core cycles reached", max_cycles);
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // adc trace
  int adc_trace;
  initial adc_trace = 0;

  always @(posedge clk) begin
    if (adc_trace != 0 && rst_n === 1'b1)
      $fdisplay(
          adc_trace,
          "%0d %0d %0d %0d %0d %0d %0d",
          cycle,
          $signed(
              adc[0]
          ),
          $signed(
              adc[1]
          ),
          gain_code,
          $signed(
              offset_code
          ),
          cutoff_code,
          defect
      );
  end

  // regs trace from the register write port of the core
  int regs_trace;
  bit regs_trace_missing;
  initial regs_trace = 0;

`ifndef NRC_TB_REG_WRITE
  initial regs_trace_missing = 1'b1;
`else
  initial regs_trace_missing = 1'b0;
  always @(posedge clk) begin
    if (regs_trace != 0 && rst_n === 1'b1 && `NRC_TB_REG_WRITE(u_dut) === 1'b1)
      $fdisplay(
          regs_trace, "%0d %04h %08h", cycle, `NRC_TB_REG_ADDR(u_dut), `NRC_TB_REG_DATA(u_dut)
      );
  end
`endif

  nrc_apb_driver bus;
  nrc_axis_sink sink;
  string test_name;
  string run_dir;
  string root_dir;
  int unsigned failures;

  `include "nrc_tb_tests.svh"

  initial begin
    rst_n = 1'b1;
    presetn = 1'b1;
    afe_run = 1'b0;
    perturb_cycle = '1;
    perturb_lane = 0;
    failures = 0;
    bus = new(apb);
    sink = new(axis);
    bus.idle();
    root_dir = plusarg_string("root", ".");
    run_dir  = plusarg_string("rundir", ".");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    fork
      sink.run();
    join_none
    run_test(test_name);
    finish_test();
  end

endmodule
