// included by tb_nrc_rdc4

// A frame that carries no slip, unsynchronized or truncated flag and whose unerased bits, in a
// window of 64, fit its source one or two bits away from its mark with a quarter of the errors
// or fewer has slipped inside the frame. A one-bit shift of run-length limited data only
// changes the bits at transitions, so six errors at the mark are enough. The meter places a
// frame by its first bits only, so such a frame is otherwise seen on its mark.
function automatic int rstep_hidden_slips(
    int beam, nrc_stream_checker frames, const ref int mark_of[$], const ref longint starts[$],
    input nrc_ber_meter meter, input longint from, input string name);
  int faults = 0;
  foreach (frames.first_beat_of[f]) begin
    int first = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
        sink[beam].beats.size();
    int mark = mark_of[f];
    logic [4:0] user = sink[beam].beats[first].user;
    bit slipped = 1'b0;
    if (mark < 0 || mark >= starts.size() || user[3:1] != 3'b000) continue;
    if (starts[mark] + 16 * (stop - first) <= from) continue;
    for (int window = 0; window < 16 * (stop - first) && !slipped; window += 32) begin
      int wrong[5] = '{0, 0, 0, 0, 0};
      int kept = 0;
      int best = 64;
      for (int i = window; i < window + 64 && i < 16 * (stop - first); i++) begin
        longint nominal = starts[mark] + i;
        logic [127:0] data = sink[beam].beats[first+i/16].data;
        if (nominal < from || nominal < 2 || nominal + 2 >= meter.tx.size() || data[112+i%16])
          continue;
        kept++;
        for (int d = -2; d <= 2; d++) if (byte'(data[i%16]) != meter.tx[nominal+d]) wrong[d+2]++;
      end
      if (kept < 48) continue;
      foreach (wrong[k]) if (k != 2 && wrong[k] < best) best = wrong[k];
      if (wrong[2] >= 6 && 4 * best <= wrong[2]) begin
        slipped = 1'b1;
        $display(
            "%s: frame %0d of the mark at bit %0d fits its source off the mark from bit %0d (%0d of %0d wrong at the mark, %0d off it, tuser %b)",
            name, f, starts[mark], starts[mark] + window, wrong[2], kept, best, user);
      end
    end
    if (slipped) faults++;
  end
  return faults;
endfunction

// Common bit-rate step on every beam, at 4x or 8x (+mode=1). A step whose new track rates all
// lie within the window of H, as read at the step, must keep every beam on its marks. Any other
// step is held to the recovery bound of the framer's loss limit and window plus one
// acquisition, with every bit from the step to the end of the realigned frame correct or erased.
// No unflagged frame after the step may leave its marks, not even part way.
task automatic test_hf_rstep(string case_name);
  nrc_stream_checker frames[Beams];
  longint step_bit = -1;
  longint reacq_bit = longint'(plusarg_int("reacq_bit", LockLossReacqBit));
  bit mode = 1'(plusarg_int("mode", 0));
  int loss_limit = 4;
  int window = 4;
  int frame_bits = 16 * plusarg_int("frame_beats", HfFrameBeats);
  longint bound = loss_limit * frame_bits + window + HfAcquireBits;
  longint recovered = -1;
  bit aided = plusarg_int("hf_aid", 1) != 0;
  bit confirmed_at_step;
  bit in_window = 1'b0;
  int held_at_step = 0;
  logic [31:0] track;
  logic [31:0] value;

  afe_run = '0;
  hf_polls.delete();
  hf_actions.delete();
  open_traces();
  hf_open_reads();
  power_on();
  hf_make_head({"top4_", case_name});
  hf_load_timing(mode ? 8 : 4);
  if (hf_segments[0].size() < 2) $fatal(1, "%s has no rate step", case_name);
  step_bit = hf_segments[0][1].bit_index;
  for (int b = 1; b < Beams; b++)
    if (hf_segments[b].size() < 2 || hf_segments[b][1].bit_index != step_bit)
      $fatal(1, "%s: the step is not common to every beam", case_name);
  if (reacq_bit >= step_bit) $fatal(1, "%s: reacq_level written after the step", case_name);

  // the lock loss settings
  write_reg("SOVA", LockLossSova);
  hf_configure({"top4_", case_name}, mode, '1, 1'(plusarg_int("canceller", 1)));
  track = xtalk_tim_track();
  track[29:24] = '0;
  track[12] = 1'(plusarg_int("reacq_confirm", 1));
  write_reg("TIM_TRACK", track);
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;

  track[29:24] = 6'(plusarg_int("reacq_level", LockLossReacqLevel));
  hf_schedule(0, reacq_bit, global_addr("TIM_TRACK"), track, "reacq_level on");
  hf_poll_to_bit(0, step_bit);
  hf_read(HfStatusAddr, value);
  confirmed_at_step = value[1:0] == 2'b11 && value[15:8] == 8'h0F;
  $display("%s: %0dx, step at bit %0d, HF_STATUS %h, bound %0d bits", case_name, mode ? 8 : 4,
           step_bit, value, bound);
  if (aided && plusarg_int("step_confirmed", 1) != 0 && !confirmed_at_step)
    fail($sformatf("HF_STATUS %h at the step, expected H confirmed by every beam", value));
  if (!aided && value[1:0] != 2'b00)
    fail($sformatf("HF_STATUS %h at the step, expected H invalid without aiding", value));

  // new track rates against the window of H
  if (aided && confirmed_at_step) begin
    logic [31:0] freq;
    int window_lsb = HfWindow * 256;
    hf_read(HfFreqAddr, freq);
    held_at_step = hf_signed20(freq);
    in_window = 1'b1;
    for (int b = 0; b < Beams; b++) begin
      int word = hf_word_of(hf_segments[b][1].samples_per_bit);
      $display("%s: beam %0d new track %0d, H %0d at the step", case_name, b, word, held_at_step);
      if (word - held_at_step > window_lsb || held_at_step - word > window_lsb) in_window = 1'b0;
    end
    $display("%s: the new rates are %s the window of %0d LSB", case_name,
             in_window ? "inside" : "not all inside", window_lsb);
  end
  hf_poll_until_end();
  wait_beams_end('0);

  if (aided && confirmed_at_step) begin
    longint dropped = hf_first_hf_bit(1, 1'b0, step_bit);
    longint again = dropped >= 0 ? hf_first_hf_bit(1, 1'b1, dropped) : -1;
    $display("%s: H dropped at bit %0d and confirmed again at bit %0d", case_name, dropped, again);
    if (in_window && hf_status_misses(
            step_bit, longint'(1) << 40, 32'h0000_0003, 32'h0000_0003, case_name
        ) != 0)
      fail("H not kept through a step inside the window");
  end

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    int mark_of[$];
    int realigned;
    int errors;
    longint span_end;
    longint relock = -1;
    string name = $sformatf("%s beam %0d", case_name, b);
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    int lengths[$];
    read_syncs(b, starts);
    lock_loss_frame_lengths(frames[b].first_beat_of, sink[b].beats.size(), lengths);
    lock_loss_frame_marks(starts, meter, frame_bits, mark_of, lengths);
    begin
      longint fall = hf_first_beam_bit(b, 3, 1'b0, step_bit);
      if (fall >= 0) relock = hf_first_beam_bit(b, 3, 1'b1, fall);
      if (relock < 0) relock = step_bit;
      $display("%s: phase lock lost at bit %0d, regained at bit %0d, %0d polls out of TRACK", name,
               fall, relock, hf_track_exits(b, step_bit, longint'(1) << 40));
    end
    // a frame erased whole cannot be placed, and it is taken on the mark after the one before
    if (in_window) begin
      longint from = step_bit;
      foreach (starts[j]) if (starts[j] <= step_bit) from = starts[j];
      realigned = -1;
      span_end  = longint'(meter.tx.size());
      if (hf_grid_faults(b, frames[b], meter, mark_of, starts, from, name) != 0)
        fail($sformatf("%s: the stream did not keep its marks", name));
      else recovered = recovered > step_bit ? recovered : step_bit;
    end else begin
      if (lock_loss_realigned(
              sink[b].beats,
              frames[b].first_beat_of,
              mark_of,
              starts,
              meter,
              frame_bits / 16,
              step_bit,
              relock,
              4,
              name,
              realigned
          ) != 0)
        fail($sformatf("%s: the stream did not realign on the mark grid", name));
      span_end = realigned >= 0 ? starts[realigned] + frame_bits : longint'(meter.tx.size());
    end
    errors = lock_loss_unerased(
        sink[b].beats,
        frames[b].first_beat_of,
        mark_of,
        starts,
        meter,
        frame_bits,
        step_bit,
        span_end,
        name
    );
    if (errors != 0)
      fail($sformatf("%s: %0d unerased errors from the step to bit %0d", name, errors, span_end));
    errors = acq_off_grid(b, frames[b], meter, starts, step_bit, name, mark_of);
    if (errors != 0)
      fail($sformatf("%s: %0d frames off their marks without a flag after the step", name, errors));
    errors = rstep_hidden_slips(b, frames[b], mark_of, starts, meter, step_bit, name);
    if (errors != 0)
      fail($sformatf("%s: %0d unflagged frames slipped part way after the step", name, errors));
    if (span_end < longint'(meter.tx.size()))
      void'(lock_loss_unerased(
          sink[b].beats,
          frames[b].first_beat_of,
          mark_of,
          starts,
          meter,
          frame_bits,
          span_end,
          longint'(meter.tx.size()),
          {
            name, " (after the realigned frame, not judged)"
          }
      ));
    if (realigned >= 0 && starts[realigned] > recovered) recovered = starts[realigned];
    $display("%s: realigned at bit %0d, %0d bits after the step", name,
             realigned >= 0 ? starts[realigned] : -1,
             realigned >= 0 ? starts[realigned] - step_bit : -1);
  end
  if (recovered < 0 || recovered - step_bit > bound)
    fail($sformatf(
         "%s: recovery %0d bits after the step, bound %0d", case_name, recovered - step_bit, bound
         ));

  // H back on the new rate
  if (aided) begin
    hf_read(HfStatusAddr, value);
    if (value[1:0] != 2'b11 || value[15:8] != 8'h0F)
      fail($sformatf("HF_STATUS %h at the end, expected H confirmed by every beam", value));
    hf_read(HfFreqAddr, value);
    begin
      int word = hf_word_of(hf_segments[1][1].samples_per_bit);
      int window_lsb = HfWindow * 256;
      $display("%s: HF_FREQ %0d at the end, beam 1 track %0d", case_name, hf_signed20(value), word);
      if (hf_signed20(value) - word > window_lsb || word - hf_signed20(value) > window_lsb)
        fail($sformatf(
             "HF_FREQ %0d more than the window from the new rate %0d", hf_signed20(value), word));
    end
  end
  hf_finish();
endtask

// one beat of transmitted bits, each with an LLR of its own sign (a 1 is negative)
function automatic beat_rec_t rstep_beat(nrc_ber_meter meter, longint first, logic [4:0] user,
                                         bit last);
  beat_rec_t beat;
  beat.cycle = 0;
  beat.data  = '0;
  beat.user  = user;
  beat.last  = last;
  for (int k = 0; k < 16; k++) begin
    bit value = first + k < meter.tx.size() ? meter.tx[first+k] != 0 : 1'b0;
    beat.data[k] = value;
    beat.data[16+6*k+:6] = value ? -6'sd20 : 6'sd20;
  end
  return beat;
endfunction

// The checks of the rate-step tests on streams built from the transmitted bits of beam 0,
// without the design. A clean stream must pass every check, and a frame that slips one bit
// part way must be caught unless it carries the slip flag.
task automatic test_hf_rstep_checks();
  longint starts[$];
  int frame_beats_here = HfFrameBeats;
  int frame_bits = 16 * frame_beats_here;
  int probe;
  nrc_ber_meter meter = new();
  hf_make_head("top4_hf_rstep_small_up");
  read_syncs(0, starts);
  if (!meter.load($sformatf("%s/beam0.bits", run_dir)) || starts.size() < 8)
    $fatal(1, "channel of the check test not readable");
  frame_beats = frame_beats_here;
  probe = starts.size() / 2;

  for (int kind = 0; kind < 3; kind++) begin
    nrc_stream_checker frames;
    nrc_ber_meter placed = new();
    int mark_of[$];
    int lengths[$];
    int realigned;
    int unerased;
    int off_grid;
    int slips;
    int faults;
    string name = $sformatf(
        "hf_rstep_checks %s", kind == 0 ? "clean" : kind == 1 ? "unflagged slip" : "flagged slip"
    );
    sink[0].beats.delete();
    foreach (starts[j]) begin
      if (starts[j] + frame_bits > meter.tx.size()) break;
      for (int i = 0; i < frame_beats_here; i++) begin
        logic [4:0] user = {3'b000, kind == 2 && j == probe, i == 0};
        longint first = starts[j] + 16 * i;
        if (kind != 0 && j == probe && i >= frame_beats_here / 2) first = first - 1;
        sink[0].beats.push_back(rstep_beat(meter, first, user, i == frame_beats_here - 1));
      end
    end

    frames = check_stream(0);
    placed.tx = meter.tx;
    placed.measure(sink[0].beats, frames.first_beat_of);
    lock_loss_frame_lengths(frames.first_beat_of, sink[0].beats.size(), lengths);
    lock_loss_frame_marks(starts, placed, frame_bits, mark_of, lengths);
    faults = lock_loss_realigned(
        sink[0].beats,
        frames.first_beat_of,
        mark_of,
        starts,
        placed,
        frame_beats_here,
        starts[2],
        starts[2],
        0,
        name,
        realigned
    );
    unerased = lock_loss_unerased(
        sink[0].beats,
        frames.first_beat_of,
        mark_of,
        starts,
        placed,
        frame_bits,
        starts[2],
        starts[3] + frame_bits,
        name
    );
    off_grid = acq_off_grid(0, frames, placed, starts, starts[2], name, mark_of);
    slips = rstep_hidden_slips(0, frames, mark_of, starts, placed, starts[2], name);
    $display(
        "%s: realignment faults %0d, unerased errors to the realigned frame %0d, frames off their marks %0d, part-way slips %0d",
        name, faults, unerased, off_grid, slips);
    if (kind == 0 && (faults != 0 || unerased != 0 || off_grid != 0 || slips != 0))
      fail($sformatf("%s: a check fired on a stream that is exactly on its marks", name));
    if (kind == 1 && slips != 1)
      fail($sformatf("%s: %0d part-way slips found, expected 1", name, slips));
    if (kind == 2 && slips != 0)
      fail($sformatf("%s: %0d part-way slips found in a flagged frame, expected 0", name, slips));
  end
  sink[0].beats.delete();
endtask
