// included in tb_nrc_rdc4 after nrc_tb4_head_freq.svh

localparam int AcqLimitBits = 3000;
localparam logic [31:0] TimTrackReset = 32'h0080_0580;
localparam logic [31:0] TimSettleBlock64 = 32'h0000_2061;

typedef struct {
  longint first_sync;
  int off_grid;
  longint errors;
  longint compared;
} acq_result_t;

// a Hamming-windowed sinc with its cutoff in units of the bit rate, into every shadow bank
task automatic acq_load_sinc(bit mode, real cutoff);
  string case_path = {run_dir, "/bank.json"};
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
  fd = $fopen(case_path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", case_path);
  $fdisplay(fd, "{\"osr\": %0d}", mode ? 8 : 4);
  $fclose(fd);
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s --out %s --lowpass %.4f",
      root_dir,
      case_path,
      bank_path,
      cutoff
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "windowed sinc bank failed");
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

// reset settings but for the format: sync mark, frame length, events, and for 8x the mode
// taken with a swap of the reset bank. +sinc_cutoff swaps in a windowed sinc instead, and
// +tim_settle (hex) sets TIM_SETTLE.
task automatic acq_configure(bit mode, int unsigned beats, bit enable);
  logic [31:0] status;
  logic [31:0] settle;
  real cutoff = plusarg_real("sinc_cutoff", 0.0);
  frame_beats = beats;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", beats);
  for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h3F);
  if (plusarg_int("lms_en", 1) == 0) write_reg("LMS", LmsReset & ~32'h1);
  if ($value$plusargs("tim_settle=%h", settle)) write_reg("TIM_SETTLE", settle);
  if (cutoff > 0.0) acq_load_sinc(mode, cutoff);
  if (mode || cutoff > 0.0) begin
    for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SWAP", 32'h0000_0801);
    for (int b = 0; b < Beams; b++) begin
      longint unsigned start = cycle;
      do read_beam(b, "STATUS", status); while (status[14] && cycle - start < 4000);
      if (status[14] || status[12] !== mode)
        fail($sformatf("beam %0d: STATUS %h after the swap", b, status));
    end
  end
  if (enable) write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
endtask

// one channel call for the whole head, or one per beam with a seed of its own
task automatic acq_start(string case_name, bit head);
  if (head) lock_loss_start_head(case_name);
  else start_beams(case_name, '0);
endtask

task automatic acq_enable_at(bit mode, longint bit_index);
  real spb = channel_number($sformatf("%s/beam0.json", run_dir), "samples_per_bit");
  while (real'(lock_loss_lines(0)) * 2.0 < real'(bit_index) * spb) core_clocks(1);
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  $display("beams enabled at line %0d, bit %0d of beam 0", lock_loss_lines(0), bit_index);
endtask

// A frame that the meter cannot place, because no window of 96 bits holds 48 unerased ones, is
// on its mark when its unerased bits fit the mark given for it as a placed frame must fit, with
// at most one in eight wrong.
function automatic bit acq_fits_mark(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                                     input longint starts[$], input int f, input int mark_of[$]);
  int first = frames.first_beat_of[f];
  int stop = frames.first_beat_of[f+1];
  int kept = 0;
  int wrong = 0;
  if (f >= mark_of.size() || mark_of[f] < 0 || mark_of[f] >= starts.size()) return 1'b0;
  for (int i = first; i < stop; i++) begin
    for (int k = 0; k < 16; k++) begin
      longint nominal = starts[mark_of[f]] + 16 * (i - first) + k;
      if (sink[beam].beats[i].data[112+k]) continue;
      if (nominal >= meter.tx.size()) return 1'b0;
      kept++;
      if (byte'(sink[beam].beats[i].data[k]) != meter.tx[nominal]) wrong++;
    end
  end
  return kept >= 48 && wrong <= kept / 8;
endfunction

// Every complete frame with 48 or more unerased bits and no slip, unsynchronized or truncated
// flag must be placed exactly on a mark of its own source. Placed frames before a bit are left
// out. The packet open when the source ended is not judged. With mark_of
// given, a frame that the meter cannot place is judged at its given mark instead.
function automatic int acq_off_grid(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                                    input longint starts[$], input longint from, input string name,
                                    input int mark_of[$] = '{});
  bit mark[longint];
  int faults = 0;
  foreach (starts[j]) mark[starts[j]] = 1'b1;
  for (int f = 0; f + 1 < frames.first_beat_of.size(); f++) begin
    int first = frames.first_beat_of[f];
    int stop = frames.first_beat_of[f+1];
    logic [4:0] user = sink[beam].beats[first].user;
    longint position = meter.frame_position[f];
    int kept = 0;
    for (int i = first; i < stop; i++) kept += 16 - $countones(sink[beam].beats[i].data[127:112]);
    if (kept < 48 || user[3:1] != 3'b000) continue;
    if (position >= 0 && (position < from || mark.exists(position))) continue;
    if (position < 0 && acq_fits_mark(beam, frames, meter, starts, f, mark_of)) continue;
    if (faults < 6)
      $display(
          "%s: frame %0d (cycle %0d, %0d unerased bits, tuser %b) %s",
          name,
          f,
          sink[beam].beats[first].cycle,
          kept,
          user,
          position < 0 ? "matches no place of its source" : $sformatf(
              "placed at bit %0d, off its marks", position
          )
      );
    faults++;
  end
  return faults;
endfunction

// first frame on a mark, unflagged frames off the marks, and the unerased errors of the
// frames on their marks
task automatic acq_judge(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                         input longint starts[$], input string name, output acq_result_t result);
  bit mark[longint];
  foreach (starts[j]) mark[starts[j]] = 1'b1;
  result.first_sync = -1;
  result.errors = 0;
  result.compared = 0;
  result.off_grid = acq_off_grid(beam, frames, meter, starts, 0, name);
  for (int f = 0; f + 1 < frames.first_beat_of.size(); f++) begin
    longint position = meter.frame_position[f];
    if (position < 0 || !mark.exists(position)) continue;
    if (result.first_sync < 0) result.first_sync = position;
    for (int i = frames.first_beat_of[f]; i < frames.first_beat_of[f+1]; i++) begin
      for (int k = 0; k < 16; k++) begin
        longint nominal = position + 16 * (i - frames.first_beat_of[f]) + k;
        if (nominal >= meter.tx.size()) break;
        if (sink[beam].beats[i].data[112+k]) continue;
        result.compared++;
        if (byte'(sink[beam].beats[i].data[k]) != meter.tx[nominal]) result.errors++;
      end
    end
  end
  $display(
      "%s: first frame on a mark at bit %0d, %0d frames off the marks unflagged, %0d errors in %0d unerased bits",
      name, result.first_sync, result.off_grid, result.errors, result.compared);
endtask

// The first sync must come within 3,000 bits of the bit from which the track can be read,
// every frame must sit on its mark or carry a flag, and the bits on the marks must hold the
// error rate of the requirements' accuracy point (1e-3), far above that of 26 dB.
task automatic acq_check(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                         input longint starts[$], input longint readable, input string name);
  acq_result_t result;
  acq_judge(beam, frames, meter, starts, name, result);
  if (result.first_sync < 0) fail($sformatf("%s: no frame on a mark of its own source", name));
  else if (result.first_sync > readable + AcqLimitBits)
    fail($sformatf(
         "%s: first sync at bit %0d, %0d bits after bit %0d, limit 3,000",
         name,
         result.first_sync,
         result.first_sync - readable,
         readable
         ));
  if (result.off_grid != 0)
    fail($sformatf("%s: %0d frames off their marks without a flag", name, result.off_grid));
  if (result.errors * 1000 > result.compared)
    fail($sformatf(
         "%s: %0d unerased errors in %0d bits on the marks", name, result.errors, result.compared));
  if (frames.truncated != 0 || frames.overflows != 0)
    fail($sformatf("%s: truncation or overflow with a free stream", name));
endtask

// a beam that sent no beat is replayed as one that must send none
task automatic acq_compare();
  logic [Beams-1:0] silent;
  for (int b = 0; b < Beams; b++) silent[b] = sink[b].beats.size() == 0;
  bittrue_compare(silent);
endtask

task automatic acq_report_beam(int beam);
  logic [31:0] status;
  logic [31:0] value;
  string taps = "";
  read_beam(beam, "STATUS", status);
  for (int k = 0; k < 11; k++) begin
    read_beam(beam, "POSTEQ_COEF", value, k);
    taps = {taps, $sformatf(" %0d", $signed(value[15:0]))};
  end
  $display("beam %0d: STATUS %h at the end, POSTEQ_COEF%s", beam, status, taps);
endtask

// end of the first defect of a beam's track, the bit from which it can be read
function automatic longint acq_return_bit(int beam);
  hf_defect_t spans[$];
  hf_read_defects(beam, spans);
  if (spans.size() == 0) return 0;
  return spans[0].last;
endfunction

task automatic acq_check_all(string name, bit use_return);
  nrc_stream_checker frames[Beams];
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint readable = use_return ? acq_return_bit(b) : 0;
    read_syncs(b, starts);
    acq_report_beam(b);
    acq_check(b, frames[b], meter, starts, readable, $sformatf("%s beam %0d", name, b));
  end
endtask

// Each beam is enabled early on a weak track (10 %) or on noise alone, and its track comes
// to full amplitude later. Reset settings, so the LMS runs from the enable.
task automatic test_acq_weak_start(string name);
  bit mode = name_has(name, "_8x");
  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, 64, 1'b0);
  acq_start({"top4_", name}, 1'b1);
  acq_enable_at(mode, longint'(plusarg_int("enable_bit", 40)));
  wait_beams_end('0);
  acq_check_all(name, 1'b1);
  acq_compare();
endtask

// first bit of each beam's track at which STATUS shows phase lock, polled
task automatic acq_watch_lock(output longint locked_bit[Beams]);
  logic [31:0] value;
  real spb[Beams];
  real bit0[Beams];
  int left = Beams;
  for (int b = 0; b < Beams; b++) begin
    spb[b] = channel_number($sformatf("%s/beam%0d.json", run_dir, b), "samples_per_bit");
    bit0[b] = channel_number($sformatf("%s/beam%0d.json", run_dir, b), "bit0_time");
    locked_bit[b] = -1;
  end
  while (left > 0 && !afe_exhausted(
      0
  )) begin
    for (int b = 0; b < Beams; b++) begin
      if (locked_bit[b] >= 0) continue;
      read_beam(b, "STATUS", value);
      if (!value[3]) continue;
      locked_bit[b] = longint'((2.0 * real'(lock_loss_lines(b)) - bit0[b]) / spb[b]);
      $display("beam %0d: phase lock at bit %0d, STATUS %h", b, locked_bit[b], value);
      left--;
    end
  end
endtask

// Four beams enabled together on a steady signal at reset settings.
task automatic test_acq_steady(string name);
  bit mode = name_has(name, "_8x");
  bit head = plusarg_int("head", 0) != 0;
  longint locked_bit[Beams];
  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, plusarg_int("frame_beats", 64), 1'b0);
  if (plusarg_int("settle", 0) != 0) write_reg("TIM_SETTLE", TimSettleBlock64);
  if (plusarg_int("hf_aid", 0) != 0) bus.write_ok(HfCtrlAddr, HfCtrlReset | 32'h1);
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  acq_start({"top4_", name}, head);
  acq_watch_lock(locked_bit);
  wait_beams_end('0);
  acq_check_all(name, 1'b0);
  if (plusarg_int("hf_aid", 0) != 0) begin
    logic [31:0] value;
    bus.read_ok(HfStatusAddr, value);
    $display("%s: HF_STATUS %h at the end", name, value);
  end
  acq_compare();
endtask

// four tracks at one offset from the nominal rate, each with its own seed and random phase,
// on max-entropic run lengths or with +runs=uniform on lengths drawn uniformly from 3 to 9 bits
task automatic acq_start_offset(bit mode, real offset);
  string case_path = {run_dir, "/case.json"};
  string runs = plusarg_string("runs", "maxentropic");
  string command;
  int fd = $fopen(case_path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", case_path);
  $fdisplay(
      fd,
      "{\"bits\": 6000, \"osr\": %0d, \"frame_len\": 2048, \"snr_db\": %.2f, \"tracks\": 4, \"freq_offset\": %.6f, \"run_distribution\": \"%s\"}",
      mode ? 8 : 4, plusarg_real("snr_db", 26.0), offset, runs);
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
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
endtask

// Acquisition alone under the calibration sequencer from the reset bank, each beam at its own
// offset within +-2 % from the case file, or every beam at +freq_offset.
task automatic test_acq_cal(string name);
  bit mode = !name_has(name, "_4x");
  int clocks_per_bit = mode ? 4 : 2;
  real offset = plusarg_real("freq_offset", 1.0);
  logic [31:0] status;
  logic [31:0] value;
  int step;
  int last_step = 0;
  longint count;
  longint polled[Beams];
  longint locked_bit[Beams];
  longint unsigned start;
  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, plusarg_int("frame_beats", 64), 1'b1);
  if (offset < 1.0) acq_start_offset(mode, offset);
  else acq_start({"top4_", name}, 1'b1);
  // the count is taken from the end of the start write, so it never runs ahead of the
  // sequencer's own count, which starts after the flush
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
  start = cycle;
  for (int b = 0; b < Beams; b++) begin
    polled[b] = 0;
    locked_bit[b] = -1;
  end

  // steps, and the first poll of each beam that shows phase lock, in bits of the count
  forever begin
    bus.read_ok(CalStatusAddr, status);
    if (!status[0]) break;
    step  = int'(status[6:4]);
    count = longint'(cycle - start) / clocks_per_bit;
    if (step != last_step)
      $display("cycle %0d, bit %0d: step %0d, CAL_STATUS %h", cycle, count, step, status);
    last_step = step;
    for (int b = 0; b < Beams; b++) begin
      if (locked_bit[b] >= 0) continue;
      read_beam(b, "STATUS", value);
      count = longint'(cycle - start) / clocks_per_bit;
      if (value[3]) begin
        locked_bit[b] = count;
        $display("beam %0d: phase lock seen at bit %0d of the count, the poll before at bit %0d",
                 b, count, polled[b]);
        if (polled[b] > 820)
          fail($sformatf("beam %0d: no phase lock at bit %0d of the count, limit 820", b, polled[b]
               ));
      end
      polled[b] = count;
    end
    if (cycle - start > 6400 * clocks_per_bit) begin
      fail($sformatf(
           "sequencer still busy %0d bits after the start", (cycle - start) / clocks_per_bit));
      break;
    end
  end
  $display("%s: CAL_STATUS %h by bit %0d", name, status, (cycle - start) / clocks_per_bit);
  if (status[2:0] !== 3'b010 || status[15:8] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done with no failed beam", status));
  for (int b = 0; b < Beams; b++) expect_result(b, 32'h0);
  wait_beams_end('0);
  acq_check_all(name, 1'b0);
  acq_compare();
endtask

// Running beams change from 4x to 8x where their channel changes rate, with a bank designed
// for the 8x channel. Each part is a channel of its own, joined per beam.
task automatic test_acq_mode_change(string name);
  string first_case = {"top4_", name, "_4x"};
  string second_case = {"top4_", name, "_8x"};
  longint first_lines[Beams];
  longint first_bits[Beams];
  longint starts[Beams][$];
  logic [Beams-1:0] swapped = '0;
  nrc_stream_checker frames[Beams];

  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(1'b0, 64, 1'b1);
  for (int b = 0; b < Beams; b++) begin
    longint part[$];
    string command = $sformatf(
        {
          "python3 %s/dv/model/channel.py %s/dv/tests/cases/%s.json --out %s/first%0d --seed %0d",
          " && python3 %s/dv/model/channel.py %s/dv/tests/cases/%s.json --out %s/second%0d --seed %0d",
          " && cat %s/first%0d.wave %s/second%0d.wave > %s/beam%0d.wave",
          " && cat %s/first%0d.bits %s/second%0d.bits > %s/beam%0d.bits"
        },
        root_dir,
        root_dir,
        first_case,
        run_dir,
        b,
        seed + 101 * b,
        root_dir,
        root_dir,
        second_case,
        run_dir,
        b,
        seed + 101 * b + 53,
        run_dir,
        b,
        run_dir,
        b,
        run_dir,
        b,
        run_dir,
        b,
        run_dir,
        b,
        run_dir,
        b
    );
    $display("channel: %s", command);
    if ($system(command) != 0) $fatal(1, "channel model failed for beam %0d", b);
    first_lines[b] = longint'(channel_number($sformatf("%s/first%0d.json", run_dir, b), "cycles"));
    first_bits[b]  = longint'(channel_number($sformatf("%s/first%0d.json", run_dir, b), "bits"));
    lock_loss_read_marks($sformatf("%s/first%0d.sync", run_dir, b), starts[b]);
    lock_loss_read_marks($sformatf("%s/second%0d.sync", run_dir, b), part);
    foreach (part[j]) starts[b].push_back(part[j] + first_bits[b]);
    afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  end
  afe_run = '1;

  // the 8x bank goes to the shadow while the beams read at 4x
  while (lock_loss_lines(0) < first_lines[0] / 2) core_clocks(1);
  xtc_load_bank(second_case);
  write_reg("CTRL", 32'h0000_0F01);

  // each swap is requested 40 lines before its channel changes rate
  while (swapped != '1) begin
    for (int b = 0; b < Beams; b++) begin
      if (swapped[b] || lock_loss_lines(b) < first_lines[b] - 40) continue;
      write_beam(b, "PEQ_SWAP", 32'h0000_0801);
      swapped[b] = 1'b1;
      $display("beam %0d: swap to 8x at line %0d", b, lock_loss_lines(b));
    end
    core_clocks(1);
  end
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    string beam_name = $sformatf("%s beam %0d", name, b);
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    acq_result_t result;
    longint first_new = -1;
    bit mark[longint];
    acq_judge(b, frames[b], meter, starts[b], beam_name, result);
    foreach (starts[b][j]) mark[starts[b][j]] = 1'b1;
    foreach (meter.frame_position[f])
    if (first_new < 0 && meter.frame_position[f] >= first_bits[b] && mark.exists(
            meter.frame_position[f]
        ))
      first_new = meter.frame_position[f];
    acq_report_beam(b);
    $display("%s: first frame of the 8x part at bit %0d, %0d bits into it", beam_name, first_new,
             first_new - first_bits[b]);
    if (result.first_sync < 0 || result.first_sync > AcqLimitBits)
      fail($sformatf("%s: first sync at bit %0d, limit 3,000", beam_name, result.first_sync));
    if (first_new < 0 || first_new - first_bits[b] > AcqLimitBits)
      fail($sformatf(
           "%s: first 8x frame on a mark at bit %0d, limit %0d",
           beam_name,
           first_new,
           first_bits[b] + AcqLimitBits
           ));
    if (result.off_grid != 0)
      fail($sformatf("%s: %0d frames off their marks without a flag", beam_name, result.off_grid));
    if (result.errors * 1000 > result.compared)
      fail($sformatf(
           "%s: %0d unerased errors in %0d bits on the marks",
           beam_name,
           result.errors,
           result.compared
           ));
    if (frames[b].overflows != 0 || frames[b].truncated > 1)
      fail($sformatf(
           "%s: %0d overflows and %0d truncated frames, expected at most the one cut by the change",
           beam_name,
           frames[b].overflows,
           frames[b].truncated
           ));
  end
  acq_compare();
endtask
