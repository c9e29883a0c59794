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
  logic [1:0][7:0] afe_adc;
  logic [1:0][7:0] afe_adc_q;
  bit adc_lookahead;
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
  logic [7:0] perturb_value;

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

  // the netlist runs without the twin, whose tests need the rtl probes
`ifndef NRC_TB_GATE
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
`endif

  nrc_afe_model u_afe (
      .clk        (clk),
      .run        (afe_run),
      .gain_code  (gain_code),
      .offset_code(offset_code),
      .cutoff_code(cutoff_code),
      .adc        (afe_adc)
  );

  // The latency tests delay the afe output by one cycle, so the testbench knows the pair that
  // follows the one on adc_i. They shorten the afe code latency by one cycle to keep the loop.
  always @(posedge clk) afe_adc_q <= afe_adc;
  assign adc = adc_lookahead ? afe_adc_q : afe_adc;

  always_comb begin
    twin_adc = adc;
    if (cycle == perturb_cycle) twin_adc[perturb_lane] = perturb_value;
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

  // clocks; the twin clocks are set in the same step as their masters to avoid a race
  // with the registers of the testbench, and stay low unless a test needs the twin
  initial begin
    real ratio = plusarg_real("pclk_ratio", 3.0);
    pclk_period = int'(real'(ClkPeriod) * ratio);
    if (pclk_period < 200) pclk_period = 200;
    pclk_period += pclk_period % 2;
    twin_enable = 1'b0;
    clk = 1'b0;
    pclk = 1'b0;
    twin_clk = 1'b0;
    twin_pclk = 1'b0;
    fork
      forever begin
        #(ClkPeriod / 2);
        clk = ~clk;
        twin_clk = clk & twin_enable;
      end
      begin
        #($urandom_range(pclk_period - 1) + 1);
        forever begin
          #(pclk_period / 2);
          pclk = ~pclk;
          twin_pclk = pclk & twin_enable;
        end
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

  // adc and tready traces, one row per core cycle
  int adc_trace;
  int ready_trace;
  initial adc_trace = 0;
  initial ready_trace = 0;

  always @(posedge clk) begin
    int lane0;
    int lane1;
    int offset;
    lane0  = int'($signed(adc[0]));
    lane1  = int'($signed(adc[1]));
    offset = int'($signed(offset_code));
    if (ready_trace != 0 && rst_n === 1'b1) $fdisplay(ready_trace, "%0d %0d", cycle, axis.tready);
    if (adc_trace != 0 && rst_n === 1'b1)
      $fdisplay(
          adc_trace,
          "%0d %0d %0d %0d %0d %0d %0d",
          cycle,
          lane0,
          lane1,
          gain_code,
          offset,
          cutoff_code,
          defect
      );
  end

  // regs trace: a write is logged with its strobes in the cycle it was executed, once done_o
  // two cycles later shows that it was not refused
  typedef struct {
    longint unsigned cycle;
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
  } access_rec_t;

  int regs_trace;
  access_rec_t accesses[$];
  initial regs_trace = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) accesses.delete();
    else begin
      if (`NRC_TB_REGBANK_PORT(u_dut, access_i) === 1'b1) begin
        access_rec_t entry;
        entry.cycle = cycle;
        entry.write = `NRC_TB_REGBANK_PORT(u_dut, write_i);
        entry.addr  = 16'(`NRC_TB_REGBANK_PORT(u_dut, addr_i));
        entry.data  = `NRC_TB_REGBANK_PORT(u_dut, wdata_i);
        entry.strb  = `NRC_TB_REGBANK_PORT(u_dut, strb_i);
        accesses.push_back(entry);
      end
      if (`NRC_TB_REGBANK_PORT(u_dut, done_o) === 1'b1 && accesses.size() > 0) begin
        access_rec_t entry;
        entry = accesses.pop_front();
        if (regs_trace != 0 && entry.write && `NRC_TB_REGBANK_PORT(u_dut, error_o) !== 1'b1)
          $fdisplay(
              regs_trace, "%0d %04h %08h %1h", entry.cycle, entry.addr, entry.data, entry.strb
          );
      end
    end
  end

  nrc_apb_driver bus;
  nrc_axis_sink sink;
  string test_name;
  string run_dir;
  string root_dir;
  int unsigned failures;

  `include "nrc_tb_recovery.svh"
  `include "nrc_tb_tests.svh"

  initial begin
    rst_n = 1'b1;
    presetn = 1'b1;
    afe_run = 1'b0;
    perturb_cycle = '1;
    perturb_lane = 0;
    perturb_value = 8'd0;
    adc_lookahead = 1'b0;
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
