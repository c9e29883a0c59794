`timescale 1ps / 1ps

module tb_xtalk;
  import nrc_tb_pkg::*;

  localparam int unsigned ClkPeriod = 1666;
  localparam int unsigned PclkPeriod = 3 * ClkPeriod + 1;
  localparam int Beams = 4;
  localparam int XtcTaps = 5;

  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  logic [Beams-1:0] afe_run;
  longint unsigned cycle;
  longint unsigned max_cycles;

  logic [Beams-1:0][1:0][7:0] adc;
  logic [Beams-1:0][7:0] gain_code;
  logic [Beams-1:0][7:0] offset_code;
  logic [Beams-1:0][3:0] cutoff_code;
  logic [Beams-1:0] defect;
  logic [Beams-1:0] tvalid;
  logic [Beams-1:0] tready;
  logic [Beams-1:0][127:0] tdata;
  logic [Beams-1:0][4:0] tuser;
  logic [Beams-1:0] tlast;
  logic irq;

  nrc_apb_if apb (
      .pclk   (pclk),
      .presetn(presetn)
  );

  nrc_rdc4 u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pclk_i         (pclk),
      .presetn_i      (presetn),
      .adc_i          (adc),
      .gain_code_o    (gain_code),
      .offset_code_o  (offset_code),
      .cutoff_code_o  (cutoff_code),
      .defect_o       (defect),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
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

  // front end, stream and checker of each beam
  for (genvar b = 0; b < Beams; b++) begin : g_beam
    logic [1:0][7:0] afe_adc;

    nrc_axis_if u_axis (
        .clk  (clk),
        .rst_n(rst_n)
    );

    assign u_axis.tvalid = tvalid[b];
    assign u_axis.tdata  = tdata[b];
    assign u_axis.tuser  = tuser[b];
    assign u_axis.tlast  = tlast[b];
    assign tready[b]     = u_axis.tready;
    assign adc[b]        = afe_adc;

    nrc_afe_model u_afe (
        .clk        (clk),
        .run        (afe_run[b]),
        .gain_code  (gain_code[b]),
        .offset_code(offset_code[b]),
        .cutoff_code(cutoff_code[b]),
        .adc        (afe_adc)
    );

    nrc_axis_checker u_axis_checker (
        .clk   (clk),
        .rst_n (rst_n),
        .tvalid(tvalid[b]),
        .tready(tready[b]),
        .tdata (tdata[b]),
        .tuser (tuser[b]),
        .tlast (tlast[b])
    );
  end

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

  nrc_apb_driver bus;
  nrc_axis_sink sink[Beams];
  int log;

  string counter_names[] = '{
      "CNT_SYNC_FOUND",
      "CNT_SYNC_MISSED",
      "CNT_SLIPS",
      "CNT_DROPPED_BITS",
      "CNT_LOST_BEATS"
  };

  function automatic logic [15:0] beam_addr(int beam, string name, int index = 0);
    return 16'(reg_addr(name, index, beam));
  endfunction

  function automatic logic [15:0] tap_addr(int beam, int neighbour, int index);
    return beam_addr(beam, neighbour == 0 ? "XTC_TAP_LOWER" : "XTC_TAP_UPPER", index);
  endfunction

  function automatic bit has_neighbour(int beam, int neighbour);
    int other = neighbour == 0 ? beam - 1 : beam + 1;
    return other >= 0 && other < Beams;
  endfunction

  function automatic void afe_open(int beam, string path);
    case (beam)
      0: g_beam[0].u_afe.open_wave(path);
      1: g_beam[1].u_afe.open_wave(path);
      2: g_beam[2].u_afe.open_wave(path);
      default: g_beam[3].u_afe.open_wave(path);
    endcase
  endfunction

  function automatic bit afe_done();
    return g_beam[0].u_afe.exhausted && g_beam[1].u_afe.exhausted &&
        g_beam[2].u_afe.exhausted && g_beam[3].u_afe.exhausted;
  endfunction

  // pre-equalizer codes, one 10-bit value per line
  function automatic void read_taps(string path, ref logic [9:0] taps[$]);
    int fd = $fopen(path, "r");
    int value;
    if (fd == 0) $fatal(1, "cannot read taps file %s", path);
    while ($fscanf(fd, "%d", value) == 1) taps.push_back(10'(value));
    $fclose(fd);
    if (taps.size() == 0 || taps.size() > 33) $fatal(1, "%0d taps in %s", taps.size(), path);
  endfunction

  // canceller taps of every present neighbour, one log line per beam and neighbour
  task automatic log_canceller_taps();
    longint unsigned start = cycle;
    for (int b = 0; b < Beams; b++)
      for (int j = 0; j < 2; j++) begin
        string line;
        if (!has_neighbour(b, j)) continue;
        line = $sformatf("taps %0d %0d %0d", start, b, j);
        for (int m = 0; m < XtcTaps; m++) begin
          logic [31:0] value;
          bus.read_ok(tap_addr(b, j, m), value);
          line = {line, $sformatf(" %0d", int'($signed(value[15:0])))};
        end
        $fdisplay(log, "%s", line);
      end
  endtask

  initial begin
    bit mode;
    logic [31:0] sync_pattern;
    logic [31:0] xtc_ctrl;
    logic [3:0] cutoff;
    logic [9:0] taps[$];
    logic [5:0] last_status[Beams];
    longint unsigned tap_period;
    longint unsigned next_taps;

    mode = 1'(plusarg_int("mode", 0));
    cutoff = 4'(plusarg_int("cutoff", 15));
    tap_period = plusarg_int("tap_period", 2000);
    if (!$value$plusargs("sync=%h", sync_pattern)) sync_pattern = 32'hF000_FFF0;
    if (!$value$plusargs("xtc_ctrl=%h", xtc_ctrl)) $fatal(1, "no +xtc_ctrl given");
    read_taps(plusarg_string("taps", ""), taps);
    log = $fopen(plusarg_string("log", "xtalk.log"), "w");
    if (log == 0) $fatal(1, "cannot write the run log");

    rst_n   = 1'b1;
    presetn = 1'b1;
    afe_run = '0;
    bus     = new(apb);
    sink[0] = new(g_beam[0].u_axis);
    sink[1] = new(g_beam[1].u_axis);
    sink[2] = new(g_beam[2].u_axis);
    sink[3] = new(g_beam[3].u_axis);
    for (int b = 0; b < Beams; b++)
    sink[b].open_trace(plusarg_string($sformatf("beats%0d", b), $sformatf("beats%0d.trace", b)));
    bus.idle();
    fork
      sink[0].run();
      sink[1].run();
      sink[2].run();
      sink[3].run();
    join_none

    // resets
    #(ClkPeriod / 3);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (8) @(posedge clk);
    #(ClkPeriod / 3);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (16) @(posedge clk);

    // timing loop settings of the crosstalk channel, beams idle
    bus.write_ok(16'(reg_addr("CTRL")), 32'(mode));
    bus.write_ok(16'(reg_addr("SYNC_PATTERN")), sync_pattern);
    bus.write_ok(16'(reg_addr("FRAME_LEN")), 32'd64);
    bus.write_ok(16'(reg_addr("TIM_GAIN")), plusarg_int("tim_gain", 32'h0C09_0502));
    bus.write_ok(16'(reg_addr("TIM_LOCK")), plusarg_int("tim_lock", 32'h0D80_8006));
    bus.write_ok(16'(reg_addr("TIM_TRACK")), plusarg_int("tim_track", 32'h0080_0580));

    // one bank for the head, then the canceller of each beam
    for (int b = 0; b < Beams; b++) begin
      logic [31:0] skew;
      if (!$value$plusargs($sformatf("skew%0d=%%h", b), skew)) skew = '0;
      foreach (taps[k]) bus.write_ok(beam_addr(b, "PEQ_SHADOW", k), 32'(taps[k]));
      bus.write_ok(beam_addr(b, "PEQ_SWAP"), {20'h0, cutoff, 8'h01});
      bus.write_ok(beam_addr(b, "XTC_SKEW"), skew);
      bus.write_ok(beam_addr(b, "XTC_CTRL"), xtc_ctrl);
    end
    for (int b = 0; b < Beams; b++) begin
      logic [31:0] status;
      do bus.read_ok(beam_addr(b, "STATUS"), status); while (status[14]);
      foreach (taps[k]) begin
        logic [31:0] value;
        bus.read_ok(beam_addr(b, "PEQ_ACTIVE", k), value);
        if (value[9:0] !== taps[k])
          $fatal(1, "beam %0d PEQ_ACTIVE[%0d] reads %h, %h was written", b, k, value[9:0], taps[k]);
      end
      last_status[b] = '0;
    end

    // every beam enabled, then the waveforms
    bus.write_ok(16'(reg_addr("CTRL")), 32'h0000_0F00 | 32'(mode));
    for (int b = 0; b < Beams; b++) afe_open(b, plusarg_string($sformatf("wave%0d", b), ""));
    afe_run = '1;
    $fdisplay(log, "start %0d", cycle);

    // loop and sync state of every beam, logged on change, and the taps at a fixed period
    next_taps = cycle;
    while (!afe_done()) begin
      if (cycle >= next_taps) begin
        next_taps += tap_period;
        log_canceller_taps();
      end
      for (int b = 0; b < Beams; b++) begin
        logic [31:0] status;
        bus.read_ok(beam_addr(b, "STATUS"), status);
        if (status[5:0] != last_status[b])
          $fdisplay(log, "status %0d %0d %02h", cycle, b, status[5:0]);
        last_status[b] = status[5:0];
      end
    end
    repeat (600) @(posedge clk);
    log_canceller_taps();

    // framer counters
    for (int b = 0; b < Beams; b++) begin
      string line;
      line = $sformatf("counters %0d", b);
      foreach (counter_names[i]) begin
        logic [31:0] value;
        bus.read_ok(beam_addr(b, counter_names[i]), value);
        line = {line, $sformatf(" %s=%0d", counter_names[i], value)};
      end
      $fdisplay(log, "%s", line);
    end

    for (int b = 0; b < Beams; b++) sink[b].close_trace();
    $fdisplay(log, "end %0d", cycle);
    $fclose(log);
    $display("xtalk: %0d beats on beam 1, %0d cycles", sink[1].beats.size(), cycle);
    $finish;
  end

endmodule
