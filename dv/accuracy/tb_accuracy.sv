`timescale 1ps / 1ps

`include "nrc_tb_paths.svh"

module tb_accuracy;
  import nrc_tb_pkg::*;

  localparam int unsigned ClkPeriod = 1666;
  localparam int unsigned PclkPeriod = 3 * ClkPeriod + 1;

  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  logic afe_run;
  longint unsigned cycle;
  longint unsigned max_cycles;

  logic [1:0][7:0] adc;
  logic [7:0] gain_code;
  logic [7:0] offset_code;
  logic [3:0] cutoff_code;
  logic defect;
  logic irq;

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

  nrc_afe_model u_afe (
      .clk        (clk),
      .run        (afe_run),
      .gain_code  (gain_code),
      .offset_code(offset_code),
      .cutoff_code(cutoff_code),
      .adc        (adc)
  );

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
    clk  = 1'b0;
    pclk = 1'b0;
    fork
      forever #(ClkPeriod / 2) clk = ~clk;
      forever #(PclkPeriod / 2) pclk = ~pclk;
    join_none
  end

  initial begin
    cycle = 0;
    max_cycles = plusarg_int("max_cycles", 2000000);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) $fatal(1, "watchdog: %0d core cycles reached", max_cycles);
  end

  // optional adc and regs traces for a bit-true replay, in the formats of the top-level testbench
  int adc_trace;
  int regs_trace;

  initial begin
    string run_dir;
    adc_trace  = 0;
    regs_trace = 0;
    if ($value$plusargs("traces=%s", run_dir)) begin
      adc_trace  = $fopen({run_dir, "/adc.trace"}, "w");
      regs_trace = $fopen({run_dir, "/regs.trace"}, "w");
      if (adc_trace == 0 || regs_trace == 0) $fatal(1, "cannot write traces in %s", run_dir);
    end
  end

  always @(posedge clk) begin
    if (adc_trace != 0 && rst_n === 1'b1)
      $fdisplay(
          adc_trace,
          "%0d %0d %0d %0d %0d %0d %0d",
          cycle,
          int'($signed(
              adc[0]
          )),
          int'($signed(
              adc[1]
          )),
          gain_code,
          int'($signed(
              offset_code
          )),
          cutoff_code,
          defect
      );
  end

  // a write is logged in the cycle it was executed, once done_o shows it was not refused
  typedef struct {
    longint unsigned cycle;
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
  } access_rec_t;

  access_rec_t accesses[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) accesses.delete();
    else begin
      if (`NRC_TB_REGBANK(u_dut).access_i === 1'b1) begin
        access_rec_t entry;
        logic [3:0] strobes;
        strobes = `NRC_TB_REGBANK(u_dut).strb_i;
        entry.cycle = cycle;
        entry.write = `NRC_TB_REGBANK(u_dut).write_i;
        entry.addr = 16'(`NRC_TB_REGBANK(u_dut).addr_i);
        entry.data =
        `NRC_TB_REGBANK(u_dut).wdata_i
        & {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
        accesses.push_back(entry);
      end
      if (`NRC_TB_REGBANK(u_dut).done_o === 1'b1 && accesses.size() > 0) begin
        access_rec_t entry;
        entry = accesses.pop_front();
        if (regs_trace != 0 && entry.write && `NRC_TB_REGBANK(u_dut).error_o !== 1'b1)
          $fdisplay(regs_trace, "%0d %04h %08h", entry.cycle, entry.addr, entry.data);
      end
    end
  end

  nrc_apb_driver bus;
  nrc_axis_sink  sink;

  task automatic write_reg(string name, logic [31:0] data, int index = 0, int beam = -1);
    bus.write_ok(16'(reg_addr(name, index, beam)), data);
  endtask

  // pre-equalizer taps, one 10-bit code per line
  function automatic void read_taps(string path, ref logic [9:0] taps[$]);
    int fd = $fopen(path, "r");
    int value;
    if (fd == 0) $fatal(1, "cannot read taps file %s", path);
    while ($fscanf(fd, "%d", value) == 1) taps.push_back(10'(value));
    $fclose(fd);
    if (taps.size() == 0 || taps.size() > 33) $fatal(1, "%0d taps in %s", taps.size(), path);
  endfunction

  initial begin
    bit mode;
    logic [31:0] sync_pattern;
    logic [3:0] cutoff;
    logic [9:0] taps[$];
    string beats_path;

    mode   = 1'(plusarg_int("mode", 0));
    cutoff = 4'(plusarg_int("cutoff", 15));
    if (!$value$plusargs("sync=%h", sync_pattern)) sync_pattern = 32'hF000_FFF0;
    if (!$value$plusargs("beats=%s", beats_path)) $fatal(1, "no +beats given");
    if (u_afe.wave == 0) $fatal(1, "no +wave given");
    read_taps(plusarg_string("taps", ""), taps);

    rst_n   = 1'b1;
    presetn = 1'b1;
    afe_run = 1'b0;
    bus     = new(apb);
    sink    = new(axis);
    sink.open_trace(beats_path);
    bus.idle();
    fork
      sink.run();
    join_none

    // resets
    #(ClkPeriod / 3);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (8) @(posedge clk);

    // release between edges, so the first trace row and the core agree on the first cycle
    #(ClkPeriod / 3);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (16) @(posedge clk);

    // read set-up of the top-level tests, with the designed taps
    write_reg("CTRL", 32'h0000_0000 | mode);
    write_reg("SYNC_PATTERN", sync_pattern);
    write_reg("FRAME_LEN", 32'd64);
    foreach (taps[k]) write_reg("PEQ_SHADOW", 32'(taps[k]), k, 0);
    write_reg("PEQ_SWAP", {20'h0, cutoff, 8'h01}, 0, 0);
    repeat (4) @(posedge clk);
    write_reg("CTRL", 32'h0000_0100 | mode);
    afe_run = 1'b1;

    // active bank after the swap
    repeat (200) @(posedge clk);
    foreach (taps[k]) begin
      logic [31:0] value;
      bus.read_ok(16'(reg_addr("PEQ_ACTIVE", k, 0)), value);
      if (value[9:0] !== taps[k])
        $fatal(1, "PEQ_ACTIVE[%0d] reads %h, %h was written", k, value[9:0], taps[k]);
    end

    wait (u_afe.exhausted);
    repeat (600) @(posedge clk);
    sink.close_trace();
    if (adc_trace != 0) $fclose(adc_trace);
    if (regs_trace != 0) $fclose(regs_trace);
    $display("accuracy: %0d wave lines, %0d beats, cutoff code %0d", u_afe.lines,
             sink.beats.size(), cutoff_code);
    $finish;
  end

endmodule
