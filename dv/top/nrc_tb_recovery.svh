// included in tb_nrc_rdc1

// traces keyed on the afe wave line, so that they line up with the channel's bit clock
bit record_mode;
byte unsigned gain_trace[$];
byte signed offset_trace[$];
bit defect_trace[$];
real strobe_time[$];
int eq_trace[$];
logic [31:0] target_value;

always @(negedge clk) begin
  if (afe_run && rst_n && u_afe.lines > 0 && !u_afe.exhausted) begin
    automatic longint line = longint'(u_afe.lines) - 1;
    if (longint'(gain_trace.size()) == line) begin
      gain_trace.push_back(gain_code);
      offset_trace.push_back(offset_code);
      defect_trace.push_back(defect === 1'b1);
    end
    if (nrc_tb_probe_pkg::strobe_valid[0] === 1'b1) begin
      automatic real word_offset = real'(nrc_tb_probe_pkg::strobe_mu[0]) / 256.0;
      if (record_mode) word_offset *= 2.0;
      else word_offset += real'(nrc_tb_probe_pkg::strobe_base[0]);
      strobe_time.push_back(2.0 * real'(line) + word_offset);
    end
    if (nrc_tb_probe_pkg::eq_valid[0] === 1'b1)
      eq_trace.push_back(int'(nrc_tb_probe_pkg::eq_sample[0]));
  end
end

task automatic clear_traces();
  gain_trace.delete();
  offset_trace.delete();
  defect_trace.delete();
  strobe_time.delete();
  eq_trace.delete();
endtask

// defect spans written by the channel model: type, start and end bit, start and end cycle
typedef struct {
  longint start_bit;
  longint end_bit;
  longint start_line;
  longint end_line;
} defect_span_t;

function automatic void read_defects(string path, ref defect_span_t spans[$]);
  int fd = $fopen(path, "r");
  string line;
  spans.delete();
  if (fd == 0) return;
  while ($fgets(
      line, fd
  )) begin
    string kind;
    defect_span_t span;
    if ($sscanf(
            line,
            "%s %d %d %d %d",
            kind,
            span.start_bit,
            span.end_bit,
            span.start_line,
            span.end_line
        ) == 5)
      spans.push_back(span);
  end
  $fclose(fd);
endfunction

// samples per bit of the channel, from the json the channel model writes
function automatic real read_samples_per_bit(string path);
  int fd = $fopen(path, "r");
  string line;
  real value = 0.0;
  if (fd == 0) return 0.0;
  while ($fgets(line, fd)) if ($sscanf(line, " \"samples_per_bit\": %f", value) == 1) break;
  $fclose(fd);
  return value;
endfunction

function automatic int median_of(int values[$]);
  values.sort();
  return values.size() == 0 ? 0 : values[values.size()/2];
endfunction

// target level of the transmitted bits ending at bit n, as the post-equalizer forms it
function automatic int target_level(nrc_ber_meter meter, longint n);
  int a = int'(target_value[3:0]);
  int b = int'(target_value[7:4]);
  int c = int'(target_value[11:8]);
  int s[5];
  for (int d = 0; d < 5; d++)
  s[d] = n - d >= 0 && n - d < meter.tx.size() ? 2 * meter.tx[n-d] - 1 : 0;
  if (target_value[16]) return 4 * (a * (s[0] + s[4]) + b * (s[1] + s[3]) + c * s[2]);
  return 4 * (a * (s[0] + s[3]) + b * (s[1] + s[2]));
endfunction

function automatic real error_power(nrc_ber_meter meter, longint shift, longint first_bit,
                                    longint last_bit);
  real sum = 0.0;
  int  count = 0;
  for (longint n = first_bit; n < last_bit; n++) begin
    longint i = n - shift;
    real e;
    if (i < 0 || i >= eq_trace.size() || n - 4 < 0 || n >= meter.tx.size()) continue;
    e = real'(target_level(meter, n) - eq_trace[i]);
    sum += e * e;
    count++;
  end
  return count < (last_bit - first_bit) / 2 ? -1.0 : sum / real'(count);
endfunction

// Judges one defect span by the rules of the interface specification, section Defect
// recovery, and returns the names of the failed checks, empty when it recovered.
function automatic string judge_recovery(nrc_stream_checker frames, nrc_ber_meter meter,
                                         defect_span_t span, real samples_per_bit, int frame_bits,
                                         bit report);
  string missed = "";
  int reference_codes[2][$];
  int gain_median;
  int offset_median;
  int worst_code[2] = '{0, 0};
  longint k;
  longint first_strobe = -1;
  real phase_reference = 0.0;
  real worst_phase = 0.0;
  int phase_count = 0;
  longint eq_shift = 0;
  real error_reference = -1.0;
  real worst_ratio = 0.0;
  int bit_errors;
  int erased;
  bit slip = 0;
  longint last_position = -1;
  bit defect_seen = 0;
  longint post_first = span.end_bit + 100;
  longint post_last = span.end_bit + 1100;

  // codes against the median before the defect
  for (longint n = span.start_bit - 1000; n < span.start_bit; n++) begin
    longint line = span.start_line + longint'($floor(
        real'(n - span.start_bit) * samples_per_bit / 2.0
    ));
    if (line < 0) continue;
    reference_codes[0].push_back(int'(gain_trace[line]));
    reference_codes[1].push_back(int'(offset_trace[line]));
  end
  gain_median   = median_of(reference_codes[0]);
  offset_median = median_of(reference_codes[1]);
  for (longint n = post_first; n < post_last; n++) begin
    longint line = span.end_line + longint'($floor(
        real'(n - span.end_bit) * samples_per_bit / 2.0
    ));
    int deviation;
    if (line >= gain_trace.size()) begin
      missed = {missed, " no-data"};
      break;
    end
    deviation = int'(gain_trace[line]) - gain_median;
    if (deviation < 0) deviation = -deviation;
    if (deviation > worst_code[0]) worst_code[0] = deviation;
    deviation = int'(offset_trace[line]) - offset_median;
    if (deviation < 0) deviation = -deviation;
    if (deviation > worst_code[1]) worst_code[1] = deviation;
  end
  if (worst_code[0] > 4) missed = {missed, " gain"};
  if (worst_code[1] > 4) missed = {missed, " offset"};

  // strobe phase, with strobe m deciding bit m + k from the reference on
  foreach (strobe_time[m]) begin
    if (strobe_time[m] >= 2.0 * real'(span.start_line) - 1000.0 * samples_per_bit) begin
      first_strobe = m;
      break;
    end
  end
  if (first_strobe < 0 || first_strobe >= strobe_time.size()) begin
    missed = {missed, " no-data"};
    k = 0;
  end else begin
    real position = real'(span.start_bit) + (strobe_time[first_strobe] - 2.0 * real'(span.start_line)) / samples_per_bit;
    k = longint'($floor(position + 0.5)) - first_strobe;
    for (longint n = span.start_bit - 1000; n < span.start_bit; n++) begin
      longint m = n - k;
      if (m < 0 || m >= strobe_time.size()) continue;
      phase_reference += real'(span.start_bit) + (strobe_time[m] - 2.0 * real'(span.start_line)) /
          samples_per_bit - real'(n);
      phase_count++;
    end
    if (phase_count > 0) phase_reference /= real'(phase_count);
    for (int block = 0; block < 40; block++) begin
      real sum = 0.0;
      real deviation;
      for (int j = 0; j < 25; j++) begin
        longint n = post_first + 25 * block + j;
        longint m = n - k;
        if (m >= strobe_time.size()) begin
          sum = 1.0e9;
          break;
        end
        sum += real'(span.start_bit) + (strobe_time[m] - 2.0 * real'(span.start_line)) /
            samples_per_bit - real'(n);
      end
      if (sum >= 1.0e9) begin
        missed = {missed, " no-data"};
        break;
      end
      deviation = sum / 25.0 - phase_reference;
      if ((deviation < 0 ? -deviation : deviation) > (worst_phase < 0 ? -worst_phase : worst_phase))
        worst_phase = deviation;
    end
    if (worst_phase > 0.5 || worst_phase < -0.5) slip = 1;
    else if (worst_phase > 0.15 || worst_phase < -0.15) missed = {missed, " timing"};
  end

  // equalized error power, with the target level aligned on the reference bits
  for (longint shift = k - 64; shift <= k + 64; shift++) begin
    real power = error_power(meter, shift, span.start_bit - 1000, span.start_bit);
    if (power >= 0.0 && (error_reference < 0.0 || power < error_reference)) begin
      error_reference = power;
      eq_shift = shift;
    end
  end
  if (error_reference <= 0.0) missed = {missed, " lms"};
  else begin
    for (int block = 0; block < 4; block++) begin
      real power = error_power(
          meter, eq_shift, post_first + 250 * block, post_first + 250 * (block + 1)
      );
      if (power < 0.0) begin
        missed = {missed, " no-data"};
        break;
      end
      if (power / error_reference > worst_ratio) worst_ratio = power / error_reference;
    end
    if (worst_ratio > 1.5) missed = {missed, " lms"};
  end

  // stream after recovery
  bit_errors = meter.errors_between(post_first, post_last);
  erased = meter.erased_between(post_first, post_last);
  if (bit_errors != 0 || erased != 0) missed = {missed, " errors"};

  // frames on the grid of the last frame before the defect, without flags
  for (int f = 0; f < meter.frame_position.size(); f++) begin
    longint position = meter.frame_position[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    logic [4:0] user = sink.beats[frames.first_beat_of[f]].user | sink.beats[stop-1].user;
    if (position < 0) continue;
    if (position < span.start_bit) begin
      last_position = position;
      continue;
    end
    if (position > post_last) break;
    if (user[3:1] != 0) slip = 1;
    if (last_position >= 0 && (position - last_position) % frame_bits != 0) slip = 1;
  end

  // the span after the defect must lie in placed frames, or its bits were never compared; a
  // frame that starts just before the span covers it as well as one that starts inside it
  if (!meter.covered(frames.first_beat_of, sink.beats.size(), post_first, post_last))
    missed = {missed, " no-frame"};
  if (slip) missed = {missed, " slip"};

  for (
      longint line = span.start_line;
      line < span.end_line + 200 && line < defect_trace.size();
      line++
  )
  if (defect_trace[line]) defect_seen = 1;
  if (!defect_seen) missed = {missed, " no-defect"};

  if (report || missed != "")
    $display(
        "recovery: bits %0d to %0d, gain %0d (median %0d), offset %0d (median %0d), phase %.3f bit, error power x%.2f of %.1f, %0d errors, %0d erased,%0s",
        span.start_bit,
        span.end_bit,
        worst_code[0],
        gain_median,
        worst_code[1],
        offset_median,
        worst_phase,
        worst_ratio,
        error_reference,
        bit_errors,
        erased,
        missed == "" ? " recovered" : missed
    );
  return missed;
endfunction

// per-line codes, strobe instants and equalized samples for a look after the run
function automatic void dump_traces();
  int fd;
  if (!plusarg_int("dump_traces", 0)) return;
  fd = $fopen({run_dir, "/codes.trace"}, "w");
  foreach (gain_trace[line])
  $fdisplay(fd, "%0d %0d %0d %0d", line, gain_trace[line], offset_trace[line], defect_trace[line]);
  $fclose(fd);
  fd = $fopen({run_dir, "/strobes.trace"}, "w");
  foreach (strobe_time[m]) $fdisplay(fd, "%0d %.4f", m, strobe_time[m]);
  $fclose(fd);
  fd = $fopen({run_dir, "/eq.trace"}, "w");
  foreach (eq_trace[i]) $fdisplay(fd, "%0d %0d", i, eq_trace[i]);
  $fclose(fd);
endfunction
