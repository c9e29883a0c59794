// included in tb_nrc_rdc1

// A frame with two unerased errors in its 1,024 bits is beyond a BER of 1e-3, so it is
// taken as a wrong frame rather than as noise.
localparam int WrongFrameErrors = 2;
localparam int RuleFrameBeats = 64;

function automatic real read_bit0_time();
  int fd = $fopen({run_dir, "/channel.json"}, "r");
  string line;
  real value = 0.0;
  bit found = 0;
  if (fd == 0) $fatal(1, "channel.json not readable");
  while (!found && $fgets(line, fd)) found = $sscanf(line, " \"bit0_time\": %f", value) == 1;
  $fclose(fd);
  if (!found) $fatal(1, "no bit0_time in channel.json");
  return value;
endfunction

function automatic real channel_samples_per_bit();
  real value = read_samples_per_bit({run_dir, "/channel.json"});
  if (value <= 0.0) $fatal(1, "no samples_per_bit in channel.json");
  return value;
endfunction

// first wave line whose pair lies at or after a transmitted bit, and the last one before it
function automatic longint line_after_bit(real bit_position);
  real start = read_bit0_time();
  real samples_per_bit = channel_samples_per_bit();
  return longint'($ceil((start + bit_position * samples_per_bit) / 2.0));
endfunction

function automatic longint line_before_bit(real bit_position);
  real start = read_bit0_time();
  real samples_per_bit = channel_samples_per_bit();
  return longint'($floor((start + bit_position * samples_per_bit - 1.0) / 2.0));
endfunction

function automatic longint bit_of_line(longint line);
  real start = read_bit0_time();
  real samples_per_bit = channel_samples_per_bit();
  return longint'($floor((2.0 * real'(line) - start) / samples_per_bit));
endfunction

