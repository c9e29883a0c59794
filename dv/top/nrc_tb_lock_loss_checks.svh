// included by the lock loss tests of tb_nrc_rdc1 and tb_nrc_rdc4

typedef struct {
  string kind;
  longint bit_index;
  longint line;
  real time_samples;
  real samples_per_bit;
  real value;
} lock_loss_event_t;

// the first timing event of a channel case
function automatic bit lock_loss_read_event(string path, output lock_loss_event_t found);
  int fd = $fopen(path, "r");
  int count;
  found.kind = "";
  if (fd == 0) return 0;
  count = $fscanf(
      fd,
      "%s %d %d %f %f %f",
      found.kind,
      found.bit_index,
      found.line,
      found.time_samples,
      found.samples_per_bit,
      found.value
  );
  $fclose(fd);
  return count == 6;
endfunction

function automatic void lock_loss_read_marks(string path, ref longint starts[$]);
  int fd = $fopen(path, "r");
  longint frame;
  longint start;
  longint stop;
  longint start_line;
  starts.delete();
  if (fd == 0) return;
  while ($fscanf(fd, "%d %d %d %d", frame, start, stop, start_line) == 4) starts.push_back(start);
  $fclose(fd);
endfunction

// samples per bit at the start of a channel case, from the json the channel model writes
function automatic real lock_loss_start_rate(string path);
  int fd = $fopen(path, "r");
  string line;
  real value = 0.0;
  if (fd == 0) return 0.0;
  while ($fgets(line, fd)) if ($sscanf(line, " \"samples_per_bit\": %f", value) == 1) break;
  $fclose(fd);
  return value;
endfunction

// The loss is taken at the jump itself, or at the bit at which the step has moved the
// read-back half a bit against the clock before it.
function automatic longint lock_loss_loss_bit(lock_loss_event_t found, real rate_before);
  real drift;
  if (found.kind != "step") return found.bit_index;
  drift = (found.samples_per_bit - rate_before) / rate_before;
  if (drift < 0.0) drift = -drift;
  return found.bit_index + longint'($ceil(0.5 / drift));
endfunction

// transmitted bit whose start reaches the afe at a line after the event
function automatic longint lock_loss_bit_at(lock_loss_event_t found, longint line);
  return found.bit_index +
      longint'($floor((2.0 * real'(line) - found.time_samples) / found.samples_per_bit));
endfunction

