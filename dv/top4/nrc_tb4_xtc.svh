// included in tb_nrc_rdc4

localparam int XtcTaps = 5;
localparam int XtcCentre = 2;
localparam int XtcDetectLatency = 82;
localparam int unsigned XtcCtrlReset = 32'h0014_0400;

// register offsets in the beam window
localparam int XtcCtrl = 'h400;
localparam int XtcSkew = 'h404;
localparam int XtcStatus = 'h408;
localparam int XtcTapBase = 'h500;

// 0.02 with 14 fraction bits, well under the taps that -16 to -22 dB of coupling gives
localparam int XtcTapFloor = 328;

function automatic logic [15:0] xtc_addr(int beam, int offset);
  return 16'(nrc_reg_beam_base(beam) + offset);
endfunction

function automatic logic [15:0] xtc_tap_addr(int beam, int neighbour, int index);
  return xtc_addr(beam, XtcTapBase + 'h20 * neighbour + 4 * index);
endfunction

function automatic bit xtc_has_neighbour(int beam, int neighbour);
  int other = neighbour == 0 ? beam - 1 : beam + 1;
  return other >= 0 && other < Beams;
endfunction

function automatic logic [31:0] xtc_skew_word(int lower, int upper);
  return {19'b0, 5'(upper), 3'b0, 5'(lower)};
endfunction

// tap reads, each logged with the cycle that executed it for the model check
int xtc_taps_trace;
longint unsigned xtc_read_cycles[$];

initial xtc_taps_trace = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && u_dut.u_core.u_regbank.access_i === 1'b1 &&
      u_dut.u_core.u_regbank.write_i === 1'b0)
    xtc_read_cycles.push_back(cycle);
end

task automatic xtc_open_taps();
  xtc_taps_trace = $fopen({run_dir, "/taps.trace"}, "w");
  if (xtc_taps_trace == 0) $fatal(1, "cannot write the tap trace in %s", run_dir);
endtask

task automatic xtc_read_tap(int beam, int neighbour, int index, output logic [15:0] tap);
  logic [31:0] value;
  longint unsigned executed;
  xtc_read_cycles.delete();
  read_beam_raw(xtc_tap_addr(beam, neighbour, index), value);
  if (xtc_read_cycles.size() != 1) begin
    fail($sformatf("tap read of beam %0d: %0d executed reads seen", beam, xtc_read_cycles.size()));
    executed = 0;
  end else executed = xtc_read_cycles.pop_front();
  if (value[31:16] !== 16'h0)
    fail($sformatf(
         "beam %0d XTC_TAP[%0d][%0d] reads %h, upper half not zero", beam, neighbour, index, value
         ));
  tap = value[15:0];
  if (xtc_taps_trace != 0)
    $fdisplay(xtc_taps_trace, "%0d %0d %0d %0d %04h", executed, beam, neighbour, index, tap);
endtask

task automatic read_beam_raw(logic [15:0] addr, output logic [31:0] value);
  bus.read_ok(addr, value);
endtask

// every tap of every beam into taps[beam][neighbour][index], absent neighbours left at zero
typedef logic signed [15:0] xtc_taps_t[Beams][2][XtcTaps];

task automatic xtc_read_all(output xtc_taps_t taps);
  for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < XtcTaps; m++) begin
        logic [15:0] tap = '0;
        if (xtc_has_neighbour(b, j)) xtc_read_tap(b, j, m, tap);
        taps[b][j][m] = tap;
      end
endtask

// the tap reads against the model, after the traces are closed by the bit-true compare
task automatic xtc_compare_taps();
  string command;
  int status;
  if (xtc_taps_trace != 0) $fclose(xtc_taps_trace);
  xtc_taps_trace = 0;
  command = $sformatf(
      {
        "python3 %s/dv/model/xtc_taps.py --beams %0d --regs %s/regs.trace",
        " --adc %s/adc{beam}.trace --ready %s/ready{beam}.trace --taps %s/taps.trace"
      },
      root_dir,
      Beams,
      run_dir,
      run_dir,
      run_dir,
      run_dir
  );
  $display("taps: %s", command);
  status = $system(command);
  if (status != 0)
    fail($sformatf("canceller taps differ from the model or could not run (%0d)", status));
endtask

// one channel case of four adjacent tracks, each beam reading its own, and the bank that the
// floating-point receiver designs for that case
task automatic xtc_start_tracks(string case_name);
  string command;
  command = $sformatf(
      "python3 %s/dv/model/channel.py %s/dv/tests/cases/%s.json --out %s/beam{beam} --seed %0d",
      root_dir,
      root_dir,
      case_name,
      run_dir,
      seed
  );
  $display("channel: %s", command);
  if ($system(command) != 0) $fatal(1, "channel model failed for %s", case_name);
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
endtask

task automatic xtc_load_bank(string case_name);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s/dv/tests/cases/%s.json --out %s --seed %0d",
      root_dir,
      root_dir,
      case_name,
      bank_path,
      seed
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "pre-equalizer design failed for %s", case_name);
  fd = $fopen(bank_path, "r");
  if (fd == 0) $fatal(1, "cannot read %s", bank_path);
  while ($fscanf(
      fd, "%h", code
  ) == 1) begin
    for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SHADOW", 32'(code), count);
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
endtask