// settings and bank of the read with the beam still disabled
task automatic prepare_read(bit mode, int unsigned beats);
  logic [31:0] status;
  frame_beats = beats;
  write_reg("CTRL", 32'h0000_0000 | mode);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", beats);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  do read_beam("STATUS", status); while (status[14]);
  record_mode = mode;
endtask

task automatic enable_beam(bit mode);
  write_reg("CTRL", 32'h0000_0100 | mode);
endtask

// Frames from the first sync on, each compared at the mark nearest to where the meter
// places it. Returns the number of wrong frames and missing marks.
function automatic int count_wrong_frames(nrc_stream_checker frames, nrc_ber_meter meter,
                                          longint last_bit, string name);
  longint starts[$];
  int mark_of[$];
  int first = -1;
  int last_mark = -1;
  int wrong = 0;
  int frame_bits = 16 * frame_beats;
  lock_loss_read_marks({run_dir, "/channel.sync"}, starts);
  lock_loss_frame_marks(starts, meter, frame_bits, mark_of);
  foreach (meter.frame_position[f]) begin
    if (first < 0 && meter.frame_position[f] >= 0) first = f;
  end
  if (first < 0) return 0;

  for (int f = first; f < frames.first_beat_of.size(); f++) begin
    int start = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    int mark = mark_of[f];
    int errors = 0;
    int erased = 0;
    int compared = 0;
    longint position = meter.frame_position[f];
    if (stop - start < int'(frame_beats)) continue;
    if (mark < 0 || mark >= starts.size()) begin
      wrong++;
      $display("%s: frame %0d matches no transmitted frame", name, f);
      continue;
    end
    if (starts[mark] + frame_bits > last_bit) break;
    for (int i = 0; i < frame_bits; i++) begin
      logic [127:0] data = sink.beats[start+i/16].data;
      if (data[112+i%16]) erased++;
      else begin
        compared++;
        if (byte'(data[i%16]) != meter.tx[starts[mark]+i]) errors++;
      end
    end
    if ((position >= 0 && position != starts[mark]) || errors >= WrongFrameErrors ||
        (position < 0 && compared > 0)) begin
      wrong++;
      if (wrong <= 8)
        $display(
            "%s: frame %0d at bit %0d, mark at bit %0d, %0d unerased errors, %0d erased, tuser %b",
            name,
            f,
            position,
            starts[mark],
            errors,
            erased,
            sink.beats[start].user
        );
    end
    for (int j = last_mark + 1; last_mark >= 0 && j < mark; j++) begin
      wrong++;
      $display("%s: the frame of the mark at bit %0d is missing", name, starts[j]);
    end
    if (mark > last_mark) last_mark = mark;
  end
  return wrong;
endfunction

// enable on a weak track or on noise, acquisition once the track is back
task automatic test_weak_enable(bit mode, real depth, int shortest, int longest);
  int return_bit = $urandom_range(longest, shortest);
  real offset = real'(int'($urandom_range(4000)) - 2000) / 100000.0;
  int bits = return_bit + 6000;
  int first;
  int wrong;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 1024, \"snr_db\": 26.0, \"freq_offset\": %.5f, \"defects\": [{\"type\": \"dropout\", \"start\": -64, \"length\": %0d, \"depth\": %.2f, \"onset\": 16}]}",
                     bits,
                     mode ? 8 : 4,
                     offset,
                     return_bit + 64,
                     depth
                     ));
  max_cycles = 64'(bits) * (mode ? 4 : 2) + 20000;
  open_traces();
  power_on();
  prepare_read(mode, RuleFrameBeats);
  start_channel_json();
  wait (u_afe.lines >= 100);
  enable_beam(mode);
  $display(
      "weak_enable: %0dx, offset %.5f, enabled at line %0d on the track at %.0f %%, back at bit %0d",
      mode ? 8 : 4, offset, u_afe.lines, 100.0 * depth, return_bit);
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  first  = first_frame_position(meter);
  $display("weak_enable: first frame at bit %0d, %0d bits after the return", first,
           first - return_bit);
  if (first < 0) fail("no frame matches the transmitted bits");
  else if (first - return_bit > 3000)
    fail($sformatf("first sync %0d bits after the track returned, limit 3,000", first - return_bit
         ));
  wrong = count_wrong_frames(frames, meter, meter.tx.size() - 200, "weak_enable");
  if (wrong != 0) fail($sformatf("%0d wrong or missing frames from the first sync on", wrong));
endtask

// every cycle of every dropout from the detection delay to the end of its full depth
task automatic test_dropout_delay(bit mode);
  int count = plusarg_int("dropouts", 4);
  real snr_db = plusarg_real("snr_db", 26.0);
  real offset = plusarg_real("freq_offset", 0.01);
  real depth = plusarg_real("depth", 0.1);
  string runs = plusarg_string("runs", "maxentropic");
  int onset = 16;
  int delay = mode ? 64 : 32;
  int position = 4500;
  int starts[$];
  int lengths[$];
  string items = "";
  int late = 0;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  for (int i = 0; i < count; i++) begin
    int length = $urandom_range(5000, 200);
    starts.push_back(position);
    lengths.push_back(length);
    items = $sformatf(
        "%s%s{\"type\": \"dropout\", \"start\": %0d, \"length\": %0d, \"depth\": %.2f, \"onset\": %0d}",
        items,
        i == 0 ? "" : ", ",
        position,
        length,
        depth,
        onset
    );
    position += length + $urandom_range(3500, 2200);
  end
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 1024, \"snr_db\": %.2f, \"freq_offset\": %.5f, \"run_distribution\": \"%s\", \"defects\": [%s]}",
                     position,
                     mode ? 8 : 4,
                     snr_db,
                     offset,
                     runs,
                     items
                     ));
  max_cycles = 64'(position) * (mode ? 4 : 2) + 20000;
  open_traces();
  power_on();
  configure_read(mode, RuleFrameBeats);
  start_channel_json();
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);

  foreach (starts[i]) begin
    longint full = line_after_bit(real'(starts[i] + onset));
    longint last = line_before_bit(real'(starts[i] + lengths[i] - onset));
    longint first_low = -1;
    int low = 0;
    for (longint line = full + delay; line <= last && line < defect_trace.size(); line++) begin
      if (defect_trace[line]) continue;
      low++;
      if (first_low < 0) first_low = line;
    end
    $display(
        "dropout_delay: dropout at bit %0d, %0d bits, t0 at line %0d, defect_o low in %0d cycles from t0 + %0d to line %0d, the first at t0 + %0d",
        starts[i], lengths[i], full, low, delay, last, first_low < 0 ? -1 : first_low - full);
    if (last >= defect_trace.size()) fail("defect trace ends inside a dropout");
    if (low != 0) late++;
  end
  if (late != 0)
    fail($sformatf(
         "defect_o low after t0 + %0d inside %0d of %0d dropouts", delay, late, starts.size()));
endtask

// after a 6 dB step of the level the loops may hold once, and never after they have
// followed the new level
task automatic test_level_step_holds(string case_name, bit mode, real scale);
  int step_bit = mode ? 5000 : 6000;
  longint step_line;
  longint follow_line = -1;
  longint merge_lines;
  bit gain_lost = 0;
  int clusters = 0;
  int late_holds = 0;
  longint cluster_end = -1;
  logic [31:0] status;
  open_traces();
  power_on();
  configure_read_with_bank(mode, RuleFrameBeats, case_name);
  start_channel(case_name);
  step_line   = line_after_bit(real'(step_bit));
  merge_lines = line_after_bit(real'(step_bit + 100)) - step_line;

  wait (u_afe.lines >= step_line - 64);
  read_beam("STATUS", status);
  $display("level_step: bit %0d, before the step, %s", step_bit, fade_status_text(status));
  if (status[3:0] != 4'b1111)
    fail($sformatf("loops not locked before the step (STATUS %h)", status));
  wait (u_afe.lines >= step_line);
  u_afe.amp_scale = scale;

  // the loops follow once both front-end locks are back after the gain loop left lock
  while (!u_afe.exhausted) begin
    read_beam("STATUS", status);
    if (!status[0]) gain_lost = 1;
    if (gain_lost && follow_line < 0 && status[1:0] == 2'b11) follow_line = u_afe.lines;
  end
  wait_channel_end();
  if (follow_line < 0) follow_line = gain_lost ? longint'(defect_trace.size()) : step_line;
  $display("level_step: level x %.2f at bit %0d, loops follow from bit %0d", scale, step_bit,
           bit_of_line(follow_line));

  for (longint line = step_line; line < defect_trace.size(); line++) begin
    if (!defect_trace[line] || defect_trace[line-1]) continue;
    if (cluster_end < 0 || line - cluster_end > merge_lines) begin
      clusters++;
      if (line >= follow_line) late_holds++;
    end
    cluster_end = line;
    while (cluster_end + 1 < defect_trace.size() && defect_trace[cluster_end+1]) cluster_end++;
    if (line >= follow_line)
      $display(
          "level_step: hold from bit %0d to %0d, after the loops followed",
          bit_of_line(
              line
          ),
          bit_of_line(
              cluster_end
          )
      );
    else
      $display("level_step: hold from bit %0d to %0d", bit_of_line(line), bit_of_line(cluster_end));
  end
  $display("level_step: %0d holds after the step, %0d after the loops followed", clusters,
           late_holds);
  if (late_holds != 0)
    fail($sformatf("%0d holds after the loops followed the new level", late_holds));
  if (clusters > 1) fail($sformatf("%0d separate holds after one level step", clusters));
endtask

// with every loop disabled the fade baseline must be the gain code of the good signal
task automatic test_fade_baseline_loops_off();
  logic [31:0] sova = reset_of("SOVA");
  int bits = 12000;
  int first = -1;
  int erased = 0;
  beat_rec_t decisions[$];
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": 4, \"frame_len\": 1024, \"snr_db\": 26.0, \"freq_offset\": 0.0, \"phase\": %.3f}",
                     bits,
                     plusarg_real(
                         "phase", 0.5
                     )
                     ));
  max_cycles = 64'(bits) * 2 + 20000;
  open_traces();
  power_on();
  write_reg("FE_CTRL", reset_of("FE_CTRL") & ~32'h3);
  write_reg("TIM_CTRL", reset_of("TIM_CTRL") & ~32'h1);

  // a fade level of one quarter LSB lies below the error average of any noisy signal
  sova[29:24] = 6'd1;
  write_reg("SOVA", sova);
  prepare_read(0, RuleFrameBeats);
  start_channel_json();
  wait (u_afe.lines >= 200);
  enable_beam(0);
  wait_channel_end();

  frames = check_stream();
  void'(measure_ber(frames));

  // erased frames are placed by their hard decisions, which the erasure flag leaves in place
  foreach (sink.beats[i]) begin
    beat_rec_t beat = sink.beats[i];
    beat.data[127:112] = '0;
    decisions.push_back(beat);
  end
  meter = new();
  if (!meter.load({run_dir, "/channel.bits"})) $fatal(1, "transmitted bits not readable");
  meter.measure(decisions, frames.first_beat_of);
  $display("fade_baseline: decisions %0d errors in %0d bits, %0d frames placed, %0d not",
           meter.errors, meter.compared, meter.frames_aligned, meter.frames_unaligned);
  if (meter.frames_aligned < 4 || meter.ber() > 1e-3)
    fail("the decisions do not match the transmitted bits closely enough to judge erasures");

  foreach (frames.first_beat_of[f]) begin
    int start = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    longint position = meter.frame_position[f];
    if (position < 0) continue;
    for (int i = 0; i < 16 * (stop - start); i++) begin
      logic [127:0] data = sink.beats[start+i/16].data;
      longint nominal = position + i;
      if (nominal >= meter.tx.size() - 200) break;
      if (data[112+i%16] && byte'(data[i%16]) == meter.tx[nominal]) begin
        if (erased == 0) first = int'(nominal);
        erased++;
      end
    end
  end
  $display(
      "fade_baseline: %0d good bits erased, the first at bit %0d, defect_o high for %0d cycles",
      erased, first, defect_cycles);
  if (erased != 0) fail($sformatf("%0d good bits erased with the loops disabled", erased));
endtask

// a loop disabled in a dropout hold follows FE_INIT, and the loop still enabled stays held
task automatic test_fe_init_in_hold(bit offset_loop);
  logic [7:0] gain_init = 8'd150;
  logic [7:0] offset_init = 8'd12;
  longint dropout_end;
  logic [7:0] held_code;
  int moved = 0;
  int off_init = 0;
  int checked = 0;
  write_channel_json(
      "{\"bits\": 12000, \"osr\": 4, \"frame_len\": 1024, \"snr_db\": 26.0, \"freq_offset\": 0.01, \"defects\": [{\"type\": \"dropout\", \"start\": 5000, \"length\": 3000, \"depth\": 0.1, \"onset\": 16}]}");
  max_cycles = 12000 * 2 + 20000;
  open_traces();
  power_on();
  write_beam("FE_INIT", {16'h0, offset_init, gain_init});
  configure_read(0, RuleFrameBeats);
  start_channel_json();
  dropout_end = line_before_bit(8000.0 - 16.0);

  wait (u_afe.lines >= line_after_bit(5016.0));
  while (defect !== 1'b1 && u_afe.lines < dropout_end) @(posedge clk);
  if (defect !== 1'b1) begin
    fail("no hold in the dropout");
    wait_channel_end();
    return;
  end
  core_clocks(200);
  if (defect !== 1'b1) fail("the hold ended early in the dropout");
  held_code = offset_loop ? gain_code : offset_code;
  write_reg("FE_CTRL", reset_of("FE_CTRL") & ~(offset_loop ? 32'h2 : 32'h1));
  $display("fe_init_in_hold: %s loop disabled at line %0d in the hold, codes %0d %0d",
           offset_loop ? "offset" : "gain", u_afe.lines, gain_code, $signed(offset_code));
  core_clocks(16);

  while (defect === 1'b1 && u_afe.lines < dropout_end) begin
    logic [7:0] disabled_code = offset_loop ? offset_code : gain_code;
    logic [7:0] enabled_code = offset_loop ? gain_code : offset_code;
    checked++;
    if (disabled_code !== (offset_loop ? offset_init : gain_init)) off_init++;
    if (enabled_code !== held_code) moved++;
    @(posedge clk);
  end
  $display("fe_init_in_hold: %0d cycles checked, %0d off FE_INIT, %0d with the held code moved",
           checked, off_init, moved);
  if (checked < 1000) fail($sformatf("hold lasted only %0d cycles after the write", checked));
  if (off_init != 0) fail($sformatf("disabled loop off FE_INIT in %0d cycles", off_init));
  if (moved != 0) fail($sformatf("held loop moved in %0d cycles of the hold", moved));
  wait_channel_end();
endtask

task automatic run_rule_test(string name);
  case (name)
    "weak_enable_4x": test_weak_enable(0, 0.1, 200, 700);
    "weak_enable_8x": test_weak_enable(1, 0.1, 200, 700);
    "noise_enable_4x": test_weak_enable(0, 0.0, 300, 3000);
    "noise_enable_8x": test_weak_enable(1, 0.0, 300, 3000);
    "dropout_delay_4x": test_dropout_delay(0);
    "dropout_delay_8x": test_dropout_delay(1);
    "level_rise_20db": test_level_step_holds("level_step_20db", 0, 2.0);
    "level_fall_20db": test_level_step_holds("level_step_20db", 0, 0.5);
    "level_rise_32db": test_level_step_holds("level_step_32db", 0, 2.0);
    "level_fall_32db": test_level_step_holds("level_step_32db", 0, 0.5);
    "level_rise_8x_20db": test_level_step_holds("level_step_8x_20db", 1, 2.0);
    "level_fall_8x_20db": test_level_step_holds("level_step_8x_20db", 1, 0.5);
    "level_drop_20db": test_level_step_holds("level_drop_20db", 0, 1.0);
    "level_drop_8x_20db": test_level_step_holds("level_drop_8x_20db", 1, 1.0);
    "level_drop_model_20db": test_level_step_holds("level_drop_model_20db", 0, 1.0);
    "fade_baseline_loops_off": test_fade_baseline_loops_off();
    "fe_init_in_hold_gain": test_fe_init_in_hold(0);
    "fe_init_in_hold_offset": test_fe_init_in_hold(1);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
