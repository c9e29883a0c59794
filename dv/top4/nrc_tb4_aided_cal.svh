// included in tb_nrc_rdc4 after nrc_tb4_acquire.svh

localparam logic [31:0] AidedCalSettle = 32'h0000_4061;
localparam int AidedCalPhaseBits = 820;
localparam int AidedCalCutoff = 8;

// masked beams from the name: _beam<b>, _beams<b><b>... or _four
function automatic logic [Beams-1:0] aided_cal_mask(string name);
  logic [Beams-1:0] mask = '0;
  int at = -1;
  if (name_has(name, "_four")) return '1;
  for (int i = 0; i + 5 <= name.len(); i++)
  if (name.substr(i, i + 4) == "_beam") begin
    at = i + 5;
    break;
  end
  if (at < 0) $fatal(1, "%s names no beam", name);
  if (at < name.len() && name[at] == "s") at++;
  while (at < name.len() && name[at] >= "0" && name[at] <= "9") begin
    int beam = int'(name[at]) - int'("0");
    if (beam >= Beams) $fatal(1, "%s names beam %0d", name, beam);
    mask[beam] = 1'b1;
    at++;
  end
  if (mask == '0) $fatal(1, "%s names no beam", name);
  return mask;
endfunction

// every track of the head at one offset, each with its own data and random phase, no crosstalk
task automatic aided_cal_channel(bit mode, real offset, int bits, output string case_path);
  string runs = plusarg_string("runs", "uniform");
  string command;
  int fd;
  case_path = {run_dir, "/case.json"};
  fd = $fopen(case_path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", case_path);
  $fdisplay(
      fd,
      "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 2048, \"snr_db\": %.2f, \"tracks\": %0d, \"freq_offset\": %.6f, \"run_distribution\": \"%s\"}",
      bits, mode ? 8 : 4, plusarg_real("snr_db", 26.0), Beams, offset, runs);
  $fclose(fd);
  command = $sformatf(
      "python3 %s/dv/model/channel.py %s --out %s/beam{beam} --seed %0d",
      root_dir,
      case_path,
      run_dir,
      seed
  );
  $display("channel: %s", command);
  if ($system(command) != 0) $fatal(1, "channel model failed for %s", case_path);
endtask

// the bank that the floating-point receiver designs for the case, into every shadow bank and,
// for a sweep, into preset 0, whose own cutoff code stays at its reset value
task automatic aided_cal_bank(string case_path, bit preset);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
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
    if (preset) bus.write_ok(preset_addr(0, count), 32'(code));
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
endtask

// channel bit of a beam's track at the current afe line
function automatic longint aided_cal_track_bit(int beam);
  real spb = channel_number($sformatf("%s/beam%0d.json", run_dir, beam), "samples_per_bit");
  real bit0 = channel_number($sformatf("%s/beam%0d.json", run_dir, beam), "bit0_time");
  return longint'((2.0 * real'(lock_loss_lines(beam)) - bit0) / spb);
endfunction

// An aided calibration run on a clean head: nrc_rdc4 at 26 dB, a bank designed for the channel,
// FRAME_LEN 128, HF_CTRL at its reset fields with aid_en, HF_PULL at reset, beam_en of the
// masked beams only, every track at +freq_offset with random phase. A name with _sweep sweeps
// preset 0 after the acquisition, and one with _settle writes TIM_SETTLE 0x0000_4061 first.
// +hf_aid=0 runs the same stimulus unaided.
task automatic test_aided_cal(string name);
  bit mode = name_has(name, "_8x");
  bit sweep = name_has(name, "_sweep");
  bit settle = name_has(name, "_settle");
  logic [Beams-1:0] mask = aided_cal_mask(name);
  bit aid = plusarg_int("hf_aid", 1) != 0;
  real offset = plusarg_real("freq_offset", 0.0);
  int clocks_per_bit = mode ? 4 : 2;
  int swept = sweep ? $countones(mask) : 0;
  int bits = 6000 + 8000 * swept;
  logic [31:0] ctrl = {20'h0, 4'(mask), 7'h0, mode};
  logic [31:0] hf_ctrl = HfCtrlReset | 32'(aid);
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] unmasked_status[Beams];
  string case_path;
  int step;
  int last_step = 0;
  longint count;
  longint acquired = -1;
  longint polled[Beams];
  longint locked_bit[Beams];
  longint readable[Beams];
  longint unsigned start;
  nrc_stream_checker frames[Beams];

  if (offset < -0.02 || offset > 0.02) $fatal(1, "+freq_offset %f outside +-2 %%", offset);
  $display("%s: mask %b, %s, %s, offset %.4f, HF_CTRL %h%s", name, mask, mode ? "8x" : "4x",
           sweep ? "sweep" : "acquisition only", offset, hf_ctrl,
           settle ? ", TIM_SETTLE 0x0000_4061" : "");
  afe_run = '0;
  open_traces();
  power_on();
  aided_cal_channel(mode, offset, bits, case_path);

  // settings with every beam idle, then the designed bank swapped in
  frame_beats = 128;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h3F);
  aided_cal_bank(case_path, sweep);
  for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SWAP", 32'(AidedCalCutoff << 8) | 32'h1);
  for (int b = 0; b < Beams; b++) begin
    longint unsigned wait_start = cycle;
    do read_beam(b, "STATUS", value); while (value[14] && cycle - wait_start < 4000);
    if (value[14] || value[12] !== mode)
      fail($sformatf("beam %0d: STATUS %h after the swap", b, value));
  end
  if (settle) write_reg("TIM_SETTLE", AidedCalSettle);
  bus.write_ok(HfCtrlAddr, hf_ctrl);
  write_reg("CTRL", ctrl);

  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;

  // the count is taken from the end of the start write, so it never runs ahead of the
  // sequencer's own count, which starts after the flush
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'(mask), 1'b1, sweep));
  start = cycle;
  for (int b = 0; b < Beams; b++) begin
    polled[b] = 0;
    locked_bit[b] = -1;
    readable[b] = aided_cal_track_bit(b);
    unmasked_status[b] = '0;
  end

  // steps, and the first poll of each masked beam that shows phase lock, in bits of the count
  forever begin
    bus.read_ok(CalStatusAddr, status);
    count = longint'(cycle - start) / clocks_per_bit;
    if (!status[0]) break;
    step = int'(status[6:4]);
    if (step != last_step)
      $display("cycle %0d, bit %0d: step %0d, CAL_STATUS %h", cycle, count, step, status);
    if (acquired < 0 && last_step != 0 && last_step <= 5 && step > 5) acquired = count;
    last_step = step;
    for (int b = 0; b < Beams; b++) begin
      read_beam(b, "STATUS", value);
      count = longint'(cycle - start) / clocks_per_bit;
      if (!mask[b]) begin
        unmasked_status[b] |= value;
        continue;
      end
      if (locked_bit[b] >= 0) continue;
      if (value[3]) begin
        locked_bit[b] = count;
        $display("beam %0d: phase lock seen at bit %0d of the count, the poll before at bit %0d",
                 b, count, polled[b]);
      end
      polled[b] = count;
    end
    if (afe_exhausted(0)) begin
      fail($sformatf("sequencer still busy at the end of the tracks, bit %0d of the count", count));
      break;
    end
  end
  if (acquired < 0) acquired = count;
  $display("%s: acquisition over by bit %0d, CAL_STATUS %h by bit %0d", name, acquired, status,
           count);

  // phase lock of every masked beam by bit 820 of the count, judged by the poll before the
  // first that shows it
  for (int b = 0; b < Beams; b++) begin
    if (!mask[b]) continue;
    if (locked_bit[b] < 0)
      fail($sformatf(
           "beam %0d: no phase lock seen while the sequencer ran (last poll at bit %0d)",
           b,
           polled[b]
           ));
    else if (polled[b] > AidedCalPhaseBits)
      fail($sformatf(
           "beam %0d: no phase lock at bit %0d of the count, limit %0d",
           b,
           polled[b],
           AidedCalPhaseBits
           ));
  end

  // done with no failed beam, a sweep result for every masked beam when swept, and nothing
  // for the beams left out
  if ((status & 32'h0000_FF77) !== 32'h0000_0002)
    fail($sformatf("CAL_STATUS %h after the run, expected done with no failed beam", status));
  for (int b = 0; b < Beams; b++) begin
    logic [31:0] expected = '0;
    bus.read_ok(CalResultAddr + 16'(4 * b), value);
    $display("beam %0d: CAL_RESULT %h", b, value);
    if (mask[b] && sweep) expected = 32'(AidedCalCutoff << 8) | 32'h0000_0008;
    if ((mask[b] && sweep) ? (value & 32'h0000_0F7F) !== expected : value !== expected)
      fail($sformatf(
           "CAL_RESULT[%0d] reads %h, expected %h%s",
           b,
           value,
           expected,
           (mask[b] && sweep) ? " in its fields below the jitter" : ""
           ));
    if (!mask[b] && unmasked_status[b][8:0] !== '0)
      fail($sformatf(
           "unmasked beam %0d: STATUS bits %h seen during the run, expected idle",
           b,
           unmasked_status[b][8:0]
           ));
  end
  read_reg("CTRL", value);
  if (value !== ctrl) fail($sformatf("CTRL %h after the run, expected %h", value, ctrl));
  bus.read_ok(HfStatusAddr, value);
  $display("%s: HF_STATUS %h at the end of the run", name, value);

  // first sync within 3,000 bits of the start and clean frames on the marks, no beat from an
  // unmasked beam
  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    nrc_ber_meter meter;
    if (!mask[b]) begin
      read_beam(b, "STATUS", value);
      if (sink[b].beats.size() != 0)
        fail($sformatf("unmasked beam %0d: %0d beats, expected none", b, sink[b].beats.size()));
      if (value[8:0] !== '0)
        fail($sformatf("unmasked beam %0d: STATUS %h at the end, expected idle", b, value));
      continue;
    end
    meter = measure_against(b, b, frames[b]);
    read_syncs(b, starts);
    acq_report_beam(b);
    acq_check(b, frames[b], meter, starts, readable[b], $sformatf("%s beam %0d", name, b));
  end
  acq_compare();
endtask