// settings with the beams idle, the designed bank swapped in, the canceller settings, then
// the enables
task automatic xtc_configure(string case_name, int skews[Beams][2], logic [31:0] ctrl);
  logic [31:0] status;
  logic [31:0] build;
  frame_beats = 32;
  write_reg("CTRL", 32'h0000_0000);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  xtc_load_bank(case_name);
  for (int b = 0; b < Beams; b++) begin
    write_beam(b, "EVENT_EN", 32'h3F);
    write_beam(b, "PEQ_SWAP", 32'h0000_0801);
    bus.write_ok(xtc_addr(b, XtcSkew), xtc_skew_word(skews[b][0], skews[b][1]));
    bus.write_ok(xtc_addr(b, XtcCtrl), ctrl);
  end
  for (int b = 0; b < Beams; b++) do read_beam(b, "STATUS", status); while (status[14]);
  read_reg("BUILD", build);
  if (build[15:8] != 8'(XtcDetectLatency))
    fail($sformatf("BUILD.detect_latency %0d, expected %0d", build[15:8], XtcDetectLatency));
  write_reg("CTRL", 32'h0000_0F00);
endtask

// The channel model's skew s counts how many bits after the neighbour reads a place the beam
// picks up its crosstalk, so the skew field is -round(s).
function automatic int xtc_skew_field(real channel_skew);
  return -int'($rtoi(channel_skew + (channel_skew < 0 ? -0.5 : 0.5)));
endfunction

// a present neighbour's taps after convergence: the largest within one tap of the centre and
// above the floor
task automatic xtc_check_converged(string when, xtc_taps_t taps, logic [Beams-1:0] beams);
  for (int b = 0; b < Beams; b++) begin
    if (!beams[b]) continue;
    for (int j = 0; j < 2; j++) begin
      int peak = 0;
      if (!xtc_has_neighbour(b, j)) continue;
      for (int m = 1; m < XtcTaps; m++) if (taps[b][j][m] > taps[b][j][peak]) peak = m;
      $display("%s: beam %0d neighbour %0d taps %0d %0d %0d %0d %0d", when, b, j, taps[b][j][0],
               taps[b][j][1], taps[b][j][2], taps[b][j][3], taps[b][j][4]);
      if (peak < XtcCentre - 1 || peak > XtcCentre + 1 || int'(taps[b][j][peak]) < XtcTapFloor)
        fail($sformatf(
             "%s: beam %0d neighbour %0d peaks at tap %0d with %0d",
             when,
             b,
             j,
             peak,
             taps[b][j][peak]
             ));
    end
  end
endtask

function automatic real xtc_distance(xtc_taps_t a, xtc_taps_t b, int beam, int neighbour);
  real sum = 0.0;
  for (int m = 0; m < XtcTaps; m++)
  sum += real'(int'(a[beam][neighbour][m]) - int'(b[beam][neighbour][m])) ** 2;
  return $sqrt(sum);
endfunction

function automatic real xtc_norm(xtc_taps_t a, int beam, int neighbour);
  real sum = 0.0;
  for (int m = 0; m < XtcTaps; m++) sum += real'(int'(a[beam][neighbour][m])) ** 2;
  return $sqrt(sum);
endfunction

task automatic xtc_wait_bits(int unsigned bits);
  core_clocks(2 * bits);
endtask

task automatic xtc_finish(logic [Beams-1:0] reading);
  nrc_stream_checker frames[Beams];
  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) if (reading[b]) check_reading_beam(b, '0, frames[b], 4);
  bittrue_compare();
  xtc_compare_taps();
endtask

// Both loops start from zero canceller taps on four tracks with each neighbour at -16 dB.
// Every neighbour's crosstalk must be found next to the centre tap, and the taps of the inner
// beams must settle within 20,000 bits. The outer beams keep the noise of the track outside
// the band, so their taps wander more.
task automatic test_xtc_converge();
  int skews[Beams][2] = '{
      '{0, xtc_skew_field(-2.6)},
      '{xtc_skew_field(1.4), xtc_skew_field(3.3)},
      '{xtc_skew_field(-0.3), xtc_skew_field(-1.2)},
      '{xtc_skew_field(2.2), 0}
  };
  xtc_taps_t settled;
  xtc_taps_t last;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  write_xtalk_lock();
  write_head_freq();
  xtc_configure("top4_xtc_converge", skews, XtcCtrlReset | 32'h3);
  xtc_read_all(last);
  for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < XtcTaps; m++)
        if (last[b][j][m] != 0) fail($sformatf("beam %0d starts with tap %0d", b, last[b][j][m]));
  xtc_start_tracks("top4_xtc_converge");

  for (int mark = 4000; mark <= 20000; mark += 4000) begin
    xtc_wait_bits(4000);
    xtc_read_all(settled);
  end
  xtc_wait_bits(4000);
  xtc_read_all(last);
  xtc_check_converged("after 24,000 bits", last, '1);
  for (int b = 1; b < Beams - 1; b++)
    for (int j = 0; j < 2; j++)
      if (xtc_distance(last, settled, b, j) > 0.25 * xtc_norm(last, b, j))
        fail($sformatf("beam %0d neighbour %0d: taps still moving after 20,000 bits", b, j));
  xtc_finish('1);
endtask

// Skew fields of -8, 0 and +8 on channel skews of 8.3, 0.4, -7.6, 7.7, -0.35 and -8.4 bits.
// Every neighbour's taps must peak next to the centre.
task automatic test_xtc_skew();
  int skews[Beams][2] = '{'{0, -8}, '{0, 8}, '{-8, 0}, '{8, 0}};
  xtc_taps_t taps;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_configure("top4_xtc_skew", skews, XtcCtrlReset | 32'h3);
  xtc_start_tracks("top4_xtc_skew");
  xtc_wait_bits(20000);
  xtc_read_all(taps);
  xtc_check_converged("after 20,000 bits", taps, '1);
  xtc_finish('1);
endtask

// adapt without subtract leaves every tap at zero, and setting subtract starts the learning
task automatic test_xtc_subtract_on();
  int skews[Beams][2] = '{
      '{0, xtc_skew_field(-2.6)},
      '{xtc_skew_field(1.4), xtc_skew_field(3.3)},
      '{xtc_skew_field(-0.3), xtc_skew_field(-1.2)},
      '{xtc_skew_field(2.2), 0}
  };
  xtc_taps_t taps;
  logic [31:0] status;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_configure("top4_xtc_mild", skews, XtcCtrlReset | 32'h2);
  xtc_start_tracks("top4_xtc_mild");
  for (int round = 0; round < 4; round++) begin
    xtc_wait_bits(2000);
    xtc_read_all(taps);
    for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++)
    for (int m = 0; m < XtcTaps; m++)
    if (taps[b][j][m] != 0)
      fail($sformatf("beam %0d tap [%0d][%0d] at %0d with subtract off", b, j, m, taps[b][j][m]));
  end

  // both references present while the neighbours read
  for (int b = 0; b < Beams; b++) begin
    bus.read_ok(xtc_addr(b, XtcStatus), status);
    if (status[1:0] != {xtc_has_neighbour(b, 1), xtc_has_neighbour(b, 0)} || status[5:4] != 0)
      fail($sformatf("beam %0d XTC_STATUS %h", b, status));
  end

  for (int b = 0; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), XtcCtrlReset | 32'h3);
  xtc_wait_bits(12000);
  xtc_read_all(taps);
  xtc_check_converged("12,000 bits after subtract", taps, '1);
  xtc_finish('1);
endtask

// tap writes under traffic, adapting and frozen: a frozen tap reads back what was written, and
// every read matches the model
task automatic test_xtc_tap_write();
  int skews[Beams][2] = '{
      '{0, xtc_skew_field(-2.6)},
      '{xtc_skew_field(1.4), xtc_skew_field(3.3)},
      '{xtc_skew_field(-0.3), xtc_skew_field(-1.2)},
      '{xtc_skew_field(2.2), 0}
  };
  xtc_taps_t taps;
  logic [15:0] tap;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_configure("top4_xtc_mild", skews, XtcCtrlReset | 32'h3);
  xtc_start_tracks("top4_xtc_mild");
  xtc_wait_bits(6000);

  // adapting: whole writes within a quarter and writes of the upper byte alone at random taps
  for (int i = 0; i < 40; i++) begin
    int b = $urandom_range(Beams - 1);
    int j = $urandom_range(1);
    int m = $urandom_range(XtcTaps - 1);
    logic [15:0] value = 16'($urandom_range(16'h1FFF)) - 16'h1000;
    apb_status_e result;
    if (!xtc_has_neighbour(b, j)) j = 1 - j;
    if (i % 4 == 3) value = $urandom_range(1) != 0 ? 16'hFF55 : 16'h00AA;
    bus.write(xtc_tap_addr(b, j, m), 32'(value), result, i % 4 == 3 ? 4'b0010 : 4'hF);
    if (result != APB_OKAY) fail($sformatf("tap write to beam %0d ended %s", b, result.name()));
    core_clocks($urandom_range(200, 20));
    xtc_read_tap(b, j, m, tap);
  end

  // frozen: the written value stays
  for (int b = 0; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), XtcCtrlReset | 32'h1);
  for (int b = 0; b < Beams; b++) begin
    int j = xtc_has_neighbour(b, 0) ? 0 : 1;
    logic [15:0] value = 16'($urandom_range(16'h0FFF)) - 16'h0800;
    bus.write_ok(xtc_tap_addr(b, j, b % XtcTaps), 32'(value));
    core_clocks(300);
    xtc_read_tap(b, j, b % XtcTaps, tap);
    if (tap !== value)
      fail($sformatf("beam %0d frozen tap reads %h after a write of %h", b, tap, value));
  end

  // adapting again from the written taps
  for (int b = 0; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), XtcCtrlReset | 32'h3);
  xtc_wait_bits(12000);
  xtc_read_all(taps);
  xtc_check_converged("12,000 bits after the writes", taps, '1);
  xtc_finish('1);
endtask

// A swap of beam 2 under traffic, with the bank it already runs, clears the taps that beams 1
// and 3 hold for it over its settling hold and leaves the other neighbour's taps alone. They
// learn again afterwards.
task automatic test_xtc_neighbour_swap();
  int skews[Beams][2] = '{
      '{0, xtc_skew_field(-2.6)},
      '{xtc_skew_field(1.4), xtc_skew_field(3.3)},
      '{xtc_skew_field(-0.3), xtc_skew_field(-1.2)},
      '{xtc_skew_field(2.2), 0}
  };
  xtc_taps_t taps;
  logic [31:0] status;
  logic [31:0] code;
  logic [15:0] tap;
  int polls = 0;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_configure("top4_xtc_mild", skews, XtcCtrlReset | 32'h3);

  // a settling hold long enough to be seen over the bus
  write_reg("PEQ_CFG", 32'h03FF_0018);
  xtc_start_tracks("top4_xtc_mild");
  xtc_wait_bits(10000);
  xtc_read_all(taps);
  xtc_check_converged("before the swap", taps, '1);

  // the same bank into the shadow, then the swap
  for (int k = 0; k < 33; k++) begin
    read_beam(2, "PEQ_ACTIVE", code, k);
    write_beam(2, "PEQ_SHADOW", code, k);
  end
  write_beam(2, "PEQ_SWAP", 32'h0000_0801);
  do begin
    bus.read_ok(xtc_addr(1, XtcStatus), status);
    polls++;
  end while (!status[5] && polls < 20);
  if (!status[5]) fail("beam 1: clear_upper never set after the swap of beam 2");
  bus.read_ok(xtc_addr(3, XtcStatus), status);
  if (!status[4] || status[5]) fail($sformatf("beam 3: XTC_STATUS %h during the swap", status));
  for (int m = 0; m < XtcTaps; m++) begin
    xtc_read_tap(1, 1, m, tap);
    if (tap != 0) fail($sformatf("beam 1 tap [1][%0d] at %h during the swap", m, tap));
    xtc_read_tap(3, 0, m, tap);
    if (tap != 0) fail($sformatf("beam 3 tap [0][%0d] at %h during the swap", m, tap));
  end
  xtc_read_tap(1, 0, XtcCentre, tap);
  if (tap == 0) fail("beam 1 lost its lower taps in the swap of beam 2");
  do read_beam(2, "STATUS", status); while (status[14]);
  xtc_wait_bits(1500);
  bus.read_ok(xtc_addr(1, XtcStatus), status);
  if (status[5]) fail("beam 1: clear_upper still set after the settling hold");

  xtc_wait_bits(10000);
  xtc_read_all(taps);
  xtc_check_converged("10,000 bits after the swap", taps, '1);
  xtc_finish('1);
endtask

// A calibration run with acquisition and sweep owns the canceller enables, holds them at 0 and
// refuses XTC_CTRL, and turns every canceller on as it ends. The sweep's only point is the
// bank that the beams already run.
task automatic test_xtc_calibrate();
  int skews[Beams][2] = '{
      '{0, xtc_skew_field(-2.6)},
      '{xtc_skew_field(1.4), xtc_skew_field(3.3)},
      '{xtc_skew_field(-0.3), xtc_skew_field(-1.2)},
      '{xtc_skew_field(2.2), 0}
  };
  xtc_taps_t taps;
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned start;
  bit checked_busy = 1'b0;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_configure("top4_xtc_mild", skews, XtcCtrlReset);
  for (int k = 0; k < 33; k++) begin
    read_beam(0, "PEQ_ACTIVE", value, k);
    bus.write_ok(preset_addr(0, k), value);
  end
  bus.write_ok(preset_addr(0, 33), 32'd8);
  bus.write_ok(CalSweepAddr, {4'h0, 4'(CalRetries), 16'h0000, 8'h01});
  write_reg("QM_CTRL", 32'h0000_0700);
  xtc_start_tracks("top4_xtc_mild");
  start = cycle;
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b1));

  forever begin
    bus.read_ok(CalStatusAddr, status);
    if (!status[0]) break;
    if (!checked_busy) begin
      checked_busy = 1'b1;
      expect_slverr_write(xtc_addr(2, XtcCtrl), XtcCtrlReset | 32'h3);
      bus.read_ok(xtc_addr(2, XtcCtrl), value);
      if (value !== XtcCtrlReset) fail($sformatf("XTC_CTRL of beam 2 reads %h while busy", value));
    end
    if (cycle - start > 60000) begin
      fail("calibration still busy after 30,000 bits");
      break;
    end
    core_clocks(200);
  end
  if (!checked_busy) fail("calibration was never seen busy");
  if (status[2:0] !== 3'b010)
    fail($sformatf("CAL_STATUS %h after the run, expected done without fail", status));
  for (int b = 0; b < Beams; b++) begin
    bus.read_ok(xtc_addr(b, XtcCtrl), value);
    if (value !== (XtcCtrlReset | 32'h3))
      fail($sformatf("beam %0d XTC_CTRL reads %h after the run", b, value));
  end
  $display("calibration ended at bit %0d", (cycle - start) / 2);

  xtc_wait_bits(12000);
  xtc_read_all(taps);
  xtc_check_converged("12,000 bits after the calibration", taps, '1);
  xtc_finish('1);
endtask
