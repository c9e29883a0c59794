`timescale 1ps / 1ps

module tb_top4;
  import nrc_tb_pkg::*;

  localparam int unsigned ClkPeriod = 1666;
  localparam int Beams = 4;
  localparam logic [31:0] SyncPattern = 32'hF000_FFF0;
  localparam int unsigned DetectLatency = 82;
  localparam int unsigned FramerDelay = 47;
  localparam logic [7:0] GainInit = 8'd128;
  localparam logic [7:0] OffsetInit = 8'd0;

  // clocks and resets
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  int unsigned pclk_period;
  longint unsigned cycle;
  longint unsigned max_cycles;

  // dut ports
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
  logic [Beams-1:0] afe_run;

  // The stream checkers skip the first clock edge of the power-on reset. A reset synchronizer
  // that starts at 0 from random initial state gives its flops no reset edge, so in simulation
  // they clear only at that clock edge.
  logic power_on_edge;

  initial begin
    power_on_edge = 1'b1;
    @(negedge rst_n);
    @(posedge clk);
    #1 power_on_edge = 1'b0;
  end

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

  // one afe, stream interface and checker per beam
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
        .rst_n (rst_n | power_on_edge),
        .tvalid(tvalid[b]),
        .tready(tready[b]),
        .tdata (tdata[b]),
        .tuser (tuser[b]),
        .tlast (tlast[b])
    );
  end

  // clocks
  initial begin
    real ratio;
    ratio = plusarg_real("pclk_ratio", 3.0);
    pclk_period = int'(real'(ClkPeriod) * ratio);
    if (pclk_period < 200) pclk_period = 200;
    pclk_period += pclk_period % 2;
    clk  = 1'b0;
    pclk = 1'b0;
    fork
      forever #(ClkPeriod / 2) clk = ~clk;
      begin
        #($urandom_range(pclk_period - 1) + 1);
        forever #(pclk_period / 2) pclk = ~pclk;
      end
    join_none
  end

  // watchdog
  initial begin
    cycle = 0;
    max_cycles = plusarg_int("max_cycles", 200000);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("watchdog: %0d core cycles reached", max_cycles);
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  // adc and tready traces of every beam, one row per core cycle
  int adc_trace  [Beams];
  int ready_trace[Beams];
  int regs_trace;

  initial begin
    regs_trace = 0;
    for (int b = 0; b < Beams; b++) begin
      adc_trace[b]   = 0;
      ready_trace[b] = 0;
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < Beams; b++) begin
      int lane0;
      int lane1;
      int offset;
      lane0  = int'($signed(adc[b][0]));
      lane1  = int'($signed(adc[b][1]));
      offset = int'($signed(offset_code[b]));
      if (rst_n === 1'b1 && ready_trace[b] != 0)
        $fdisplay(ready_trace[b], "%0d %0d", cycle, tready[b]);
      if (rst_n === 1'b1 && adc_trace[b] != 0)
        $fdisplay(
            adc_trace[b],
            "%0d %0d %0d %0d %0d %0d %0d",
            cycle,
            lane0,
            lane1,
            gain_code[b],
            offset,
            cutoff_code[b],
            defect[b]
        );
    end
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

  access_rec_t accesses[$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) accesses.delete();
    else begin
      if (u_dut.u_core.u_regbank.access_i === 1'b1) begin
        access_rec_t entry;
        entry.cycle = cycle;
        entry.write = u_dut.u_core.u_regbank.write_i;
        entry.addr  = 16'(u_dut.u_core.u_regbank.addr_i);
        entry.data  = u_dut.u_core.u_regbank.wdata_i;
        entry.strb  = u_dut.u_core.u_regbank.strb_i;
        accesses.push_back(entry);
      end
      if (u_dut.u_core.u_regbank.done_o === 1'b1 && accesses.size() > 0) begin
        access_rec_t entry;
        entry = accesses.pop_front();
        if (regs_trace != 0 && entry.write && u_dut.u_core.u_regbank.error_o !== 1'b1)
          $fdisplay(
              regs_trace, "%0d %04h %08h %1h", entry.cycle, entry.addr, entry.data, entry.strb
          );
      end
    end
  end

  nrc_apb_driver bus;
  nrc_axis_sink sink[Beams];
  string test_name;
  string run_dir;
  string root_dir;
  int unsigned seed;
  int unsigned failures;
  int unsigned frame_beats;

  function automatic void fail(string text);
    failures++;
    $display("[%0t] ERROR: %s", $time, text);
  endfunction

  task automatic finish_test();
    if (failures != 0) begin
      $error("%0d check failures", failures);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic core_clocks(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic bus_clocks(int unsigned count);
    repeat (count) @(posedge pclk);
  endtask

  task automatic power_on();
    rst_n   = 1'b1;
    presetn = 1'b1;
    #(ClkPeriod / 3);
    rst_n   = 1'b0;
    presetn = 1'b0;
    core_clocks(8);
    bus_clocks(3);
    fork
      #($urandom_range(ClkPeriod - 1)) rst_n = 1'b1;
      #($urandom_range(pclk_period - 1)) presetn = 1'b1;
    join
    core_clocks(8);
    bus_clocks(6);
  endtask

  // traces for the bit-true replay, opened before the power-on reset
  task automatic open_traces();
    regs_trace = $fopen({run_dir, "/regs.trace"}, "w");
    if (regs_trace == 0) $fatal(1, "cannot write traces in %s", run_dir);
    for (int b = 0; b < Beams; b++) begin
      adc_trace[b]   = $fopen($sformatf("%s/adc%0d.trace", run_dir, b), "w");
      ready_trace[b] = $fopen($sformatf("%s/ready%0d.trace", run_dir, b), "w");
      if (adc_trace[b] == 0 || ready_trace[b] == 0) $fatal(1, "cannot write traces in %s", run_dir);
      sink[b].open_trace($sformatf("%s/beats%0d.trace", run_dir, b));
    end
  endtask

  task automatic close_traces();
    if (regs_trace != 0) $fclose(regs_trace);
    regs_trace = 0;
    for (int b = 0; b < Beams; b++) begin
      if (adc_trace[b] != 0) $fclose(adc_trace[b]);
      if (ready_trace[b] != 0) $fclose(ready_trace[b]);
      adc_trace[b]   = 0;
      ready_trace[b] = 0;
      sink[b].close_trace();
    end
  endtask

  // new traces while the core is in reset, so that the replay starts from its reset state
  task automatic restart_traces();
    if (rst_n !== 1'b0) $fatal(1, "traces restarted outside a core reset");
    close_traces();
    open_traces();
  endtask

  // every beam of the traces replayed in the bit-true model; a silent beam, or one with its
  // framer off, must send no beat on either side
  task automatic bittrue_compare(logic [Beams-1:0] no_stream = '0, string options = "");
    string command;
    string silent = "";
    int status;
    if (!plusarg_int("compare", 1)) return;
    if (regs_trace == 0) $fatal(1, "bit-true compare without traces");
    close_traces();
    for (int b = 0; b < Beams; b++)
      if (no_stream[b]) silent = {silent, $sformatf(" --no-stream %0d", b)};
    command = $sformatf(
        {
          "python3 %s/dv/model/compare.py --beams %0d --regs %s/regs.trace",
          " --adc %s/adc{beam}.trace --beats %s/beats{beam}.trace --ready %s/ready{beam}.trace"
        },
        root_dir,
        Beams,
        run_dir,
        run_dir,
        run_dir,
        run_dir
    );
    command = {command, silent, options};
    $display("compare: %s", command);
    status = $system(command);
    if (status != 0)
      fail($sformatf("bit-true compare reported a mismatch or could not run (%0d)", status));
  endtask

  // afe access by beam index
  task automatic afe_open(int beam, string path);
    case (beam)
      0: g_beam[0].u_afe.open_wave(path);
      1: g_beam[1].u_afe.open_wave(path);
      2: g_beam[2].u_afe.open_wave(path);
      default: g_beam[3].u_afe.open_wave(path);
    endcase
  endtask

  task automatic afe_silence(int beam);
    case (beam)
      0: g_beam[0].u_afe.source = "off";
      1: g_beam[1].u_afe.source = "off";
      2: g_beam[2].u_afe.source = "off";
      default: g_beam[3].u_afe.source = "off";
    endcase
  endtask

  function automatic bit afe_exhausted(int beam);
    case (beam)
      0: return g_beam[0].u_afe.exhausted;
      1: return g_beam[1].u_afe.exhausted;
      2: return g_beam[2].u_afe.exhausted;
      default: return g_beam[3].u_afe.exhausted;
    endcase
  endfunction

  // register access
  function automatic logic [15:0] global_addr(string name, int index = 0);
    return 16'(reg_addr(name, index));
  endfunction

  function automatic logic [15:0] beam_addr(int beam, string name, int index = 0);
    return 16'(reg_addr(name, index, beam));
  endfunction

  task automatic write_reg(string name, logic [31:0] data, int index = 0);
    bus.write_ok(global_addr(name, index), data);
  endtask

  task automatic read_reg(string name, output logic [31:0] data, input int index = 0);
    bus.read_ok(global_addr(name, index), data);
  endtask

  task automatic write_beam(int beam, string name, logic [31:0] data, int index = 0);
    bus.write_ok(beam_addr(beam, name, index), data);
  endtask

  task automatic read_beam(int beam, string name, output logic [31:0] data, input int index = 0);
    bus.read_ok(beam_addr(beam, name, index), data);
  endtask

  task automatic expect_slverr_read(logic [15:0] addr);
    logic [31:0] data;
    apb_status_e status;
    bus.read(addr, data, status);
    if (status != APB_SLVERR || data !== '0)
      fail($sformatf(
           "read of %h ended %s with %h, expected PSLVERR and 0", addr, status.name(), data));
  endtask

  task automatic expect_slverr_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
    apb_status_e status;
    bus.write(addr, data, status, strb);
    if (status != APB_SLVERR)
      fail($sformatf("write of %h to %h ended %s, expected PSLVERR", data, addr, status.name()));
  endtask

  // beam window, live entries give their defined bits
  reg_desc_t beam_regs[$];

  task automatic build_beam_table();
    beam_regs.delete();
    beam_register_table(beam_regs);
  endtask

  // expected contents of the rw beam registers, per beam and table entry
  logic [31:0] rw_model[Beams][$];

  task automatic reset_rw_model();
    for (int b = 0; b < Beams; b++) begin
      rw_model[b].delete();
      foreach (beam_regs[i]) rw_model[b].push_back(beam_regs[i].reset);
    end
  endtask

  task automatic check_rw_model(string when);
    logic [31:0] value;
    for (int b = 0; b < Beams; b++) begin
      foreach (beam_regs[i]) begin
        if (beam_regs[i].access != ACC_RW) continue;
        read_beam(b, beam_regs[i].name, value, beam_regs[i].index);
        if (value !== rw_model[b][i])
          fail($sformatf(
               "%s: beam %0d %s[%0d] reads %h, expected %h",
               when,
               b,
               beam_regs[i].name,
               beam_regs[i].index,
               value,
               rw_model[b][i]
               ));
      end
    end
  endtask

  function automatic int entry_of(string name, int index = 0);
    foreach (beam_regs[i]) if (beam_regs[i].name == name && beam_regs[i].index == index) return i;
    $fatal(1, "no beam register %s[%0d]", name, index);
  endfunction

  // poll a status bit of one beam with a bound in core cycles
  task automatic wait_status(int beam, int bit_index, bit level, int unsigned limit,
                             output bit reached);
    logic [31:0] value;
    longint unsigned start = cycle;
    reached = 1'b0;
    while (cycle - start < limit) begin
      read_beam(beam, "STATUS", value);
      if (value[bit_index] == level) begin
        reached = 1'b1;
        return;
      end
      core_clocks(50);
    end
  endtask

  // regs4
  task automatic check_reset_values();
    logic [31:0] value;
    read_reg("ID", value);
    if (value !== 32'h4E52_4443) fail($sformatf("ID reads %h", value));
    read_reg("BUILD", value);
    if (value !== {8'h00, 8'(FramerDelay), 8'(DetectLatency), 8'h04})
      fail($sformatf(
           "BUILD reads %h, expected 4 beams, L = %0d, framer delay %0d",
           value,
           DetectLatency,
           FramerDelay
           ));
    read_reg("CTRL", value);
    if (value !== 32'h0) fail($sformatf("CTRL resets to %h, expected 0", value));
    read_reg("IRQ_STATUS", value);
    if (value !== 32'h0) fail($sformatf("IRQ_STATUS resets to %h", value));

    for (int b = 0; b < Beams; b++) begin
      foreach (beam_regs[i]) begin
        reg_desc_t entry = beam_regs[i];
        read_beam(b, entry.name, value, entry.index);
        if (entry.status) begin
          if ((value & ~entry.writable) != 0)
            fail($sformatf(
                 "beam %0d %s[%0d] reads %h, undefined bits set", b, entry.name, entry.index, value
                 ));
        end else if (value !== entry.reset) begin
          fail($sformatf(
               "beam %0d %s[%0d] resets to %h, expected %h",
               b,
               entry.name,
               entry.index,
               value,
               entry.reset
               ));
        end
      end
      read_beam(b, "STATUS", value);
      if (value[14:12] != 3'b000)
        fail($sformatf("beam %0d STATUS %h after reset, mode, bank or pending set", b, value));
      read_beam(b, "CODES", value);
      if (value[19:16] != 4'd8) fail($sformatf("beam %0d CODES %h after reset", b, value));
    end
  endtask

  // silence one beam until its defect starts, then walk its event and interrupt paths
  task automatic check_events(int beam);
    logic [31:0] value;
    logic [31:0] counts[Beams];
    bit reached;
    int other = (beam + 1) % Beams;

    for (int b = 0; b < Beams; b++) begin
      write_beam(b, "EVENT", 32'h3F);
      write_beam(b, "CNT_CLEAR", 32'h3F);
    end
    afe_run[beam] = 1'b0;
    wait_status(beam, 6, 1'b1, 6000, reached);
    if (!reached) begin
      fail($sformatf("beam %0d: no defect within 6,000 cycles of silence", beam));
      afe_run[beam] = 1'b1;
      return;
    end

    for (int b = 0; b < Beams; b++) begin
      read_beam(b, "EVENT", value);
      if (b == beam && value !== 32'h10)
        fail($sformatf("beam %0d: EVENT %h after a defect start, expected 0x10", b, value));
      if (b != beam && value !== 32'h0)
        fail($sformatf("beam %0d: EVENT %h while beam %0d has the defect", b, value, beam));
      read_beam(b, "CNT_DEFECTS", counts[b]);
      if (b == beam && counts[b] != 1)
        fail($sformatf("beam %0d: CNT_DEFECTS %0d after one defect", b, counts[b]));
      if (b != beam && counts[b] != 0)
        fail($sformatf("beam %0d: CNT_DEFECTS %0d while beam %0d has the defect", b, counts[b], beam
             ));
      read_beam(b, "STATUS", value);
      if (b != beam && value[6]) fail($sformatf("beam %0d: STATUS %h shows a defect", b, value));
    end
    if (defect !== Beams'(1 << beam))
      fail($sformatf("defect_o %b while only beam %0d is silent", defect, beam));

    // interrupt needs the enable, follows it both ways
    read_reg("IRQ_STATUS", value);
    bus_clocks(6);
    if (value !== 32'h0 || irq !== 1'b0)
      fail($sformatf("IRQ_STATUS %h irq %b with no event enabled", value, irq));
    write_beam(other, "EVENT_EN", 32'h10);
    bus_clocks(6);
    read_reg("IRQ_STATUS", value);
    if (value !== 32'h0 || irq !== 1'b0)
      fail($sformatf(
           "IRQ_STATUS %h irq %b with the event enabled in beam %0d only", value, irq, other));
    write_beam(other, "EVENT_EN", 32'h0);
    write_beam(beam, "EVENT_EN", 32'h10);
    core_clocks(2);
    bus_clocks(6);
    read_reg("IRQ_STATUS", value);
    if (value !== 32'(1 << beam) || irq !== 1'b1)
      fail($sformatf("IRQ_STATUS %h irq %b with beam %0d event enabled", value, irq, beam));
    write_beam(beam, "EVENT_EN", 32'h2F);
    core_clocks(2);
    bus_clocks(6);
    read_reg("IRQ_STATUS", value);
    if (value !== 32'h0 || irq !== 1'b0)
      fail($sformatf("IRQ_STATUS %h irq %b after disabling defect_start", value, irq));
    write_beam(beam, "EVENT_EN", 32'h10);

    // w1c only clears its own beam and its own bits
    write_beam(other, "EVENT", 32'h3F);
    write_beam(beam, "EVENT", 32'h2F);
    read_beam(beam, "EVENT", value);
    if (value !== 32'h10)
      fail($sformatf("beam %0d: EVENT %h after clearing other bits and beams", beam, value));
    write_beam(beam, "EVENT", 32'h10);
    read_beam(beam, "EVENT", value);
    if (value !== 32'h0) fail($sformatf("beam %0d: EVENT %h after W1C", beam, value));
    core_clocks(2);
    bus_clocks(6);
    read_reg("IRQ_STATUS", value);
    if (value !== 32'h0 || irq !== 1'b0)
      fail($sformatf("IRQ_STATUS %h irq %b after the event was cleared", value, irq));
    write_beam(beam, "EVENT_EN", 32'h0);

    // counter clear is per beam
    write_beam(other, "CNT_CLEAR", 32'h20);
    read_beam(beam, "CNT_DEFECTS", value);
    if (value != counts[beam])
      fail($sformatf("beam %0d: CNT_DEFECTS %0d after a clear in beam %0d", beam, value, other));
    write_beam(beam, "CNT_CLEAR", 32'h20);
    read_beam(beam, "CNT_DEFECTS", value);
    if (value != 0) fail($sformatf("beam %0d: CNT_DEFECTS %0d after CNT_CLEAR", beam, value));

    afe_run[beam] = 1'b1;
    wait_status(beam, 6, 1'b0, 8000, reached);
    if (!reached) fail($sformatf("beam %0d: defect still set 8,000 cycles after the signal", beam));
  endtask

  // rw registers with random data and strobes in every beam, then one model compare
  task automatic check_rw_access();
    apb_status_e status;
    logic [31:0] value;
    for (int b = 0; b < Beams; b++) begin
      foreach (beam_regs[i]) begin
        reg_desc_t entry = beam_regs[i];
        logic [31:0] data = $urandom;
        logic [3:0] strb = 4'($urandom);
        logic [31:0] byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        if (entry.access != ACC_RW) continue;

        // bit 0 of PEQ_SWAP would request a swap
        if (entry.name == "PEQ_SWAP") data[0] = 1'b0;
        bus.write(beam_addr(b, entry.name, entry.index), data, status, strb);
        if (status != APB_OKAY)
          fail($sformatf(
               "beam %0d: write to %s[%0d] ended %s", b, entry.name, entry.index, status.name()));
        rw_model[b][i] = ((rw_model[b][i] & ~byte_mask) | (data & byte_mask)) & entry.writable;
      end
    end
    check_rw_model("random rw");

    // one beam at a time: FE_INIT and a shadow coefficient
    for (int b = 0; b < Beams; b++) begin
      int k = $urandom_range(32);
      int fe_entry = entry_of("FE_INIT");
      int coef_entry = entry_of("PEQ_SHADOW", k);
      logic [31:0] fe_value = 32'($urandom) & 32'hFFFF;
      logic [31:0] coef_value = 32'($urandom) & 32'h3FF;
      write_beam(b, "FE_INIT", fe_value);
      write_beam(b, "PEQ_SHADOW", coef_value, k);
      rw_model[b][fe_entry]   = fe_value;
      rw_model[b][coef_entry] = coef_value;
      for (int r = 0; r < Beams; r++) begin
        read_beam(r, "FE_INIT", value);
        if (value !== rw_model[r][fe_entry])
          fail($sformatf(
               "beam %0d FE_INIT reads %h after a write to beam %0d, expected %h",
               r,
               value,
               b,
               rw_model[r][fe_entry]
               ));
        read_beam(r, "PEQ_SHADOW", value, k);
        if (value !== rw_model[r][coef_entry])
          fail($sformatf(
               "beam %0d PEQ_SHADOW[%0d] reads %h after a write to beam %0d, expected %h",
               r,
               k,
               value,
               b,
               rw_model[r][coef_entry]
               ));
      end
    end

    // ro and action registers
    for (int b = 0; b < Beams; b++) begin
      foreach (beam_regs[i]) begin
        reg_desc_t entry = beam_regs[i];
        logic [15:0] addr = beam_addr(b, entry.name, entry.index);
        case (entry.access)
          ACC_RO: begin
            expect_slverr_write(addr, $urandom, 4'($urandom));
            if (entry.name == "PEQ_ACTIVE") begin
              bus.read_ok(addr, value);
              if (value !== entry.reset)
                fail($sformatf(
                     "beam %0d PEQ_ACTIVE[%0d] changed to %h by a refused write",
                     b,
                     entry.index,
                     value
                     ));
            end
          end
          ACC_WO: begin
            bus.write_ok(addr, 32'h3F);
            bus.read_ok(addr, value);
            if (value !== 32'h0) fail($sformatf("beam %0d %s reads %h", b, entry.name, value));
          end
          ACC_W1C: begin
            bus.write_ok(addr, 32'h0);
            bus.read_ok(addr, value);
            if (value !== 32'h0) fail($sformatf("beam %0d EVENT reads %h", b, value));
          end
          default: ;
        endcase
      end
    end
  endtask

  // beam windows above the build, and holes inside the built ones
  task automatic check_unmapped();
    for (int window = 5; window < 16; window++) begin
      logic [15:0] base = 16'(window * 16'h1000);
      int k = $urandom_range(32);
      expect_slverr_read(base);
      expect_slverr_read(base + 16'h010);
      expect_slverr_read(base + 16'h200 + 16'(4 * k));
      expect_slverr_write(base + 16'h008, 32'h3F);
      expect_slverr_write(base + 16'h010, $urandom);
      expect_slverr_write(base + 16'h014, 32'h0000_0E00);
      expect_slverr_write(base + 16'h100 + 16'(4 * k), $urandom);
    end
    for (int b = 0; b < Beams; b++) begin
      logic [15:0] base = beam_addr(b, "STATUS");
      expect_slverr_read(base + 16'h038);
      expect_slverr_write(base + 16'h044, $urandom);
      expect_slverr_read(base + 16'h184);
      expect_slverr_write(base + 16'h184, $urandom);
      expect_slverr_read(base + 16'h32C);
      expect_slverr_read(base + 16'h800 + 16'(4 * $urandom_range(511)));
    end
    check_rw_model("after unmapped writes");
  endtask

  // the global mode reaches a beam only at that beam's own swap
  task automatic check_shared_mode();
    logic [31:0] value;
    bit reached;
    int swapped = 3;

    write_reg("CTRL", 32'h0000_FF01);
    read_reg("CTRL", value);
    if (value !== 32'h0000_0F01)
      fail($sformatf("CTRL reads %h after writing 0xFF01, expected 0x0F01", value));

    for (int b = 0; b < swapped; b++) begin
      write_beam(b, "PEQ_SWAP", {20'h0, 4'(b + 3), 8'h01});
      wait_status(b, 14, 1'b0, 2000, reached);
      if (!reached) fail($sformatf("beam %0d: swap still pending after 2,000 cycles", b));
    end
    core_clocks(20);

    for (int b = 0; b < Beams; b++) begin
      logic [3:0] code = b < swapped ? 4'(b + 3) : 4'd8;
      bit swap_done = b < swapped;
      read_beam(b, "STATUS", value);
      if (value[12] != swap_done || value[13] != swap_done)
        fail($sformatf(
             "beam %0d: STATUS %h, active mode and bank should be %0d", b, value, swap_done));
      read_beam(b, "CODES", value);
      if (value[19:16] != code || cutoff_code[b] != code)
        fail($sformatf(
             "beam %0d: cutoff %0d in CODES, %0d at the port, expected %0d",
             b,
             value[19:16],
             cutoff_code[b],
             code
             ));
      read_beam(b, "PEQ_SWAP", value);
      if (value !== {20'h0, code, 8'h00} && swap_done)
        fail($sformatf("beam %0d: PEQ_SWAP reads %h after the swap", b, value));

      // banks exchanged only in the beams that swapped
      for (int k = 0; k < 33; k++) begin
        int entry = entry_of("PEQ_SHADOW", k);
        logic [31:0] reset_coef = k == 0 ? 32'h100 : 32'h0;
        read_beam(b, "PEQ_ACTIVE", value, k);
        if (value !== (swap_done ? rw_model[b][entry] : reset_coef))
          fail($sformatf("beam %0d: PEQ_ACTIVE[%0d] reads %h", b, k, value));
        read_beam(b, "PEQ_SHADOW", value, k);
        if (value !== (swap_done ? reset_coef : rw_model[b][entry]))
          fail($sformatf("beam %0d: PEQ_SHADOW[%0d] reads %h", b, k, value));
      end
    end
  endtask

  task automatic test_regs4();
    afe_run = '1;
    open_traces();
    power_on();
    build_beam_table();
    reset_rw_model();
    check_reset_values();

    // no sync events from the prbs, so the event bits move only with the defects made here
    write_reg("FRAME_CTRL", 32'h0443_2000);
    write_reg("CTRL", 32'h0000_0F00);
    for (int b = 0; b < Beams; b++) check_events(b);
    check_rw_access();
    check_unmapped();
    check_shared_mode();

    // the beams run with their framers off from the enable on, so no beam may stream
    bittrue_compare('1);
  endtask

  // stream4
  task automatic make_channel(string case_name, int beam);
    string command;
    command = $sformatf(
        "python3 %s/dv/model/channel.py %s/dv/tests/cases/%s.json --out %s/beam%0d --seed %0d",
        root_dir,
        root_dir,
        case_name,
        run_dir,
        beam,
        seed + 101 * beam
    );
    $display("channel: %s", command);
    if ($system(command) != 0) $fatal(1, "channel model failed for beam %0d", beam);
  endtask

  // every beam enabled, 4x, the channel's sync mark
  task automatic configure_read(int unsigned beats);
    frame_beats = beats;
    write_reg("CTRL", 32'h0000_0000);
    write_reg("SYNC_PATTERN", SyncPattern);
    write_reg("FRAME_LEN", beats);
    for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h3F);
    write_reg("CTRL", 32'h0000_0F00);
  endtask

  task automatic start_beams(string case_name, logic [Beams-1:0] silent);
    for (int b = 0; b < Beams; b++) begin
      if (silent[b]) afe_silence(b);
      else begin
        make_channel(case_name, b);
        afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
      end
    end
    afe_run = '1;
  endtask

  task automatic wait_beams_end(logic [Beams-1:0] silent, int unsigned drain = 600);
    for (int b = 0; b < Beams; b++) while (!silent[b] && !afe_exhausted(b)) core_clocks(1);
    core_clocks(drain);
  endtask

  function automatic nrc_stream_checker check_stream(int beam);
    nrc_stream_checker frames = new(frame_beats);
    frames.check(sink[beam].beats);
    if (frames.failures != 0)
      fail($sformatf("beam %0d: %0d frame format failures", beam, frames.failures));
    $display(
        "beam %0d stream: %0d beats, %0d packets, %0d full, %0d truncated, %0d overflow, %0d slip, %0d unsynchronized",
        beam, sink[beam].beats.size(), frames.packets, frames.full_frames, frames.truncated,
        frames.overflows, frames.slips, frames.unsynced);
    return frames;
  endfunction

  function automatic nrc_ber_meter measure_against(int beam, int source, nrc_stream_checker frames);
    nrc_ber_meter meter = new();
    if (!meter.load($sformatf("%s/beam%0d.bits", run_dir, source))) begin
      fail($sformatf("transmitted bits of beam %0d not readable", source));
      return meter;
    end
    meter.measure(sink[beam].beats, frames.first_beat_of);
    return meter;
  endfunction

  // frames on a grid of N bits, counted from the first aligned one
  function automatic int grid_breaks(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                                     int first_frame = 0);
    int last = -1;
    int breaks = 0;
    int bits = frame_beats * 16;
    for (int f = first_frame; f < meter.frame_position.size(); f++) begin
      int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
          sink[beam].beats.size();
      bit slip = sink[beam].beats[frames.first_beat_of[f]].user[1];
      if (meter.frame_position[f] < 0 || stop - frames.first_beat_of[f] < frame_beats) continue;
      if (last >= 0 && !slip &&
          meter.frame_position[f] - meter.frame_position[last] != longint'(f - last) * bits) begin
        breaks++;
        $display("beam %0d grid: frame %0d at bit %0d, frame %0d at bit %0d", beam, f,
                 meter.frame_position[f], last, meter.frame_position[last]);
      end
      last = f;
    end
    return breaks;
  endfunction

  // every sync start of a source, from the channel model
  function automatic void read_syncs(int source, ref longint starts[$]);
    int fd = $fopen($sformatf("%s/beam%0d.sync", run_dir, source), "r");
    longint frame;
    longint start;
    longint stop;
    longint start_cycle;
    starts.delete();
    if (fd == 0) begin
      fail($sformatf("sync list of beam %0d not readable", source));
      return;
    end
    while ($fscanf(
        fd, "%d %d %d %d", frame, start, stop, start_cycle
    ) == 4)
    starts.push_back(start);
    $fclose(fd);
  endfunction

  // A full frame that fits its own source must sit far from every frame of another source.
  // Whole frames are compared, because every frame of every source opens with the same mark.
  task automatic check_foreign(int beam, int other, nrc_stream_checker frames, nrc_ber_meter own);
    nrc_ber_meter foreign = new();
    longint starts[$];
    int close_frames = 0;
    if (!foreign.load($sformatf("%s/beam%0d.bits", run_dir, other))) begin
      fail($sformatf("transmitted bits of beam %0d not readable", other));
      return;
    end
    read_syncs(other, starts);
    foreach (frames.first_beat_of[f]) begin
      int first = frames.first_beat_of[f];
      int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
          sink[beam].beats.size();
      int fewest = -1;
      int compared = 0;
      if (stop - first != int'(frame_beats) || own.frame_position[f] < 0) continue;
      foreach (starts[j]) begin
        int errors = 0;
        compared = 0;
        if (starts[j] + 16 * frame_beats > foreign.tx.size()) continue;
        for (int i = 0; i < 16 * int'(frame_beats); i++) begin
          logic [127:0] data = sink[beam].beats[first+i/16].data;
          if (data[112+i%16]) continue;
          compared++;
          if (byte'(data[i%16]) != foreign.tx[starts[j]+i]) errors++;
        end
        if (fewest < 0 || errors < fewest) fewest = errors;
      end
      if (fewest >= 0 && fewest * 8 <= compared) close_frames++;
    end
    if (close_frames != 0)
      fail($sformatf(
           "beam %0d: %0d frames within 1/8 of a frame of beam %0d", beam, close_frames, other));
  endtask

  // frame table for the log
  function automatic void print_frames(int beam, nrc_stream_checker frames, nrc_ber_meter meter);
    foreach (frames.first_beat_of[f]) begin
      int first = frames.first_beat_of[f];
      int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
          sink[beam].beats.size();
      $display("beam %0d frame %0d: cycle %0d, %0d beats, tuser %b, source bit %0d", beam, f,
               sink[beam].beats[first].cycle, stop - first, sink[beam].beats[first].user,
               f < meter.frame_position.size() ? meter.frame_position[f] : -1);
    end
  endfunction

  // a reading beam: clean frames of its own source only
  task automatic check_reading_beam(int beam, logic [Beams-1:0] silent, nrc_stream_checker frames,
                                    int unsigned min_frames);
    nrc_ber_meter meter;
    int first = -1;
    int unsigned failures_before = failures;
    if (frames.truncated != 0 || frames.overflows != 0)
      fail($sformatf("beam %0d: truncation or overflow with a free stream", beam));
    if (frames.full_frames < min_frames)
      fail($sformatf(
           "beam %0d: %0d full frames, expected at least %0d", beam, frames.full_frames, min_frames
           ));
    meter = measure_against(beam, beam, frames);
    $display("beam %0d ber: %0d errors in %0d bits, %0d erased, %0d frames aligned, %0d not", beam,
             meter.errors, meter.compared, meter.erased, meter.frames_aligned,
             meter.frames_unaligned);
    foreach (meter.frame_position[f]) if (meter.frame_position[f] >= 0 && first < 0) first = f;
    if (first < 0) fail($sformatf("beam %0d: no frame matches its own source", beam));
    else if (meter.frame_position[first] > 3000)
      fail($sformatf(
           "beam %0d: first frame at bit %0d, limit 3,000", beam, meter.frame_position[first]));

    // only the packet open when the source ended may miss
    if (meter.frames_unaligned > 1)
      fail($sformatf(
           "beam %0d: %0d frames do not match its own source", beam, meter.frames_unaligned));
    if (grid_breaks(beam, frames, meter) != 0)
      fail($sformatf("beam %0d: frames left the sync grid", beam));

    for (int other = 0; other < Beams; other++)
      if (other != beam && !silent[other]) check_foreign(beam, other, frames, meter);
    if (failures != failures_before || plusarg_int("frame_table", 0))
      print_frames(beam, frames, meter);
  endtask

  // a silent beam holds its init codes and flags the defect from warm-up on
  logic [Beams-1:0] code_watch;
  always @(posedge clk) begin
    for (int b = 0; b < Beams; b++) begin
      if (code_watch[b] && rst_n && (gain_code[b] !== GainInit || offset_code[b] !== OffsetInit))
        fail($sformatf(
             "beam %0d: codes %0d %0d while watched, expected %0d %0d",
             b,
             gain_code[b],
             $signed(
                 offset_code[b]
             ),
             GainInit,
             $signed(
                 OffsetInit
             )
             ));
    end
  end

  task automatic check_silent_beam(int beam);
    logic [31:0] value;
    int erased_beats = 0;
    if (defect[beam] !== 1'b1) fail($sformatf("silent beam %0d: defect_o low", beam));
    read_beam(beam, "STATUS", value);
    if (!value[6] || !value[7])
      fail($sformatf("silent beam %0d: STATUS %h without defect and dropout", beam, value));
    read_beam(beam, "EVENT", value);
    if (!value[4]) fail($sformatf("silent beam %0d: EVENT %h without defect_start", beam, value));
    read_beam(beam, "CNT_DEFECTS", value);
    if (value == 0) fail($sformatf("silent beam %0d: CNT_DEFECTS 0", beam));
    foreach (sink[beam].beats[i]) begin
      if (sink[beam].beats[i].data[127:112] !== 16'hFFFF ||
          sink[beam].beats[i].data[111:16] !== '0) begin
        fail($sformatf(
             "silent beam %0d: beat %0d carries unerased bits %h",
             beam,
             i,
             sink[beam].beats[i].data[127:112]
             ));
        break;
      end
      erased_beats++;
    end
    $display("silent beam %0d: %0d beats, all erased", beam, erased_beats);
  endtask

  // core reset alone while all four beams stream, with an access in the reset and one in the
  // first bus cycle after it; every beam must come back at its reset state and stream again
  task automatic test_reset_core4();
    nrc_stream_checker frames[Beams];
    nrc_ber_meter meter;
    int first_after[Beams];
    logic [31:0] value;
    apb_status_e status;
    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);
    start_beams("top4_reset", '0);
    core_clocks(plusarg_int("reset_at", 8000));
    for (int b = 0; b < Beams; b++)
      if (sink[b].beats.size() == 0) fail($sformatf("beam %0d: no beat before the reset", b));

    #($urandom_range(ClkPeriod - 1));
    rst_n = 1'b0;
    core_clocks(20);
    restart_traces();
    for (int b = 0; b < Beams; b++) begin
      first_after[b] = sink[b].beats.size();
      if (gain_code[b] !== GainInit || offset_code[b] !== OffsetInit || cutoff_code[b] !== 4'd8 ||
          defect[b] !== 1'b0 || tvalid[b] !== 1'b0)
        fail($sformatf("beam %0d: codes, defect or tvalid not at reset values in core reset", b));
    end
    bus.read(global_addr("SYNC_PATTERN"), value, status);
    if (status != APB_SLVERR || value !== '0)
      fail($sformatf("read in core reset ended %s with %h", status.name(), value));

    // the write meets the release and is either executed or refused
    @(posedge pclk);
    fork
      #($urandom_range(ClkPeriod - 1)) rst_n = 1'b1;
      bus.write(beam_addr(3, "EVENT_EN"), 32'h15, status);
    join
    read_beam(3, "EVENT_EN", value);
    $display("reset_core4: write at core reset release ended %s, EVENT_EN of beam 3 %h",
             status.name(), value);
    if (status == APB_OKAY && value !== 32'h15) fail("OKAY write at reset release not executed");
    if (status == APB_SLVERR && value !== 32'h0) fail("refused write at reset release executed");
    if (status != APB_OKAY && status != APB_SLVERR) fail("write at reset release did not complete");
    for (int b = 0; b < Beams - 1; b++) begin
      read_beam(b, "EVENT_EN", value);
      if (value !== 32'h0) fail($sformatf("beam %0d: EVENT_EN %h after core reset", b, value));
    end
    read_reg("SYNC_PATTERN", value);
    if (value !== 32'hFF1C_7C3C) fail($sformatf("SYNC_PATTERN %h after core reset", value));
    read_reg("FRAME_LEN", value);
    if (value !== 32'd64) fail($sformatf("FRAME_LEN %h after core reset", value));

    // every beam acquires again and frames its own source on one grid
    configure_read(32);
    wait_beams_end('0);
    for (int b = 0; b < Beams; b++) begin
      frames[b] = new(frame_beats);
      frames[b].check(sink[b].beats, first_after[b]);
      $display("beam %0d after the reset: %0d packets, %0d full, %0d truncated, %0d failures", b,
               frames[b].packets, frames[b].full_frames, frames[b].truncated, frames[b].failures);
      if (frames[b].failures != 0) fail($sformatf("beam %0d: frame format failures", b));
      if (frames[b].truncated != 0 || frames[b].overflows != 0)
        fail($sformatf("beam %0d: truncation or overflow after the reset", b));
      if (frames[b].full_frames < 4)
        fail($sformatf("beam %0d: %0d full frames after the reset", b, frames[b].full_frames));
      meter = measure_against(b, b, frames[b]);
      if (meter.frames_aligned < 4 || meter.frames_unaligned > 1)
        fail($sformatf(
             "beam %0d: %0d frames match its source and %0d do not after the reset",
             b,
             meter.frames_aligned,
             meter.frames_unaligned
             ));
      if (grid_breaks(b, frames[b], meter) != 0)
        fail($sformatf("beam %0d: frames left the sync grid after the reset", b));
    end
    bittrue_compare();
  endtask

  // outputs in a bus reset, from its second edge on, because a synchronizer that starts at 0
  // from random initial state clears its flops only at the first
  logic presetn_low_at_fall;
  logic bus_reset_edge_seen = 1'b0;
  always @(negedge pclk) presetn_low_at_fall = !presetn;

  always @(posedge pclk) begin
    if (!presetn) bus_reset_edge_seen <= 1'b1;
    if (!presetn && presetn_low_at_fall && bus_reset_edge_seen === 1'b1 &&
        (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.prdata !== '0 || irq !== 1'b0))
      fail($sformatf(
           "in bus reset: pready %b pslverr %b prdata %h irq %b",
           apb.pready,
           apb.pslverr,
           apb.prdata,
           irq
           ));
  end

  // writes until told to stop, an access in flight at a bus reset is abandoned
  bit traffic_stop;
  bit traffic_done;

  task automatic write_traffic(logic [15:0] addr, logic [31:0] mask);
    apb_status_e status;
    traffic_done = 1'b0;
    while (!traffic_stop) begin
      if (!presetn) begin
        wait (presetn || traffic_stop);
        continue;
      end
      bus.write(addr, $urandom & mask, status);
    end
    traffic_done = 1'b1;
  endtask

  // A bus reset of 2 to 6 bus clocks that stops the write traffic, then a read in the first bus
  // cycle after the release. The read waits for the core to confirm it is idle.
  task automatic bus_reset_read(logic [15:0] addr, output logic [31:0] value,
                                output apb_status_e status);
    #($urandom_range(pclk_period - 1));
    presetn = 1'b0;
    bus_clocks(2 + $urandom_range(4));
    traffic_stop = 1'b1;
    wait (traffic_done);
    @(posedge pclk);
    fork
      #($urandom_range(pclk_period - 1)) presetn = 1'b1;
      bus.read(addr, value, status);
    join
  endtask

  // bus reset alone while all four beams stream, with writes in flight and a read in the first
  // bus cycle after the release; the core keeps its registers, counters and streams
  task automatic test_reset_bus4();
    nrc_stream_checker frames[Beams];
    logic [31:0] sync_count[Beams];
    logic [31:0] value;
    apb_status_e status;
    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);
    for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h10 | b);
    start_beams("top4_reset", '0);
    core_clocks(plusarg_int("reset_at", 8000));
    for (int b = 0; b < Beams; b++) begin
      if (sink[b].beats.size() == 0) fail($sformatf("beam %0d: no beat before the reset", b));
      read_beam(b, "CNT_SYNC_FOUND", sync_count[b]);
    end

    traffic_stop = 1'b0;
    fork
      write_traffic(beam_addr(1, "FE_INIT"), 32'h3F);
    join_none
    bus_clocks($urandom_range(6));
    bus_reset_read(beam_addr(2, "EVENT_EN"), value, status);
    $display("reset_bus4: read at bus reset release ended %s with %h", status.name(), value);
    if (status != APB_OKAY || value !== 32'h12)
      fail($sformatf("read at bus reset release ended %s with %h", status.name(), value));

    // registers and counters of the core domain are kept
    for (int b = 0; b < Beams; b++) begin
      read_beam(b, "EVENT_EN", value);
      if (value !== (32'h10 | b))
        fail($sformatf("beam %0d: EVENT_EN %h after a bus reset alone", b, value));
      read_beam(b, "CNT_SYNC_FOUND", value);
      if (value < sync_count[b] || value == 0)
        fail($sformatf(
             "beam %0d: CNT_SYNC_FOUND %0d after the bus reset, %0d before", b, value, sync_count[b]
             ));
    end
    read_beam(1, "FE_INIT", value);
    $display("reset_bus4: FE_INIT of beam 1 %h", value);
    if (value !== 32'h80 && (value & ~32'h3F) !== 0)
      fail($sformatf("FE_INIT %h, neither the old value nor a written one", value));
    read_reg("CTRL", value);
    if (value !== 32'h0000_0F00) fail($sformatf("CTRL %h after a bus reset alone", value));
    read_reg("SYNC_PATTERN", value);
    if (value !== SyncPattern) fail($sformatf("SYNC_PATTERN %h after a bus reset alone", value));
    read_reg("FRAME_LEN", value);
    if (value !== 32'd32) fail($sformatf("FRAME_LEN %h after a bus reset alone", value));

    // the interrupt follows the kept events again
    read_reg("IRQ_STATUS", value);
    bus_clocks(4);
    core_clocks(2);
    $display("reset_bus4: IRQ_STATUS %h, irq %b", value, irq);
    if (value[Beams-1:0] != 0 && irq !== 1'b1)
      fail($sformatf("irq low with IRQ_STATUS %h after the bus reset", value));

    // the streams never noticed
    wait_beams_end('0);
    for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
    for (int b = 0; b < Beams; b++) begin
      check_reading_beam(b, '0, frames[b], 4);
      if (frames[b].slips != 0 || frames[b].unsynced != 0)
        fail($sformatf("beam %0d: slip or unsynchronized frame across the bus reset", b));
    end
    bittrue_compare();
  endtask

  task automatic test_stream4();
    logic [Beams-1:0] silent = 4'b0100;
    nrc_stream_checker frames[Beams];
    logic [31:0] value;
    afe_run = '0;
    open_traces();
    power_on();
    configure_read(plusarg_int("frame_beats", 32));

    // backpressure differs per beam
    sink[0].ready_percent = 100;
    sink[1].ready_percent = 60;
    sink[2].ready_percent = 80;
    sink[3].ready_percent = 45;
    start_beams("top4_stream", silent);
    code_watch = silent;
    wait_beams_end(silent);
    code_watch = '0;

    for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
    for (int b = 0; b < Beams; b++) begin
      if (silent[b]) check_silent_beam(b);
      else begin
        check_reading_beam(b, silent, frames[b], 4);
        if (defect[b] === 1'b1 && !afe_exhausted(b))
          fail($sformatf("beam %0d: defect_o high while reading", b));
        read_beam(b, "CNT_SYNC_FOUND", value);
        if (value == 0) fail($sformatf("beam %0d: CNT_SYNC_FOUND 0", b));
      end
    end
    bittrue_compare(silent);
  endtask

  // beam_enable4
  int unsigned disable_beat_count;
  longint unsigned disable_cycle;
  bit watch_disabled;
  int watched_beam;

  // a disabled beam keeps its init codes, no defect and a closed stream
  always @(posedge clk) begin
    if (watch_disabled && rst_n) begin
      if (gain_code[watched_beam] !== GainInit || offset_code[watched_beam] !== OffsetInit ||
          cutoff_code[watched_beam] !== 4'd8 || defect[watched_beam] !== 1'b0)
        fail($sformatf(
             "disabled beam %0d: codes %0d %0d %0d defect %b",
             watched_beam,
             gain_code[watched_beam],
             $signed(
                 offset_code[watched_beam]
             ),
             cutoff_code[watched_beam],
             defect[watched_beam]
             ));

      // the clear reaches the framer a few cycles after the write, so 64 cycles cover the
      // closing beat with tready held high
      if (tvalid[watched_beam] && tready[watched_beam] && cycle > disable_cycle + 64)
        fail($sformatf(
             "disabled beam %0d: beat accepted %0d cycles after the disable",
             watched_beam,
             cycle - disable_cycle
             ));
    end
  end

  task automatic test_beam_enable4();
    logic [Beams-1:0] silent = '0;
    int beam = plusarg_int("disable_beam", 1);
    nrc_stream_checker frames[Beams];
    logic [31:0] value;
    int unsigned closing;
    int unsigned reenable_beat;
    int unsigned packets_before;
    int unsigned disable_after;
    int length;

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(plusarg_int("frame_beats", 32));
    sink[beam].ready_percent = 100;
    for (int b = 0; b < Beams; b++) if (b != beam) sink[b].ready_percent = 50 + 15 * b;
    start_beams("top4_enable", silent);

    // disable in mid-frame once the beam has delivered frames
    disable_after = 3 * frame_beats + 1 + $urandom_range(frame_beats - 2);
    while (sink[beam].beats.size() < disable_after) core_clocks(1);
    core_clocks($urandom_range(31));
    packets_before = 0;
    foreach (sink[beam].beats[i]) if (sink[beam].beats[i].last) packets_before++;
    write_reg("CTRL", 32'h0000_0F00 & ~(32'h100 << beam));
    disable_cycle = cycle;
    $display("beam %0d disabled at cycle %0d", beam, disable_cycle);
    core_clocks(20);
    watched_beam   = beam;
    watch_disabled = 1'b1;
    core_clocks(64);
    disable_beat_count = sink[beam].beats.size();

    // registers stay accessible, the framer is back in search
    read_beam(beam, "FE_INIT", value);
    if (value !== 32'h0080) fail($sformatf("disabled beam %0d: FE_INIT reads %h", beam, value));
    read_beam(beam, "STATUS", value);
    if (value[5:4] != 2'd0)
      fail($sformatf("disabled beam %0d: sync state %0d, expected search", beam, value[5:4]));
    read_reg("CTRL", value);
    if (value !== (32'h0000_0F00 & ~(32'h100 << beam)))
      fail($sformatf("CTRL reads %h after disabling beam %0d", value, beam));

    // closing beat of the open frame
    if (disable_beat_count == 0 || !sink[beam].beats[disable_beat_count-1].last)
      fail($sformatf("beam %0d: stream left open after the disable", beam));
    else begin
      beat_rec_t last_beat = sink[beam].beats[disable_beat_count-1];
      closing = disable_beat_count - 1;
      length  = 0;
      for (int i = int'(closing); i >= 0; i--) begin
        length++;
        if (sink[beam].beats[i].user[0]) break;
      end
      $display("beam %0d: frame closed after %0d beats, tuser %b", beam, length, last_beat.user);
      if (!last_beat.data[127] || last_beat.data[111:106] != 0 || last_beat.data[15])
        fail($sformatf(
             "beam %0d: closing beat does not end with an erased bit (%h)", beam, last_beat.data));
      if (last_beat.user[3] != (length < int'(frame_beats)))
        fail($sformatf(
             "beam %0d: closing frame of %0d beats has truncated flag %b",
             beam,
             length,
             last_beat.user[3]
             ));
    end

    core_clocks(2000 + $urandom_range(500));
    if (sink[beam].beats.size() != disable_beat_count)
      fail($sformatf(
           "disabled beam %0d: %0d beats while disabled",
           beam,
           sink[beam].beats.size() - disable_beat_count
           ));
    watch_disabled = 1'b0;

    // enable again, the beam must find sync again on its own source
    reenable_beat  = sink[beam].beats.size();
    write_reg("CTRL", 32'h0000_0F00);
    $display("beam %0d enabled again at cycle %0d", beam, cycle);
    wait_beams_end(silent);

    for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
    for (int b = 0; b < Beams; b++) begin
      if (b != beam) check_reading_beam(b, silent, frames[b], 8);
    end

    begin
      nrc_ber_meter meter = measure_against(beam, beam, frames[beam]);
      int after = 0;
      int after_aligned = 0;
      int first_after = -1;
      if (frames[beam].overflows != 0) fail($sformatf("beam %0d: overflow", beam));
      if (frames[beam].truncated > 1)
        fail($sformatf(
             "beam %0d: %0d truncated frames, expected at most the closing one",
             beam,
             frames[beam].truncated
             ));
      foreach (frames[beam].first_beat_of[f]) begin
        if (frames[beam].first_beat_of[f] < int'(reenable_beat)) begin
          if (f < int'(packets_before) && meter.frame_position[f] < 0)
            fail($sformatf(
                 "beam %0d: frame %0d before the disable does not match its source", beam, f));
          continue;
        end
        after++;
        if (first_after < 0) first_after = f;
        if (meter.frame_position[f] >= 0) after_aligned++;
      end
      $display("beam %0d: %0d frames after the enable, %0d match its source", beam, after,
               after_aligned);
      if (after < 2 || after_aligned < after - 1)
        fail($sformatf(
             "beam %0d: %0d of %0d frames after the enable match its source",
             beam,
             after_aligned,
             after
             ));
      if (first_after >= 0 && sink[beam].beats[frames[beam].first_beat_of[first_after]].user[2:1] != 0)
        fail($sformatf("beam %0d: first frame after the enable flagged slip or unsynchronized", beam
             ));
      if (grid_breaks(beam, frames[beam], meter, first_after < 0 ? 0 : first_after) != 0)
        fail($sformatf("beam %0d: frames after the enable left the grid", beam));
    end
    bittrue_compare();
  endtask

  // calibration sequencer, monitor and preset table
  localparam logic [15:0] CalCtrlAddr = 16'h0100;
  localparam logic [15:0] CalStatusAddr = 16'h0104;
  localparam logic [15:0] CalTmoGainAddr = 16'h0108;
  localparam logic [15:0] CalTmoTimingAddr = 16'h010C;
  localparam logic [15:0] CalTmoLmsAddr = 16'h0110;
  localparam logic [15:0] CalSettleAddr = 16'h0114;
  localparam logic [15:0] CalSweepAddr = 16'h0118;
  localparam logic [15:0] CalResultAddr = 16'h0120;
  localparam logic [15:0] QmCtrlAddr = 16'h0140;
  localparam logic [15:0] QmStatusAddr = 16'h0144;
  localparam logic [15:0] QmJitterAddr = 16'h0148;
  localparam logic [15:0] PresetAddr = 16'h0800;
  localparam logic [31:0] FeCtrlReset = 32'h1860_8223;
  localparam logic [31:0] TimCtrlReset = 32'h0004_0003;
  localparam logic [31:0] LmsReset = 32'h0014_0401;
  localparam int PresetWords = 34;
  localparam int CalRetries = 2;

  function automatic logic [15:0] preset_addr(int preset, int word);
    return PresetAddr + 16'(16'h100 * preset) + (word == 33 ? 16'h90 : 16'(4 * word));
  endfunction

  function automatic logic [31:0] cal_ctrl(logic [7:0] mask, bit acquire, bit sweep);
    return {16'h0, mask, 4'h0, sweep, acquire, 2'b01};
  endfunction

  task automatic afe_scale(int beam, real scale);
    case (beam)
      0: g_beam[0].u_afe.amp_scale = scale;
      1: g_beam[1].u_afe.amp_scale = scale;
      2: g_beam[2].u_afe.amp_scale = scale;
      default: g_beam[3].u_afe.amp_scale = scale;
    endcase
  endtask

  task automatic expect_result(int beam, logic [31:0] expected);
    logic [31:0] value;
    bus.read_ok(CalResultAddr + 16'(4 * beam), value);
    if (value !== expected)
      fail($sformatf("CAL_RESULT[%0d] reads %h, expected %h", beam, value, expected));
  endtask

  // cal_acquire
  task automatic test_cal_acquire(string reset_kind);
    logic [31:0] status;
    logic [31:0] value;
    apb_status_e access;
    bit reset_done = 1'b0;
    longint unsigned channel_start;
    longint unsigned restart_bit = 0;
    longint unsigned data_start;
    longint unsigned run_end;
    int step;
    int last_step = 0;
    int steps_seen[$];
    nrc_stream_checker frames[Beams];

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(128);
    for (int b = 0; b < Beams; b++) begin
      make_channel({plusarg_string("cal_cases", "top4_cal"), b < 2 ? "_plus2" : "_minus2"}, b);
      afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
    end

    afe_run = '1;
    channel_start = cycle;
    data_start = cycle;
    bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));

    // follow the steps until busy falls
    forever begin
      bus.read_ok(CalStatusAddr, status);
      if (!status[0]) break;
      step = int'(status[6:4]);
      if (status[1]) fail($sformatf("CAL_STATUS %h: busy and done together", status));
      if (step < 1 || step > 5)
        fail($sformatf("CAL_STATUS %h: step %0d in acquisition", status, step));
      if (step < last_step) fail($sformatf("step went back from %0d to %0d", last_step, step));
      if (step != last_step) begin
        steps_seen.push_back(step);
        $display("cycle %0d, bit %0d: step %0d", cycle, (cycle - data_start) / 2, step);
      end
      last_step = step;

      // the sequencer runs in the core domain and must not notice a bus reset
      if (reset_kind == "bus" && !reset_done && step >= 2) begin
        reset_done = 1'b1;
        bus_reset_read(CalStatusAddr, value, access);
        $display("cycle %0d: CAL_STATUS %h read at bus reset release, %s", cycle, value,
                 access.name());
        if (access != APB_OKAY || value[2] || value[1:0] == 2'b00)
          fail($sformatf(
               "CAL_STATUS read at bus reset release ended %s with %h", access.name(), value));
      end

      // a core reset returns the sequencer and its results to reset, and the run is started again
      if (reset_kind == "core" && !reset_done && step >= 2) begin
        reset_done = 1'b1;
        #($urandom_range(ClkPeriod - 1));
        rst_n = 1'b0;
        core_clocks(20);
        restart_traces();
        bus.read(CalStatusAddr, value, access);
        if (access != APB_SLVERR || value !== '0)
          fail($sformatf("CAL_STATUS read in core reset ended %s with %h", access.name(), value));
        @(posedge pclk);
        fork
          #($urandom_range(ClkPeriod - 1)) rst_n = 1'b1;
          bus.read(CalStatusAddr, value, access);
        join
        $display("cycle %0d: CAL_STATUS %h read at core reset release, %s", cycle, value,
                 access.name());
        if ((access != APB_OKAY && access != APB_SLVERR) || value !== '0)
          fail($sformatf(
               "CAL_STATUS read at core reset release ended %s with %h", access.name(), value));
        bus.read_ok(CalStatusAddr, value);
        if (value !== '0) fail($sformatf("CAL_STATUS %h after core reset", value));
        bus.read_ok(CalCtrlAddr, value);
        if (value !== '0) fail($sformatf("CAL_CTRL %h after core reset", value));
        for (int b = 0; b < Beams; b++) expect_result(b, 32'h0);
        read_reg("CTRL", value);
        if (value !== 32'h0) fail($sformatf("CTRL %h after core reset", value));

        configure_read(128);
        data_start  = cycle;
        restart_bit = (data_start - channel_start) / 2;
        $display("cycle %0d, source bit %0d: acquisition started again", cycle, restart_bit);
        bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
        last_step = 0;
        steps_seen.delete();
        continue;
      end
      if (cycle - data_start > 6400) begin
        fail($sformatf("still busy %0d bits after the start", (cycle - data_start) / 2));
        break;
      end
    end
    run_end = cycle;
    $display("acquisition ended by bit %0d", (run_end - data_start) / 2);
    if (reset_kind != "" && !reset_done) fail("the acquisition ended before the reset");

    if (status[2:0] !== 3'b010 || status[15:4] !== '0)
      fail($sformatf("CAL_STATUS %h after the run, expected done without fail", status));
    if (steps_seen.size() == 0 || steps_seen[0] != 1 || steps_seen[$] != 5)
      fail($sformatf("steps seen %p, expected 1 first and 5 last", steps_seen));
    for (int b = 0; b < Beams; b++) begin
      expect_result(b, 32'h0);
      read_beam(b, "STATUS", value);
      $display("beam %0d STATUS %h after the run", b, value);
      if (value[3:0] !== 4'hF || value[5:4] !== 2'd1)
        fail($sformatf("beam %0d: STATUS %h, expected every lock bit and sync locked", b, value));
    end

    // first frame of every beam against its source
    wait_beams_end('0);
    for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
    for (int b = 0; b < Beams; b++) begin
      nrc_ber_meter meter = measure_against(b, b, frames[b]);
      int first = -1;
      foreach (meter.frame_position[f]) if (meter.frame_position[f] >= 0 && first < 0) first = f;
      if (first < 0) fail($sformatf("beam %0d: no frame matches its own source", b));
      else begin
        $display("beam %0d (%s2%%): first frame at source bit %0d, limit %0d", b,
                 b < 2 ? "+" : "-", meter.frame_position[first], restart_bit + 3000);
        if (meter.frame_position[first] > restart_bit + 3000)
          fail($sformatf("beam %0d: first frame at bit %0d", b, meter.frame_position[first]));
      end
      if (meter.frames_unaligned > 1)
        fail($sformatf("beam %0d: %0d frames do not match its source", b, meter.frames_unaligned));
    end
    bittrue_compare();
  endtask

  // cal_ownership
  logic [31:0] shadow_model[Beams][33];
  logic [31:0] preset_model[8][PresetWords];

  task automatic check_owned_readback(string when, logic [31:0] global_model[string],
                                      int swept_beam, bit restored = 1'b0);
    logic [31:0] value;
    foreach (global_model[name]) begin
      read_reg(name, value);
      if (value !== global_model[name])
        fail($sformatf("%s: %s reads %h, expected %h", when, name, value, global_model[name]));
    end
    for (int b = 0; b < Beams; b++) begin
      for (int k = 0; k < 33; k++) begin
        logic [31:0] expected = shadow_model[b][k];
        logic [31:0] active = k == 0 ? 32'h100 : 32'h0;
        if (b == swept_beam && restored) expected = preset_model[0][k];
        else if (b == swept_beam) begin
          expected = k == 0 ? 32'h100 : 32'h0;
          active   = preset_model[0][k];
        end
        read_beam(b, "PEQ_SHADOW", value, k);
        if (value !== expected)
          fail($sformatf(
               "%s: beam %0d PEQ_SHADOW[%0d] reads %h, expected %h", when, b, k, value, expected));
        read_beam(b, "PEQ_ACTIVE", value, k);
        if (value !== active)
          fail($sformatf(
               "%s: beam %0d PEQ_ACTIVE[%0d] reads %h, expected %h", when, b, k, value, active));
      end
      read_beam(b, "PEQ_SWAP", value);
      if (value !== {20'h0, 4'(b + 3), 8'h00})
        fail($sformatf("%s: beam %0d PEQ_SWAP reads %h", when, b, value));
      read_beam(b, "CODES", value);
      if (value[19:16] !== (b == swept_beam && !restored ? preset_model[0][33][3:0] : 4'd8))
        fail($sformatf("%s: beam %0d CODES %h, wrong cutoff", when, b, value));
    end
    for (int p = 0; p < 8; p++) begin
      for (int k = 0; k < PresetWords; k++) begin
        bus.read_ok(preset_addr(p, k), value);
        if (value !== preset_model[p][k])
          fail(
              $sformatf(
              "%s: preset %0d word %0d reads %h, expected %h", when, p, k, value, preset_model[p][k]
              ));
      end
    end
  endtask

  task automatic test_cal_ownership();
    logic [31:0] global_model[string];
    logic [31:0] status;
    logic [31:0] value;
    logic [7:0] codes_before[Beams];
    logic [7:0] offsets_before[Beams];
    apb_status_e bus_status;
    bit measuring = 1'b0;
    longint unsigned start_cycle;

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);

    // register values that differ from what the sequencer drives
    global_model["CTRL"] = 32'h0000_0700;
    global_model["FE_CTRL"] = FeCtrlReset & ~32'h3;
    global_model["TIM_CTRL"] = TimCtrlReset & ~32'h3;
    global_model["LMS"] = LmsReset & ~32'h1;
    global_model["QM_CTRL"] = 32'h0000_0F20;
    foreach (global_model[name]) write_reg(name, global_model[name]);
    for (int b = 0; b < Beams; b++) begin
      write_beam(b, "PEQ_SWAP", {20'h0, 4'(b + 3), 8'h00});
      for (int k = 0; k < 33; k++) begin
        shadow_model[b][k] = 32'($urandom) & 32'h3FF;
        write_beam(b, "PEQ_SHADOW", shadow_model[b][k], k);
      end
    end
    for (int p = 0; p < 8; p++) begin
      for (int k = 0; k < PresetWords; k++) begin
        preset_model[p][k] = 32'($urandom) & (k == 33 ? 32'hF : 32'h3FF);
        bus.write_ok(preset_addr(p, k), preset_model[p][k]);
      end
    end
    bus.write_ok(CalTmoLmsAddr, 32'hFFFF_0884);
    bus.write_ok(CalSweepAddr, 32'h0200_00FF);

    // abort while idle does nothing
    bus.write_ok(CalCtrlAddr, 32'h0000_0002);
    bus.read_ok(CalStatusAddr, status);
    if (status !== 32'h0) fail($sformatf("CAL_STATUS %h after an abort while idle", status));

    // sweep without acquisition, the first point's window is 2^15 crossings long
    afe_run = '1;
    start_cycle = cycle;
    bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b0, 1'b1));
    while (!measuring && cycle - start_cycle < 6000) begin
      bus.read_ok(CalStatusAddr, status);
      bus.read_ok(QmStatusAddr, value);
      measuring = status[0] && status[6:4] == 3'd6 && value[2];
    end
    if (!measuring) begin
      fail($sformatf("no measurement of the first point within 6000 cycles (CAL_STATUS %h)", status
           ));
      return;
    end
    $display("first measurement running at cycle %0d", cycle);
    for (int b = 0; b < Beams; b++)
      $display(
          "beam %0d while busy: gain %0d offset %0d cutoff %0d",
          b,
          gain_code[b],
          $signed(
              offset_code[b]
          ),
          cutoff_code[b]
      );

    // every owned register refuses a write
    expect_slverr_write(global_addr("CTRL"), 32'h0000_0F01);
    expect_slverr_write(global_addr("FE_CTRL"), FeCtrlReset);
    expect_slverr_write(global_addr("TIM_CTRL"), TimCtrlReset);
    expect_slverr_write(global_addr("LMS"), LmsReset);
    expect_slverr_write(global_addr("QM_CTRL"), 32'h0000_0F11);
    expect_slverr_write(CalTmoGainAddr, 32'h0001_0001);
    expect_slverr_write(CalTmoTimingAddr, 32'h0001_0001);
    expect_slverr_write(CalTmoLmsAddr, 32'h0001_0001);
    expect_slverr_write(CalSettleAddr, 32'h0000_0001);
    expect_slverr_write(CalSweepAddr, 32'h0000_0101);
    for (int b = 0; b < Beams; b++) begin
      expect_slverr_write(beam_addr(b, "PEQ_SWAP"), 32'h0000_0E01);
      for (int k = 0; k < 33; k++)
      expect_slverr_write(beam_addr(b, "PEQ_SHADOW", k), ~shadow_model[b][k] & 32'h3FF);
    end
    for (int p = 0; p < 8; p++)
      for (int k = 0; k < PresetWords; k++)
        expect_slverr_write(preset_addr(p, k), ~preset_model[p][k] & (k == 33 ? 32'hF : 32'h3FF));

    // CAL_CTRL without abort is taken and changes nothing
    bus.write(CalCtrlAddr, cal_ctrl(8'h01, 1'b1, 1'b0), bus_status);
    if (bus_status != APB_OKAY)
      fail($sformatf("CAL_CTRL write while busy ended %s", bus_status.name()));
    bus.read_ok(CalStatusAddr, status);
    bus.read_ok(QmStatusAddr, value);
    if (status[0] !== 1'b1 || status[6:4] !== 3'd6 || value[2] !== 1'b1)
      fail($sformatf(
           "CAL_STATUS %h QM_STATUS %h, the first measurement should still run", status, value));
    check_owned_readback("while busy", global_model, 0);

    // abort returns every owned field
    bus.read_ok(CalStatusAddr, status);
    if (!status[0]) fail($sformatf("CAL_STATUS %h, run ended before the abort", status));
    // the abort comes after the first sweep swap of beam 0, so its bank is restored first
    bus.write(CalCtrlAddr, 32'h0000_0002, bus_status);
    if (bus_status != APB_OKAY) fail($sformatf("abort ended %s", bus_status.name()));
    start_cycle = cycle;
    do bus.read_ok(CalStatusAddr, status); while (status[0] && cycle - start_cycle < 2000);
    disable_cycle = cycle;
    if (status !== 32'h0000_0004)
      fail($sformatf("CAL_STATUS %h after the abort, expected idle with fail", status));

    // beam 3 is off again, the other loops are frozen
    core_clocks(200);
    watched_beam   = 3;
    watch_disabled = 1'b1;
    for (int b = 0; b < 3; b++) begin
      codes_before[b]   = gain_code[b];
      offsets_before[b] = offset_code[b];
    end
    core_clocks(3000);
    watch_disabled = 1'b0;
    for (int b = 0; b < 3; b++)
      if (gain_code[b] !== codes_before[b] || offset_code[b] !== offsets_before[b])
        fail($sformatf(
             "beam %0d: codes moved from %0d %0d to %0d %0d with the loops off",
             b,
             codes_before[b],
             $signed(
                 offsets_before[b]
             ),
             gain_code[b],
             $signed(
                 offset_code[b]
             )
             ));
    check_owned_readback("after the abort", global_model, 0, 1'b1);

    // second abort while idle, then the fields are writable again
    bus.write_ok(CalCtrlAddr, 32'h0000_0002);
    bus.read_ok(CalStatusAddr, value);
    if (value !== status)
      fail($sformatf("CAL_STATUS %h after an idle abort, was %h", value, status));
    write_reg("CTRL", 32'h0000_0F00);
    read_reg("CTRL", value);
    if (value !== 32'h0000_0F00) fail($sformatf("CTRL reads %h after the run", value));
    bus.write_ok(preset_addr(7, 33), 32'h5);
    bus.read_ok(preset_addr(7, 33), value);
    if (value !== 32'h5) fail($sformatf("preset 7 cutoff reads %h after the run", value));
    bittrue_compare();
  endtask

  // cal_sweep
  typedef struct {
    logic [15:0] jitter;
    bit invalid;
  } measure_t;

  // Give the acquisition steps room, so that the sweep always runs. The default limits are
  // exercised by cal_acquire.
  task automatic prepare_cal_sweep();
    bus.write_ok(CalTmoGainAddr, {16'd1024, 16'd1024});
    bus.write_ok(CalSettleAddr, 32'd128);
    bus.write_ok(CalTmoLmsAddr, {16'd3000, 16'd4000});
    bus.write_ok(CalSweepAddr, {4'h0, 4'(CalRetries), 16'h0180, 8'h03});
    write_reg("QM_CTRL", 32'h0000_0700);
    make_channel("top4_cal_sweep", 0);
    afe_open(0, $sformatf("%s/beam0.wave", run_dir));
    for (int b = 1; b < Beams; b++) afe_silence(b);
  endtask

  task automatic test_cal_sweep();
    int presets[2] = '{0, 1};
    int cutoffs[2] = '{7, 8};
    measure_t found[$];
    logic [31:0] status;
    logic [31:0] qm;
    logic [31:0] value;
    bit prev_done = 1'b0;
    bit injected = 1'b0;
    longint unsigned start_cycle;
    int next = 0;
    bit best_valid = 1'b0;
    int best_preset = 0;
    int best_cutoff = 0;
    logic [15:0] best_jitter = '0;
    int invalid_count = 0;

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);
    prepare_cal_sweep();

    afe_run = '1;
    start_cycle = cycle;
    bus.write_ok(CalCtrlAddr, cal_ctrl(8'h03, 1'b1, 1'b1));

    // collect every finished measurement while the run lasts
    forever begin
      bus.read_ok(CalStatusAddr, status);
      if (!status[0] || cycle - start_cycle > 50000) break;
      if (status[6:4] != 3'd6) continue;
      bus.read_ok(QmStatusAddr, qm);
      if (qm[0] && !prev_done) begin
        measure_t entry;
        bus.read_ok(QmJitterAddr, value);
        entry.jitter  = value[15:0];
        entry.invalid = qm[1];
        found.push_back(entry);
        $display("cycle %0d: measurement %0d, jitter %0d/256 %%, invalid %b", cycle,
                 found.size() - 1, entry.jitter, entry.invalid);
      end
      prev_done = qm[0];

      // dropout inside the second window
      if (qm[2] && found.size() == 1 && !injected) begin
        injected = 1'b1;
        $display("cycle %0d: dropout on beam 0", cycle);
        fork
          begin
            core_clocks(150);
            afe_scale(0, 0.05);
            core_clocks(600);
            afe_scale(0, 1.0);
          end
        join_none
      end
    end
    if (status[0])
      fail($sformatf("run still busy %0d cycles after the start", cycle - start_cycle));
    $display("run ended at cycle %0d, CAL_STATUS %h", cycle, status);

    bus.read_ok(CalResultAddr, value);
    if (value[6:4] inside {[3'd1 : 3'd5]}) begin
      fail($sformatf("CAL_RESULT[0] %h, beam 0 failed in acquisition and was not swept", value));
      return;
    end

    // expected choice from the reported measurements
    foreach (presets[i]) begin
      foreach (cutoffs[j]) begin
        for (int attempt = 0; attempt <= CalRetries; attempt++) begin
          if (next >= found.size()) begin
            fail($sformatf("no measurement for preset %0d cutoff %0d", presets[i], cutoffs[j]));
            break;
          end
          if (found[next].invalid) begin
            invalid_count++;
            next++;
            continue;
          end
          if (!best_valid || found[next].jitter < best_jitter) begin
            best_valid  = 1'b1;
            best_jitter = found[next].jitter;
            best_preset = presets[i];
            best_cutoff = cutoffs[j];
          end
          next++;
          break;
        end
      end
    end
    if (next != found.size())
      fail($sformatf(
           "%0d measurements seen, the grid and retries account for %0d", found.size(), next));
    if (invalid_count == 0) fail("no window was invalid, the dropout missed the measurement");

    if (status[2:0] !== 3'b110 || status[15:8] !== 8'h02)
      fail($sformatf("CAL_STATUS %h, expected done, fail and beam 1 failed", status));
    expect_result(
        0,
        best_valid ? {best_jitter, 4'h0, 4'(best_cutoff), 5'h01, 3'(best_preset)} : 32'h0000_0060);
    bus.read_ok(CalResultAddr + 16'h4, value);
    $display("CAL_RESULT[1] %h", value);
    if (value[3] !== 1'b0 || value[6:4] < 3'd1 || value[6:4] > 3'd5)
      fail($sformatf("CAL_RESULT[1] %h, expected invalid with an acquisition step failed", value));
    else if (value[6:4] !== 3'd1)
      fail($sformatf("CAL_RESULT[1] %h, a silent beam should fail its first step", value));
    for (int b = 2; b < Beams; b++) expect_result(b, 32'h0);

    // the best point is active
    read_beam(0, "CODES", value);
    if (best_valid && (value[19:16] !== 4'(best_cutoff) || cutoff_code[0] !== 4'(best_cutoff)))
      fail($sformatf(
           "beam 0: cutoff %0d in CODES, %0d at the port, expected %0d",
           value[19:16],
           cutoff_code[0],
           best_cutoff
           ));
    read_beam(0, "CNT_DEFECTS", value);
    if (value == 0) fail("beam 0: CNT_DEFECTS 0 after the dropout");
    bittrue_compare(4'b1110);
  endtask

  // settings_held4
  task automatic test_settings_held4();
    string held_names[7] = '{
        "FE_QUIET",
        "TARGET",
        "SOVA",
        "SYNC_PATTERN",
        "SYNC_MASK",
        "FRAME_CTRL",
        "FRAME_LEN"
    };
    reg_desc_t table_entries[$];
    reg_desc_t entries[$];
    nrc_stream_checker frames[Beams];
    logic [31:0] value;
    logic [31:0] held;
    logic [31:0] other;
    apb_status_e status;

    register_table(table_entries);
    foreach (held_names[i])
      foreach (table_entries[j])
        if (table_entries[j].name == held_names[i] && !table_entries[j].beam)
          entries.push_back(table_entries[j]);
    if (entries.size() != 7) $fatal(1, "held settings missing from the register table");

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);
    start_beams("top4_stream", '0);
    core_clocks(8000);

    // every beam reading, then each beam enabled alone
    for (int enabled = -1; enabled < Beams; enabled++) begin
      if (enabled >= 0) write_reg("CTRL", 32'h100 << enabled);
      foreach (entries[i]) begin
        read_reg(entries[i].name, held);
        other = held ^ entries[i].writable;
        bus.write(global_addr(entries[i].name), other, status);
        if (status != APB_SLVERR)
          fail($sformatf(
               "%s written with beam mask %h ended %s",
               entries[i].name,
               enabled < 0 ? 4'hF : 4'(1 << enabled),
               status.name()
               ));
        bus.write(global_addr(entries[i].name), held, status, 4'b0010);
        if (status != APB_SLVERR)
          fail($sformatf("%s rewritten with its own value ended %s", entries[i].name, status.name()
               ));
        read_reg(entries[i].name, value);
        if (value !== held)
          fail($sformatf(
               "%s reads %h after refused writes, expected %h", entries[i].name, value, held));
      end
      if (enabled < 0) begin
        wait_beams_end('0);
        for (int b = 0; b < Beams; b++) begin
          frames[b] = check_stream(b);
          check_reading_beam(b, '0, frames[b], 4);
          if (frames[b].slips != 0 || frames[b].truncated != 0 || frames[b].unsynced != 0)
            fail($sformatf("beam %0d: frames disturbed by the refused writes", b));
        end
      end
    end

    // every beam disabled: accepted, then put back
    write_reg("CTRL", 32'h0000_0000);
    foreach (entries[i]) begin
      read_reg(entries[i].name, held);
      other = held ^ entries[i].writable;
      bus.write(global_addr(entries[i].name), other, status);
      if (status != APB_OKAY)
        fail($sformatf(
             "%s written with every beam disabled ended %s", entries[i].name, status.name()));
      read_reg(entries[i].name, value);
      if (value !== other)
        fail($sformatf("%s reads %h, expected %h", entries[i].name, value, other));
      write_reg(entries[i].name, held);
    end
    write_reg("CTRL", 32'h0000_0F00);
    bittrue_compare();
  endtask

  // cal_abort
  task automatic test_cal_abort();
    logic [31:0] start_bank[33];
    logic [31:0] preset_coef[2][33];
    logic [31:0] status;
    logic [31:0] value;
    logic start_flag;
    logic flag;
    int swaps = 0;
    int abort_preset = -1;
    longint unsigned start_cycle;
    longint unsigned abort_cycle;

    afe_run = '0;
    open_traces();
    power_on();
    configure_read(32);

    // banks near the identity, told apart by their main tap
    foreach (start_bank[k]) start_bank[k] = k == 0 ? 32'h0F8 : (k == 1 ? 32'h008 : 32'h0);
    for (int p = 0; p < 2; p++) begin
      foreach (preset_coef[p][k])
      preset_coef[p][k] = k == 0 ? 32'h100 - 32'(16 * p) : (k == 1 ? 32'(16 * p) : 32'h0);
      for (int k = 0; k < 33; k++) bus.write_ok(preset_addr(p, k), preset_coef[p][k]);
      bus.write_ok(preset_addr(p, 33), 32'(7 + p));
    end
    for (int k = 0; k < 33; k++) write_beam(0, "PEQ_SHADOW", start_bank[k], k);
    write_beam(0, "PEQ_SWAP", 32'h0000_0901);
    core_clocks(200);
    for (int k = 0; k < 33; k++) begin
      read_beam(0, "PEQ_ACTIVE", value, k);
      if (value !== start_bank[k]) fail($sformatf("PEQ_ACTIVE[%0d] %h before the run", k, value));
    end
    read_beam(0, "STATUS", value);
    start_flag = value[13];

    prepare_cal_sweep();
    afe_run = '1;
    start_cycle = cycle;
    bus.write_ok(CalCtrlAddr, cal_ctrl(8'h01, 1'b1, 1'b1));

    // count sweep swaps on the bank flag and abort right after the second
    flag = start_flag;
    forever begin
      bus.read_ok(CalStatusAddr, status);
      if (!status[0] || cycle - start_cycle > 50000) break;
      if (status[6:4] != 3'd6) continue;
      read_beam(0, "STATUS", value);
      if (value[13] == flag) continue;
      flag = value[13];
      swaps++;
      if (swaps < 2) continue;
      read_beam(0, "PEQ_ACTIVE", value, 0);
      foreach (preset_coef[p]) if (value == preset_coef[p][0]) abort_preset = p;
      abort_cycle = cycle;
      bus.write_ok(CalCtrlAddr, 32'h0000_0002);
      break;
    end
    if (swaps < 2) begin
      fail($sformatf("the sweep made %0d swaps, CAL_STATUS %h", swaps, status));
      return;
    end
    $display("cycle %0d: abort after %0d sweep swaps, preset %0d active", abort_cycle, swaps,
             abort_preset);
    if (abort_preset < 0) fail("the bank active at the abort is not a preset");

    // restore, then idle with fail set
    do bus.read_ok(CalStatusAddr, status); while (status[0] && cycle - abort_cycle < 4000);
    $display("CAL_STATUS %h %0d cycles after the abort", status, cycle - abort_cycle);
    if (status[0]) fail("still busy 4,000 cycles after the abort");
    if (status[1] || !status[2])
      fail($sformatf("CAL_STATUS %h, expected fail and not done", status));
    for (int k = 0; k < 33; k++) begin
      read_beam(0, "PEQ_ACTIVE", value, k);
      if (value !== start_bank[k])
        fail($sformatf("PEQ_ACTIVE[%0d] %h after the abort, expected %h", k, value, start_bank[k]));
      read_beam(0, "PEQ_SHADOW", value, k);
      if (abort_preset >= 0 && value !== preset_coef[abort_preset][k])
        fail($sformatf(
             "PEQ_SHADOW[%0d] %h after the abort, expected %h",
             k,
             value,
             preset_coef[abort_preset][k]
             ));
    end
    read_beam(0, "CODES", value);
    if (value[19:16] !== 4'd9 || cutoff_code[0] !== 4'd9)
      fail($sformatf(
           "cutoff %0d in CODES, %0d at the port, expected 9", value[19:16], cutoff_code[0]));
    read_beam(0, "STATUS", value);
    if (value[13] !== (start_flag ^ 1'((swaps + 1) % 2)))
      fail($sformatf(
           "STATUS active bank %b after %0d sweep swaps and the restore, %b before",
           value[13],
           swaps,
           start_flag
           ));
    read_reg("CTRL", value);
    if (value !== 32'h0000_0F00) fail($sformatf("CTRL %h after the abort", value));
    bittrue_compare(4'b1110);
  endtask

  initial begin
    rst_n = 1'b1;
    presetn = 1'b1;
    afe_run = '0;
    code_watch = '0;
    traffic_stop = 1'b1;
    traffic_done = 1'b1;
    watch_disabled = 1'b0;
    watched_beam = 0;
    failures = 0;
    frame_beats = 64;
    bus = new(apb);
    sink[0] = new(g_beam[0].u_axis);
    sink[1] = new(g_beam[1].u_axis);
    sink[2] = new(g_beam[2].u_axis);
    sink[3] = new(g_beam[3].u_axis);
    bus.idle();
    root_dir = plusarg_string("root", ".");
    run_dir = plusarg_string("rundir", ".");
    seed = plusarg_int("seed", 1);
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    for (int b = 0; b < Beams; b++) begin
      automatic int beam = b;
      fork
        sink[beam].run();
      join_none
    end
    case (test_name)
      "regs4": test_regs4();
      "stream4": test_stream4();
      "reset_core4": test_reset_core4();
      "reset_bus4": test_reset_bus4();
      "beam_enable4": test_beam_enable4();
      "cal_acquire": test_cal_acquire("");
      "cal_reset_bus": test_cal_acquire("bus");
      "cal_reset_core": test_cal_acquire("core");
      "cal_ownership": test_cal_ownership();
      "cal_sweep": test_cal_sweep();
      "cal_abort": test_cal_abort();
      "settings_held4": test_settings_held4();
      "reset_release4_slow", "reset_release4_fast": test_reset_release4();
      "reset_values4": test_reset_values4();
      "reset_stream4": test_reset_stream4();
      "idle_after_reset4": test_idle_after_reset4();
      "cal_idle_start": test_cal_idle_start();
      "qmon4": test_qmon4(2);
      "stress_beams4": test_stress_beams4();
      "xtalk_acq_4x_plus2_15db",
      "xtalk_acq_4x_plus2_26db",
      "xtalk_acq_4x_minus2_15db",
      "xtalk_acq_4x_minus2_26db",
      "xtalk_acq_8x_plus2_15db",
      "xtalk_acq_8x_plus2_26db",
      "xtalk_acq_8x_minus2_15db",
      "xtalk_acq_8x_minus2_26db":
      test_xtalk_acq(test_name);
      "xtc_regs4": test_xtc_regs4();
      "xtc_converge": test_xtc_converge();
      "xtc_skew": test_xtc_skew();
      "xtc_subtract_on": test_xtc_subtract_on();
      "xtc_tap_write": test_xtc_tap_write();
      "xtc_neighbour_swap": test_xtc_neighbour_swap();
      "xtc_calibrate": test_xtc_calibrate();
      "xtc_neighbour_dropout": test_xtc_neighbour_dropout();
      "xtc_own_dropout": test_xtc_own_dropout();
      "xtc_neighbour_enable": test_xtc_neighbour_enable();
      "xtc_neighbour_mode": test_xtc_neighbour_mode();
      "xtc_reset_core": test_xtc_reset_core();
      "xtc_reset_bus": test_xtc_reset_bus();
      "xtc_detect_latency_4x", "xtc_detect_latency_8x":
      test_xtc_detect_latency(test_name == "xtc_detect_latency_8x");
      "lock_loss_jump4": test_lock_loss4(test_name);
      "lock_loss_step4": test_lock_loss4(test_name);
      "lock_loss_step4_seed2": test_lock_loss4("lock_loss_step4");
      "hf_lock_loss_jump": test_lock_loss4("lock_loss_jump4", 1'b1);
      "hf_lock_loss_step_seed2": test_lock_loss4("lock_loss_step4", 1'b1);
      "hf_dropout_one", "hf_dropout_all": test_hf_dropout(test_name);
      "hf_cold_dropout": test_hf_cold_dropout();
      "hf_cold_4x_15db", "hf_cold_4x_26db", "hf_cold_8x_15db", "hf_cold_8x_26db":
      test_hf_cold(test_name);
      "hf_enable_load": test_hf_enable_load();
      "hf_rate_step_1", "hf_rate_step_2", "hf_rate_step_3", "hf_rate_step_4", "hf_rate_step_5",
          "hf_rate_step_6", "hf_rate_step_7":
      test_hf_rate_step(test_name);
      "hf_rstep_8x_down",
      "hf_rstep_8x_up_noaid",
      "hf_rstep_up_noaid",
      "hf_rstep_mark",
      "hf_rstep_early",
      "hf_rstep_xt20",
      "hf_rstep_nocanc",
      "hf_rstep_small_up",
      "hf_rstep_small_down",
      "hf_rstep_small_up2":
      test_hf_rstep(test_name);
      "hf_rstep_checks": test_hf_rstep_checks();
      "hf_pull_in_events": test_hf_pull_in_events();
      "hf_regs": test_hf_regs();
      "hf_reset_core": test_hf_reset_core();
      "hf_reset_bus": test_hf_reset_bus();
      "hf_phasor_4x_plus2",
      "hf_phasor_4x_minus2",
      "hf_phasor_8x_plus2",
      "hf_phasor_8x_minus2",
      "hf_phasor_4x_plus2_xtalk",
      "hf_phasor_4x_minus2_xtalk",
      "hf_phasor_8x_plus2_xtalk",
      "hf_phasor_8x_minus2_xtalk",
      "hf_phasor_4x_plus2_block7":
      test_hf_phasor(test_name);
      "hf_pull_regs": test_hf_pull_regs();
      "audit_tap_restore", "audit_swap_write", "audit_cal_writes", "audit_clear_edges":
      test_audit(test_name);
      "lms_weak_4x", "lms_weak_8x", "lms_noise_4x": test_acq_weak_start(test_name);
      "lms_mode": test_acq_mode_change(test_name);
      "acq_8x_plus2", "acq_8x_minus2", "settle_4x", "settle_4x_aided": test_acq_steady(test_name);
      "acq_cal_8x", "acq_cal_phase_8x", "acq_cal_settle_4x", "acq_cal_settle_8x":
      test_acq_cal(test_name);
      "acq_cal_phase_8x_seed162", "acq_cal_phase_8x_seed185", "acq_cal_phase_8x_seed286",
          "acq_cal_phase_8x_uniform_seed46", "acq_cal_phase_8x_uniform_seed53",
          "acq_cal_phase_8x_uniform_seed63", "acq_cal_phase_8x_uniform_seed147":
      test_acq_cal("acq_cal_phase_8x");
      "aided_cal_8x_beam1",
      "aided_cal_4x_beam2",
      "aided_cal_4x_beam0_sweep",
      "aided_cal_8x_beam3_sweep",
      "aided_cal_4x_beams12",
      "aided_cal_8x_beams03",
      "aided_cal_4x_beams23_sweep",
      "aided_cal_4x_four_sweep",
      "aided_cal_4x_four_settle",
      "aided_cal_8x_four_settle":
      test_aided_cal(test_name);
      "acq_cal_phase_8x_seed532", "acq_cal_phase_8x_seed429", "acq_cal_phase_8x_seed387",
          "acq_cal_phase_8x_seed818", "acq_cal_phase_8x_seed331", "acq_cal_phase_8x_seed699",
          "acq_cal_phase_8x_seed712", "acq_cal_phase_8x_seed320",
          "acq_cal_phase_8x_uniform_seed717", "acq_cal_phase_8x_uniform_seed688",
          "acq_cal_phase_8x_uniform_seed564", "acq_cal_phase_8x_uniform_seed364",
          "acq_cal_phase_8x_uniform_seed686", "acq_cal_phase_8x_uniform_seed646",
          "acq_cal_phase_8x_uniform_seed809":
      test_acq_cal("acq_cal_phase_8x");
      "reacq_step_4x", "reacq_step_8x", "reacq_jump_4x", "reacq_jump_8x":
      test_reacq_event(test_name);
      "dropout_delay_4x", "dropout_delay_8x": test_dropout_delay(test_name);
      "fade_4x_20db", "fade_4x_20db_uniform": test_fade4(test_name);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

  `include "nrc_tb4_reset_tests.svh"
  `include "nrc_tb4_idle_tests.svh"
  `include "nrc_tb4_qmon_tests.svh"
  `include "nrc_tb4_xtc_tests.svh"
  `include "nrc_tb4_stress.svh"
  `include "nrc_tb4_xtalk.svh"
  `include "nrc_tb4_xtc.svh"
  `include "nrc_tb4_xtc_rules.svh"
  `include "nrc_tb4_lock_loss.svh"
  `include "nrc_tb4_head_freq.svh"
  `include "nrc_tb4_rate_step.svh"
  `include "nrc_tb4_phasor.svh"
  `include "nrc_tb4_audit.svh"
  `include "nrc_tb4_acquire.svh"
  `include "nrc_tb4_aided_cal.svh"
  `include "nrc_tb4_recovery.svh"
  `include "nrc_tb4_fade.svh"

endmodule
