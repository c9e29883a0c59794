// included in tb_top4

// lock settings for the crosstalk channel
localparam int XtalkPhLockThr = 160;
localparam int XtalkPhExitThr = 160;
localparam int XtalkPhExitShift = 7;
localparam int XtalkFdGridThr = 144;
localparam int XtalkFdWinShift = 6;
localparam int XtalkReacqLevel = 0;
localparam int XtalkKpTrackShift = 6;
localparam int XtalkKiTrackShift = 14;
localparam int XtalkGuardPre = 16;
localparam int XtalkFrameBeats = 128;
localparam int XtalkLimitBits = 3000;

function automatic bit name_has(string text, string part);
  for (int i = 0; i + part.len() <= text.len(); i++)
  if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
  return 1'b0;
endfunction

// a number of the channel model's json file, -1 when the key is missing
function automatic real channel_number(string path, string key);
  string pattern = {"\"", key, "\":"};
  string line;
  real value = -1.0;
  int fd = $fopen(path, "r");
  if (fd == 0) return -1.0;
  while ($fgets(
      line, fd
  ) != 0) begin
    for (int i = 0; i + pattern.len() <= line.len(); i++) begin
      if (line.substr(i, i + pattern.len() - 1) != pattern) continue;
      if ($sscanf(line.substr(i + pattern.len(), line.len() - 1), "%f", value) != 1) value = -1.0;
      $fclose(fd);
      return value;
    end
  end
  $fclose(fd);
  return -1.0;
endfunction

// one bank designed for the head, loaded and swapped in by every beam
task automatic load_head_bank(string case_path);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  logic [9:0] code;
  logic [31:0] status;
  int count = 0;
  int fd;
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s --out %s --seed %0d",
      root_dir,
      case_path,
      bank_path,
      seed
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "pre-equalizer design failed for %s", case_path);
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

  for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SWAP", 32'h0000_0801);
  for (int b = 0; b < Beams; b++) begin
    longint unsigned start = cycle;
    do read_beam(b, "STATUS", status); while (status[14] && cycle - start < 2000);
    if (status[14]) fail($sformatf("beam %0d: swap still pending after 2,000 cycles", b));
  end
endtask

// timing loop settings of every test on the crosstalk channel, each field open to a plusarg
function automatic logic [31:0] xtalk_tim_gain();
  return {
    3'b000,
    5'(plusarg_int("ki_trk_shift", XtalkKiTrackShift)),
    8'h09,
    3'b000,
    5'(plusarg_int("kp_trk_shift", XtalkKpTrackShift)),
    8'h02
  };
endfunction

function automatic logic [31:0] xtalk_tim_lock();
  return {
    4'h0,
    4'hD,
    8'(plusarg_int("ph_lock_thr", XtalkPhLockThr)),
    8'h80,
    4'h0,
    4'(plusarg_int("fd_win_shift", XtalkFdWinShift))
  };
endfunction

function automatic logic [31:0] xtalk_tim_track();
  return {
    2'b00,
    6'(plusarg_int("reacq_level", XtalkReacqLevel)),
    8'(plusarg_int("fd_grid_thr", XtalkFdGridThr)),
    4'h0,
    4'(plusarg_int("ph_exit_shift", XtalkPhExitShift)),
    8'(plusarg_int("ph_exit_thr", XtalkPhExitThr))
  };
endfunction

task automatic write_xtalk_lock();
  write_reg("TIM_GAIN", xtalk_tim_gain());
  write_reg("TIM_LOCK", xtalk_tim_lock());
  write_reg("TIM_TRACK", xtalk_tim_track());
  $display("xtalk lock: TIM_GAIN %h, TIM_LOCK %h, TIM_TRACK %h", xtalk_tim_gain(),
           xtalk_tim_lock(), xtalk_tim_track());
endtask

