// included in tb_nrc_rdc1

localparam int Acq20SignalBits = 6000;

// the bank that the floating-point receiver designs for the case, one hex code per line
task automatic load_designed_bank(string case_name);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s/dv/tests/cases/top_%s.json --out %s --seed %0d",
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
    write_beam("PEQ_SHADOW", 32'(code), count);
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
endtask

// start-up as the specification gives it: settings with the beam idle, the mode before the
// swap, the swap finished, then the enable
task automatic configure_read_with_bank(bit mode, int unsigned beats, string case_name);
  logic [31:0] status;
  frame_beats = beats;
  write_reg("CTRL", 32'h0000_0000 | mode);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", beats);
  load_designed_bank(case_name);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  do read_beam("STATUS", status); while (status[14]);
  write_reg("CTRL", 32'h0000_0100 | mode);
  record_mode = mode;
endtask

// acquisition at 20 dB from +-2 % and random phase with 2,048-bit frames. The first mark is
// at bit 960, so the next one at bit 3,008 is too late and the first must be taken.
task automatic test_acq_low_snr(string case_name, bit mode, real offset);
  int osr = mode ? 8 : 4;
  real bits_per_line = 2.0 * (1.0 + offset) / real'(osr);
  int freq_lock_bit = -1;
  int phase_lock_bit = -1;
  int first;
  logic [31:0] status;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  max_cycles = 64'(Acq20SignalBits) * (osr / 2) + 20000;
  open_traces();
  power_on();
  configure_read_with_bank(mode, 128, case_name);
  start_channel(case_name);

  // lock from polls of STATUS
  while (!u_afe.exhausted && phase_lock_bit < 0) begin
    read_beam("STATUS", status);
    if (status[2] && freq_lock_bit < 0) freq_lock_bit = int'(real'(u_afe.lines) * bits_per_line);
    if (status[3]) phase_lock_bit = int'(real'(u_afe.lines) * bits_per_line);
  end
  wait_channel_end();

  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  first = first_frame_position(meter);
  $display(
      "acq20: %0dx offset %.3f, frequency lock at bit %0d, phase lock at bit %0d, first frame at bit %0d",
      osr, offset, freq_lock_bit, phase_lock_bit, first);
  if (phase_lock_bit < 0) fail("no phase lock");
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// windowed-sinc bank with its cutoff at 0.6 of the bit rate, swapped in with the mode
task automatic load_lowpass_bank(bit mode, string case_name);
  string bank_path = {run_dir, "/bank.txt"};
  int fd;
  logic [9:0] code;
  int count = 0;
  logic [31:0] status;
  string command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s/dv/tests/cases/top_%s.json --out %s --lowpass 0.6",
      root_dir,
      root_dir,
      case_name,
      bank_path
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "low-pass bank failed for %s", case_name);
  fd = $fopen(bank_path, "r");
  if (fd == 0) $fatal(1, "cannot read %s", bank_path);
  while ($fscanf(
      fd, "%h", code
  ) == 1) begin
    write_beam("PEQ_SHADOW", 32'(code), count);
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
  write_beam("PEQ_SWAP", 32'h0000_0801);
  do read_beam("STATUS", status); while (status[14]);
endtask

// Acquisition alone under the calibration sequencer with the low-pass bank and the settle
// test at its acquisition setting, 2,048-bit frames. The beam must pass the phase step and
// find its first sync within 3,000 bits.
task automatic test_cal_settle(string case_name, bit mode);
  int unsigned bit_cycles = mode ? 4 : 2;
  longint unsigned start;
  logic [31:0] status;
  logic [31:0] result;
  int step;
  int last_step = 0;
  int first;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  max_cycles = 64'(6000) * bit_cycles + 20000;
  open_traces();
  power_on();
  frame_beats = 128;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", 128);
  load_lowpass_bank(mode, case_name);
  write_reg("TIM_SETTLE", 32'h0000_4061);
  write_reg("CTRL", 32'h0000_0100 | 32'(mode));
  record_mode = mode;
  start_channel(case_name);
  start = cycle;
  write_reg("CAL_CTRL", 32'h0000_0105);

  forever begin
    read_reg("CAL_STATUS", status);
    if (!status[0]) break;
    step = int'(status[6:4]);
    if (step != last_step)
      $display(
          "cycle %0d, bit %0d: step %0d, CAL_STATUS %h",
          cycle,
          (cycle - start) / bit_cycles,
          step,
          status
      );
    last_step = step;
    if (cycle - start > bit_cycles * 6400) begin
      fail($sformatf("sequencer still busy %0d bits after the start", (cycle - start) / bit_cycles
           ));
      break;
    end
  end
  read_reg("CAL_RESULT", result);
  $display("%s: CAL_STATUS %h, CAL_RESULT[0] %h by bit %0d", case_name, status, result,
           (cycle - start) / bit_cycles);
  if (status[2:0] !== 3'b010 || status[15:8] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done with no failed beam", status));
  if (result !== '0) fail($sformatf("CAL_RESULT[0] reads %h, expected 0", result));
  wait_channel_end();

  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  first = first_frame_position(meter);
  $display("%s: first sync at bit %0d", case_name, first);
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  bittrue_compare();
endtask

task automatic run_low_snr_test(string name);
  case (name)
    "acq20_4x_plus2": test_acq_low_snr("acq20_4x_plus2", 0, 0.02);
    "acq20_4x_minus2": test_acq_low_snr("acq20_4x_minus2", 0, -0.02);
    "acq20_8x_plus2": test_acq_low_snr("acq20_8x_plus2", 1, 0.02);
    "acq20_8x_minus2": test_acq_low_snr("acq20_8x_minus2", 1, -0.02);
    "fade_slow_20db_8x": test_fade("fade_slow_20db_8x", 1);
    "cal_settle_4x": test_cal_settle("cal_settle_4x", 0);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
