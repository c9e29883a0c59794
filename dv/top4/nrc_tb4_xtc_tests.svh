// included in tb_top4 after nrc_tb4_qmon_tests.svh

localparam int XtcRegTaps = 5;
localparam logic [31:0] XtcRegCtrlReset = 32'h0014_0400;
localparam logic [31:0] XtcRegCtrlWritable = 32'h001F_1F03;

// skew fields and status bits of a missing neighbour are reserved
function automatic logic [31:0] xtc_neighbour_bits(int beam, logic [31:0] lower,
                                                   logic [31:0] upper);
  return (beam > 0 ? lower : 32'h0) | (beam < Beams - 1 ? upper : 32'h0);
endfunction

function automatic bit xtc_has(int beam, int neighbour);
  return neighbour == 0 ? beam > 0 : beam < Beams - 1;
endfunction

function automatic string xtc_tap_name(int neighbour);
  return neighbour == 0 ? "XTC_TAP_LOWER" : "XTC_TAP_UPPER";
endfunction

logic [31:0] xtc_ctrl_model[Beams];
logic [31:0] xtc_skew_model[Beams];
logic [31:0] xtc_tap_model[Beams][2][XtcRegTaps];

task automatic xtc_check_model(string when);
  logic [31:0] value;
  for (int b = 0; b < Beams; b++) begin
    read_beam(b, "XTC_CTRL", value);
    if (value !== xtc_ctrl_model[b])
      fail($sformatf(
           "%s: beam %0d XTC_CTRL reads %h, expected %h", when, b, value, xtc_ctrl_model[b]));
    read_beam(b, "XTC_SKEW", value);
    if (value !== xtc_skew_model[b])
      fail($sformatf(
           "%s: beam %0d XTC_SKEW reads %h, expected %h", when, b, value, xtc_skew_model[b]));
    for (int j = 0; j < 2; j++) begin
      if (!xtc_has(b, j)) continue;
      for (int m = 0; m < XtcRegTaps; m++) begin
        read_beam(b, xtc_tap_name(j), value, m);
        if (value !== xtc_tap_model[b][j][m])
          fail($sformatf(
               "%s: beam %0d %s[%0d] reads %h, expected %h",
               when,
               b,
               xtc_tap_name(
                   j
               ),
               m,
               value,
               xtc_tap_model[b][j][m]
               ));
      end
    end
  end
endtask

function automatic logic [31:0] xtc_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                          logic [31:0] writable);
  logic [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & writable;
  return (old & ~mask) | (data & mask);
endfunction

// xtc_regs4
task automatic test_xtc_regs4();
  logic [31:0] value;
  logic [31:0] status;
  apb_status_e bus_status;
  longint unsigned start_cycle;

  afe_run = '0;
  open_traces();
  power_on();

  // reset values with every beam disabled
  for (int b = 0; b < Beams; b++) begin
    xtc_ctrl_model[b] = XtcRegCtrlReset;
    xtc_skew_model[b] = 32'h0;
    for (int j = 0; j < 2; j++) for (int m = 0; m < XtcRegTaps; m++) xtc_tap_model[b][j][m] = 32'h0;
    read_beam(b, "XTC_STATUS", value);
    if (value !== 32'h0)
      fail($sformatf("beam %0d XTC_STATUS %h with every beam disabled", b, value));
  end
  xtc_check_model("reset");

  // taps of a missing neighbour, slots past the last tap and the status are refused
  expect_slverr_read(beam_addr(0, "XTC_TAP_LOWER", 0));
  expect_slverr_write(beam_addr(0, "XTC_TAP_LOWER", 2), 32'h1234);
  expect_slverr_read(beam_addr(Beams - 1, "XTC_TAP_UPPER", 4));
  expect_slverr_write(beam_addr(Beams - 1, "XTC_TAP_UPPER", 0), 32'h1234);
  for (int b = 0; b < Beams; b++) begin
    logic [15:0] base = beam_addr(b, "STATUS");
    expect_slverr_write(beam_addr(b, "XTC_STATUS"), 32'h33);
    expect_slverr_read(base + 16'h500 + 16'(4 * XtcRegTaps));
    expect_slverr_write(base + 16'h51C, $urandom);
    expect_slverr_read(base + 16'h540);
    expect_slverr_read(base + 16'h40C);
    expect_slverr_write(base + 16'h410, $urandom);
  end

  // random data and strobes, checked after every round
  for (int round = 0; round < 3; round++) begin
    for (int b = 0; b < Beams; b++) begin
      logic [31:0] data = $urandom;
      logic [ 3:0] strb = 4'($urandom);
      bus.write(beam_addr(b, "XTC_CTRL"), data, bus_status, strb);
      if (bus_status != APB_OKAY) fail($sformatf("XTC_CTRL write ended %s", bus_status.name()));
      xtc_ctrl_model[b] = xtc_merge(xtc_ctrl_model[b], data, strb, XtcRegCtrlWritable);
      data = $urandom;
      strb = 4'($urandom);
      bus.write(beam_addr(b, "XTC_SKEW"), data, bus_status, strb);
      if (bus_status != APB_OKAY) fail($sformatf("XTC_SKEW write ended %s", bus_status.name()));
      xtc_skew_model[b] = xtc_merge(xtc_skew_model[b], data, strb,
                                    xtc_neighbour_bits(b, 32'h0000_001F, 32'h0000_1F00));
      for (int j = 0; j < 2; j++) begin
        if (!xtc_has(b, j)) continue;
        for (int m = 0; m < XtcRegTaps; m++) begin
          data = $urandom;
          strb = 4'($urandom);
          bus.write(beam_addr(b, xtc_tap_name(j), m), data, bus_status, strb);
          if (bus_status != APB_OKAY)
            fail($sformatf("%s[%0d] write ended %s", xtc_tap_name(j), m, bus_status.name()));
          xtc_tap_model[b][j][m] = xtc_merge(xtc_tap_model[b][j][m], data, strb, 32'hFFFF);
        end
      end
    end
    xtc_check_model($sformatf("round %0d", round));
  end

  // the running sequencer owns subtract and adapt, an abort sets nothing
  for (int b = 0; b < Beams; b++) begin
    write_beam(b, "XTC_CTRL", xtc_ctrl_model[b] & ~32'h3);
    xtc_ctrl_model[b] &= ~32'h3;
  end
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
  for (int b = 0; b < Beams; b++) begin
    expect_slverr_write(beam_addr(b, "XTC_CTRL"), 32'h0000_0003);
    write_beam(b, "XTC_SKEW", 32'h0000_0101);
    xtc_skew_model[b] = xtc_neighbour_bits(b, 32'h0000_0001, 32'h0000_0100);
  end
  bus.read_ok(CalStatusAddr, status);
  if (!status[0]) fail($sformatf("CAL_STATUS %h, the run ended before the abort", status));
  bus.write_ok(CalCtrlAddr, 32'h0000_0002);
  bus.read_ok(CalStatusAddr, status);
  if (status !== 32'h0000_0004) fail($sformatf("CAL_STATUS %h after the abort", status));
  xtc_check_model("after an abort");

  // a run that ends sets both in every beam, whatever its result
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
  start_cycle = cycle;
  do bus.read_ok(CalStatusAddr, status); while (status[0] && cycle - start_cycle < 20000);
  if (status[0] || !status[1])
    fail($sformatf("CAL_STATUS %h, the run did not end within 20,000 cycles", status));
  for (int b = 0; b < Beams; b++) xtc_ctrl_model[b] |= 32'h3;
  xtc_check_model("after a run");

  // the silent beams stream nothing
  bittrue_compare('1);
endtask