// settings with every beam idle, the head's bank, then every beam enabled
task automatic configure_xtalk_read(bit mode, string case_path);
  logic [31:0] sova;
  sova = {8'h1C, 8'h08, 2'b00, 6'(plusarg_int("guard_pre", XtalkGuardPre)), 8'hA2};
  frame_beats = XtalkFrameBeats;
  write_reg("CTRL", 32'h0000_0000 | mode);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", XtalkFrameBeats);
  write_reg("SOVA", sova);
  write_xtalk_lock();
  write_head_freq();
  $display("xtalk_acq: SOVA %h", sova);
  for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h3F);
  load_head_bank(case_path);
  write_reg("CTRL", 32'h0000_0F00 | mode);
endtask

// Every beam of a head with each neighbour at -16 dB acquires under the calibration sequencer
// from +-2 % and random phase, aided by the head frequency unless +hf_aid=0. The beams have no
// canceller, so the loops see the whole leak.
task automatic test_xtalk_acq(string name);
  string case_name = {"top4_", name};
  string case_path = plusarg_string(
      "case_file", $sformatf("%s/dv/tests/cases/%s.json", root_dir, case_name)
  );
  bit mode = name_has(name, "_8x_");
  string sign = name_has(name, "_plus2_") ? "+" : "-";
  int cycles_per_bit = mode ? 4 : 2;
  real samples_per_bit[Beams];
  real bit0_time[Beams];
  longint first_track[Beams];
  longint first_frequency[Beams];
  int track_exits[Beams];
  longint channel_start;
  longint run_end;
  logic [31:0] cal_status;
  logic [31:0] value;
  bit busy = 1'b1;
  int step;
  int last_step = 0;
  int steps_seen[$];
  string command;
  nrc_stream_checker frames[Beams];
  logic [Beams-1:0] silent;

  afe_run = '0;
  open_traces();
  power_on();

  // one channel run gives the four beams of the head
  command = $sformatf(
      "python3 %s/dv/model/channel.py %s --out '%s/beam{beam}' --seed %0d",
      root_dir,
      case_path,
      run_dir,
      seed
  );
  $display("channel: %s", command);
  if ($system(command) != 0) $fatal(1, "channel model failed for %s", case_path);
  max_cycles = 20000;
  for (int b = 0; b < Beams; b++) begin
    string meta = $sformatf("%s/beam%0d.json", run_dir, b);
    real   lines = channel_number(meta, "cycles");
    samples_per_bit[b] = channel_number(meta, "samples_per_bit");
    bit0_time[b] = channel_number(meta, "bit0_time");
    if (lines <= 0.0 || samples_per_bit[b] <= 0.0)
      $fatal(1, "channel timing of beam %0d not readable", b);
    max_cycles = max_cycles < longint'(lines) + 20000 ? longint'(lines) + 20000 : max_cycles;
    first_track[b] = -1;
    first_frequency[b] = -1;
    track_exits[b] = 0;
  end
  max_cycles += cycle;

  configure_xtalk_read(mode, case_path);
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
  channel_start = cycle;
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));

  // sequencer steps and the lock of every beam, polled until a source ends
  forever begin
    bit ended = 1'b0;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;

    if (busy) begin
      bus.read_ok(CalStatusAddr, cal_status);
      busy = cal_status[0];
      step = int'(cal_status[6:4]);
      if (busy) begin
        if (step < 1 || step > 5)
          fail($sformatf("CAL_STATUS %h: step %0d in acquisition", cal_status, step));
        if (step < last_step) fail($sformatf("step went back from %0d to %0d", last_step, step));
        if (step != last_step) steps_seen.push_back(step);
        last_step = step;
        if (cycle - channel_start > longint'(XtalkLimitBits + 200) * cycles_per_bit) begin
          fail($sformatf(
               "sequencer still busy %0d bits after the start",
               (cycle - channel_start) / cycles_per_bit
               ));
          busy = 1'b0;
        end
      end else begin
        run_end = cycle;
        $display("xtalk_acq: sequencer done by bit %0d, CAL_STATUS %h",
                 (run_end - channel_start) / cycles_per_bit, cal_status);
      end
    end

    for (int b = 0; b < Beams; b++) begin
      longint position;
      read_beam(b, "STATUS", value);
      position = longint'((real'(2 * (cycle - channel_start)) - bit0_time[b]) / samples_per_bit[b]);
      if (value[2] && first_frequency[b] < 0) first_frequency[b] = position;
      if (value[3] && first_track[b] < 0) first_track[b] = position;
      if (!value[3] && first_track[b] >= 0) begin
        if (track_exits[b] == 0 || plusarg_int("exit_log", 0))
          $display("beam %0d: out of TRACK by bit %0d, STATUS %h", b, position, value);
        track_exits[b]++;
      end
    end
  end

  if (busy) fail("the sources ended before the sequencer");
  if (cal_status[2:0] !== 3'b010 || cal_status[15:4] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done without fail", cal_status));
  if (steps_seen.size() == 0 || steps_seen[0] != 1 || steps_seen[$] != 5)
    fail($sformatf("steps seen %p, expected 1 first and 5 last", steps_seen));
  for (int b = 0; b < Beams; b++) expect_result(b, 32'h0);

  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    int first = -1;
    longint first_bit = -1;
    foreach (meter.frame_position[f]) if (meter.frame_position[f] >= 0 && first < 0) first = f;
    if (first >= 0) first_bit = meter.frame_position[first];
    $display(
        "xtalk_acq: beam %0d (%s2%%) first TRACK at bit %0d, first frame at source bit %0d, %0d polls out of TRACK after it, frequency lock at bit %0d",
        b, sign, first_track[b], first_bit, track_exits[b], first_frequency[b]);
    $display("beam %0d ber: %0d errors in %0d bits, %0d erased, %0d frames aligned, %0d not", b,
             meter.errors, meter.compared, meter.erased, meter.frames_aligned,
             meter.frames_unaligned);
    if (first_track[b] < 0 || first_track[b] > XtalkLimitBits)
      fail($sformatf("beam %0d: first TRACK at bit %0d, limit 3,000", b, first_track[b]));
    if (first_bit < 0) fail($sformatf("beam %0d: no frame matches its own source", b));
    else if (first_bit > XtalkLimitBits)
      fail($sformatf("beam %0d: first frame at bit %0d, limit 3,000", b, first_bit));
    if (track_exits[b] != 0)
      fail($sformatf("beam %0d: out of TRACK in %0d polls after reaching it", b, track_exits[b]));
    if (frames[b].truncated != 0 || frames[b].overflows != 0)
      fail($sformatf("beam %0d: truncation or overflow with a free stream", b));
    if (meter.frames_unaligned > 1)
      fail($sformatf("beam %0d: %0d frames do not match its source", b, meter.frames_unaligned));

    // a slip inside a frame leaves about half of the bits after it wrong
    if (meter.errors * 8 > meter.compared)
      fail($sformatf(
           "beam %0d: %0d errors in %0d bits, more than 1 in 8", b, meter.errors, meter.compared));
    if (grid_breaks(b, frames[b], meter) != 0)
      fail($sformatf("beam %0d: frames left the sync grid", b));
    for (int other = b - 1; other <= b + 1; other += 2)
    if (other >= 0 && other < Beams) check_foreign(b, other, frames[b], meter);
  end
  // the head confirmed by every beam
  read_reg("HF_STATUS", value);
  $display("xtalk_acq: HF_STATUS %h at the end", value);
  if (plusarg_int("hf_aid", 1) && (value[1:0] != 2'b11 || value[15:8] != 8'h0F))
    fail($sformatf("HF_STATUS %h at the end, expected H confirmed by every beam", value));

  // a beam that never found sync is replayed as one that must send no beat
  for (int b = 0; b < Beams; b++) silent[b] = sink[b].beats.size() == 0;
  bittrue_compare(silent);
endtask