// TRACK exit span of the timing unit, in bits, for errors spread evenly over one bit
function automatic real lock_loss_exit_span(logic [31:0] tim_track);
  int  threshold = int'(tim_track[7:0]);
  int  shift = int'(tim_track[11:8]);
  real ceiling;
  if (shift < 5) shift = 5;
  if (shift > 10) shift = 10;
  ceiling = real'((1 << shift) - 1);
  return 9.0 * ceiling / (2.0 - 3.0 * real'(threshold) / 256.0);
endfunction

// The mark of each frame is the transmitted mark nearest to the place that the meter found
// for it. When the meter found none, it is the mark after that of the frame before, or, with
// the frame lengths in beats given, the mark nearest to where the frame before ended, so that
// a frame cut short by a realignment does not move every later frame on by one mark.
function automatic void lock_loss_frame_marks(const ref longint starts[$],
                                              input nrc_ber_meter meter, input int frame_bits,
                                              ref int mark_of[$], input int lengths[$] = '{});
  int previous = -1;
  longint previous_end = -1;
  mark_of.delete();
  foreach (meter.frame_position[f]) begin
    int nearest = -1;
    longint position = meter.frame_position[f];
    if (position < 0) position = previous_end;
    if (position >= 0) begin
      longint best = longint'(frame_bits / 2) + 1;
      foreach (starts[j]) begin
        longint distance = starts[j] > position ? starts[j] - position : position - starts[j];
        if (distance < best) begin
          best = distance;
          nearest = j;
        end
      end
    end
    if (nearest < 0 && previous >= 0) nearest = previous + 1;
    mark_of.push_back(nearest);
    if (nearest >= 0) previous = nearest;
    previous_end = -1;
    if (nearest >= 0 && nearest < starts.size() && f < lengths.size())
      previous_end = (meter.frame_position[f] >= 0 ? meter.frame_position[f] : starts[nearest]) +
          16 * lengths[f];
  end
endfunction

// Beats of each frame of a stream, from the first beat of every frame and the beat count.
function automatic void lock_loss_frame_lengths(const ref int first_beat_of[$], input int beats,
                                                ref int lengths[$]);
  lengths.delete();
  foreach (first_beat_of[f])
  lengths.push_back((f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats) - first_beat_of[f]);
endfunction

// Unerased errors from transmitted bit first to last, every frame compared at its own mark.
// Every mark in the span must have reached the stream.
function automatic int lock_loss_unerased(
    const ref beat_rec_t beats[$], const ref int first_beat_of[$], const ref int mark_of[$],
    const ref longint starts[$], input nrc_ber_meter meter, input int frame_bits,
    input longint first, input longint last, input string name);
  int errors = 0;
  int erased = 0;
  longint first_error = -1;
  longint last_error = -1;
  bit delivered[] = new[starts.size()];
  foreach (first_beat_of[f]) begin
    int start = first_beat_of[f];
    int stop = f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats.size();
    int mark = mark_of[f];
    if (mark < 0 || mark >= starts.size()) continue;
    delivered[mark] = 1'b1;
    for (int i = 0; i < 16 * (stop - start) && i < frame_bits; i++) begin
      longint nominal = starts[mark] + i;
      logic [127:0] data = beats[start+i/16].data;
      if (nominal < first || nominal >= last || nominal >= meter.tx.size()) continue;
      if (data[112+i%16]) erased++;
      else if (byte'(data[i%16]) != meter.tx[nominal]) begin
        if (errors < 8) $display("%s: unerased error at bit %0d, frame %0d", name, nominal, f);
        if (first_error < 0) first_error = nominal;
        last_error = nominal;
        errors++;
      end
    end
  end
  foreach (starts[j]) begin
    if (starts[j] >= first && starts[j] + frame_bits <= last && !delivered[j]) begin
      $display("%s: the frame of the mark at bit %0d is missing in the stream", name, starts[j]);
      errors++;
    end
  end
  $display(
      "%s: %0d unerased errors and %0d erased bits from bit %0d to %0d (errors from %0d to %0d)",
      name, errors, erased, first, last, first_error, last_error);
  return errors;
endfunction

// Frames before the event sit on consecutive marks, and from the realigned frame on every full
// frame starts exactly at the next mark with no slip, unsynchronized or truncated flag. The
// realigned frame is the first one exactly on its mark at or after the first mark after the
// relock bit, and it must come within allowed marks of that mark. A frame too erased for the
// meter to place is taken on the mark after the frame before, where its bits are compared.
function automatic int lock_loss_realigned(
    const ref beat_rec_t beats[$], const ref int first_beat_of[$], const ref int mark_of[$],
    const ref longint starts[$], input nrc_ber_meter meter, input int frame_beats,
    input longint event_bit, input longint relock_bit, input int allowed, input string name,
    output int realigned);
  int faults = 0;
  int next_mark = -1;
  int last_mark = -1;
  realigned = -1;
  foreach (starts[j]) if (next_mark < 0 && starts[j] >= relock_bit) next_mark = j;
  if (next_mark < 0) begin
    $display("%s: no mark after the relock at bit %0d", name, relock_bit);
    return 1;
  end

  foreach (first_beat_of[f]) begin
    int stop = f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats.size();
    int length = stop - first_beat_of[f];
    logic [4:0] user = beats[first_beat_of[f]].user;
    int mark = mark_of[f];
    bit placed = meter.frame_position[f] >= 0;
    bit exact = mark >= 0 && mark < starts.size() && placed && meter.frame_position[f] == starts[mark];
    bit on_mark = exact || (!placed && mark >= 0 && mark < starts.size());
    bit complete = length == frame_beats;
    if (f + 1 == first_beat_of.size() && !complete) break;

    // before the event
    if (mark >= 0 && mark < starts.size() && starts[mark] + 16 * frame_beats <= event_bit) begin
      if (!on_mark || (last_mark >= 0 && mark != last_mark + 1) || user[3:1] != 3'b000) begin
        $display("%s: frame %0d before the event at bit %0d, mark %0d, tuser %b", name, f,
                 meter.frame_position[f], mark, user);
        faults++;
      end
      last_mark = mark;
      continue;
    end

    // the realigned frame
    if (realigned < 0) begin
      if (exact && mark >= next_mark && complete && user[3:2] == 2'b00) begin
        realigned = mark;
        last_mark = mark;
        $display(
            "%s: realigned at the mark at bit %0d, %0d marks after the first mark after the relock (tuser %b)",
            name, starts[mark], mark - next_mark, user);
        if (mark > next_mark + allowed) begin
          $display("%s: realignment later than %0d marks after the relock", name, allowed);
          faults++;
        end
      end
      continue;
    end

    // after it
    if (!on_mark || mark != last_mark + 1 || user[3:1] != 3'b000 || !complete) begin
      $display(
          "%s: frame %0d after the realignment at bit %0d, mark %0d after %0d, %0d beats, tuser %b",
          name, f, meter.frame_position[f], mark, last_mark, length, user);
      faults++;
    end
    last_mark = mark;
  end
  if (realigned < 0) begin
    $display("%s: the stream never realigned after the relock at bit %0d", name, relock_bit);
    faults++;
  end
  return faults;
endfunction

// A full frame that holds a bit from first to last, is placed by the meter off its own mark and
// carries neither tuser[1] nor tuser[2] has slipped unseen. The erased runs from first on, at
// the marks, are printed beside it.
function automatic int lock_loss_off_marks(
    const ref beat_rec_t beats[$], const ref int first_beat_of[$], const ref int mark_of[$],
    const ref longint starts[$], input nrc_ber_meter meter, input int frame_beats,
    input longint first, input longint last, input string name);
  int faults = 0;
  bit erased[longint];
  longint run_start = -1;
  int runs = 0;
  string text = "";
  foreach (first_beat_of[f]) begin
    int start = first_beat_of[f];
    int stop = f + 1 < first_beat_of.size() ? first_beat_of[f+1] : beats.size();
    int mark = mark_of[f];
    logic [4:0] user = beats[start].user;
    if (mark < 0 || mark >= starts.size()) continue;
    if (starts[mark] + 16 * frame_beats <= first || starts[mark] >= last) continue;
    for (int i = 0; i < 16 * (stop - start); i++) begin
      longint nominal = starts[mark] + i;
      if (nominal >= first && nominal < last)
        erased[nominal] = erased[nominal] | beats[start+i/16].data[112+i%16];
    end
    if (stop - start != frame_beats || meter.frame_position[f] < 0) continue;
    if (meter.frame_position[f] != starts[mark] && user[2:1] == 2'b00) begin
      $display(
          "%s: frame %0d of the mark at bit %0d delivered at bit %0d without a slip flag (tuser %b)",
          name, f, starts[mark], meter.frame_position[f], user);
      faults++;
    end
  end

  // erased runs
  for (longint n = first; n <= last; n++) begin
    bit here = n < last && erased.exists(n) && erased[n];
    if (here && run_start < 0) run_start = n;
    if (!here && run_start >= 0) begin
      if (runs < 6) text = {text, $sformatf(" %0d+%0d", run_start, n - run_start)};
      runs++;
      run_start = -1;
    end
  end
  $display(
      "%s: %0d erased runs from bit %0d (start+length):%s; %0d frames off their marks unflagged",
      name, runs, first, text, faults);
  return faults;
endfunction
