// included in tb_nrc_rdc4 after nrc_tb4_acquire.svh

localparam logic [31:0] ReacqSova = 32'h1C08_3FA2;
localparam int ReacqLevel = 34;
localparam int ReacqWriteBit = 6000;

// phase lock of every beam from a line on: the first fall and the last rise
longint reacq_fall_line[Beams];
longint reacq_rise_line[Beams];
int reacq_falls[Beams];

task automatic reacq_watch(longint from_line);
  logic [31:0] value;
  logic [Beams-1:0] locked = '1;
  for (int b = 0; b < Beams; b++) begin
    reacq_fall_line[b] = -1;
    reacq_rise_line[b] = -1;
    reacq_falls[b] = 0;
  end
  while (lock_loss_lines(0) < from_line) core_clocks(1);
  for (int b = 0; b < Beams; b++) begin
    read_beam(b, "STATUS", value);
    $display("beam %0d: line %0d, STATUS %h before the event", b, lock_loss_lines(b), value);
    if (value[3:2] != 2'b11)
      fail($sformatf("beam %0d: timing loop not locked before the event (STATUS %h)", b, value));
  end
  forever begin
    bit ended = 1'b0;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;
    for (int b = 0; b < Beams; b++) begin
      read_beam(b, "STATUS", value);
      if (value[3] == locked[b]) continue;
      locked[b] = value[3];
      if (!value[3]) begin
        reacq_falls[b]++;
        if (reacq_fall_line[b] < 0) reacq_fall_line[b] = lock_loss_lines(b);
      end else reacq_rise_line[b] = lock_loss_lines(b);
      $display("beam %0d: line %0d, STATUS %h", b, lock_loss_lines(b), value);
    end
  end
endtask

// A rate step or a half-bit jump on every beam at bit 9,000 after lock at +0.5 %, with the
// error level written once the beams are locked. Every bit from the event to the end of the
// realigned frame must be correct or erased.
task automatic test_reacq_event(string name);
  bit mode = name_has(name, "_8x");
  int confirm = plusarg_int("reacq_confirm", 1);
  int frame_bits = 1024;
  logic [31:0] track = TimTrackReset;
  nrc_stream_checker frames[Beams];
  lock_loss_event_t found[Beams];
  real rate_before[Beams];
  real spb;
  longint write_line;
  longint first_event_line = -1;
  string case_name = plusarg_string("channel", {"top4_", name});
  int write_cycle = plusarg_int("reacq_cycle", 0);

  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, frame_bits / 16, 1'b0);
  write_reg("SOVA", ReacqSova);
  if (plusarg_int("xtalk_lock", 0) != 0) begin
    write_xtalk_lock();
    track = xtalk_tim_track();
  end
  track[29:24] = '0;
  track[12] = 1'(confirm);
  write_reg("TIM_TRACK", track);
  if (plusarg_int("hf_aid", 0) != 0) bus.write_ok(HfCtrlAddr, HfCtrlReset | 32'h1);
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  start_beams(case_name, '0);
  for (int b = 0; b < Beams; b++) begin
    if (!lock_loss_read_event($sformatf("%s/beam%0d.events", run_dir, b), found[b]))
      $fatal(1, "no timing event for beam %0d", b);
    rate_before[b] = lock_loss_start_rate($sformatf("%s/beam%0d.json", run_dir, b));
    if (first_event_line < 0 || found[b].line < first_event_line) first_event_line = found[b].line;
    $display("beam %0d: %s at bit %0d, line %0d", b, found[b].kind, found[b].bit_index,
             found[b].line);
  end

  // error level on once every beam is locked
  spb = rate_before[0];
  write_line = longint'(real'(plusarg_int("reacq_bit", ReacqWriteBit)) * spb / 2.0);
  if (write_cycle > 0) write_line = longint'(write_cycle);
  while (lock_loss_lines(0) < write_line) core_clocks(1);
  track[29:24] = 6'(plusarg_int("reacq_level", ReacqLevel));
  write_reg("TIM_TRACK", track);
  $display("%s: TIM_TRACK %h written at line %0d", name, track, lock_loss_lines(0));

  reacq_watch(first_event_line - 64);
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    string beam_name = $sformatf("%s beam %0d", name, b);
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint starts[$];
    int mark_of[$];
    int realigned;
    int allowed;
    int errors;
    longint relock_bit;
    longint span_end;
    lock_loss_read_marks($sformatf("%s/beam%0d.sync", run_dir, b), starts);
    lock_loss_frame_marks(starts, meter, frame_bits, mark_of);
    if (reacq_falls[b] > 0)
      $display(
          "%s: TRACK left at bit %0d, %0d exits",
          beam_name,
          lock_loss_bit_at(
              found[b], reacq_fall_line[b]
          ),
          reacq_falls[b]
      );
    else $display("%s: TRACK not left", beam_name);
    relock_bit = reacq_rise_line[b] >= 0 ? lock_loss_bit_at(found[b], reacq_rise_line[b]) :
        found[b].bit_index;
    // the realigned frame closes the judged span, and +realign=1 also judges the realignment
    allowed = found[b].kind == "step" ? 4 : (reacq_falls[b] > 0 ? 0 : 1);
    if (lock_loss_realigned(
            sink[b].beats,
            frames[b].first_beat_of,
            mark_of,
            starts,
            meter,
            frame_bits / 16,
            found[b].bit_index,
            relock_bit,
            allowed,
            beam_name,
            realigned
        ) != 0) begin
      if (plusarg_int("realign", 0) != 0)
        fail($sformatf("%s: the stream did not realign on the mark grid after the relock", beam_name
             ));
      else
        $display(
            "%s: realignment not as lock_loss_jump4 requires, not judged by this test", beam_name
        );
    end
    span_end = realigned >= 0 ? starts[realigned] + frame_bits : longint'(meter.tx.size());
    errors = lock_loss_unerased(
        sink[b].beats,
        frames[b].first_beat_of,
        mark_of,
        starts,
        meter,
        frame_bits,
        found[b].bit_index,
        span_end,
        beam_name
    );
    if (errors != 0)
      fail($sformatf(
           "%s: %0d unerased errors between the %s and the end of the realigned frame",
           beam_name,
           errors,
           found[b].kind
           ));
    if (lock_loss_off_marks(
            sink[b].beats,
            frames[b].first_beat_of,
            mark_of,
            starts,
            meter,
            frame_bits / 16,
            found[b].bit_index,
            span_end,
            beam_name
        ) != 0)
      fail($sformatf(
           "%s: a frame off its mark without a slip flag after the %s", beam_name, found[b].kind));
  end
  acq_compare();
endtask

// full-depth lines of each dropout of a beam, and defect_o low in the judged cycles
localparam int DelaySpans = 16;

longint delay_first[Beams][DelaySpans];
longint delay_last[Beams][DelaySpans];
longint delay_rise[Beams][DelaySpans];
longint delay_first_low[Beams][DelaySpans];
int delay_low[Beams][DelaySpans];
int delay_judged[Beams][DelaySpans];
int delay_count[Beams];
bit delay_watch = 1'b0;
int delay_cycles = 32;
logic [Beams-1:0] delay_defect_last = '0;

always @(negedge clk) begin
  if (delay_watch) begin
    for (int b = 0; b < Beams; b++) begin
      longint line;
      line = lock_loss_lines(b) - 1;
      for (int d = 0; d < delay_count[b]; d++) begin
        if (line < delay_first[b][d] || line > delay_last[b][d]) continue;
        if (defect[b] === 1'b1 && delay_rise[b][d] < 0 &&
            (delay_defect_last[b] !== 1'b1 || line == delay_first[b][d]))
          delay_rise[b][d] = line;
        if (line >= delay_first[b][d] + longint'(delay_cycles)) begin
          delay_judged[b][d]++;
          if (defect[b] !== 1'b1) begin
            if (delay_low[b][d] == 0) delay_first_low[b][d] = line;
            delay_low[b][d]++;
          end
        end
      end
      delay_defect_last[b] = defect[b];
    end
  end
end

// Let t0 be the first cycle whose pair on adc_i is at the dropout's full depth, which is the
// line at which the channel's edge of the dropout ends. defect_o must be high from t0 + 32 at
// 4x or t0 + 64 at 8x to the last pair at full depth.
task automatic delay_load_spans(int beam);
  string meta = $sformatf("%s/beam%0d.json", run_dir, beam);
  real spb = channel_number(meta, "samples_per_bit");
  real bit0 = channel_number(meta, "bit0_time");
  real onset = channel_number(meta, "onset");
  hf_defect_t spans[$];
  if (spb <= 0.0 || onset < 0.0) $fatal(1, "channel timing of beam %0d not readable", beam);
  hf_read_defects(beam, spans);
  delay_count[beam] = 0;
  foreach (spans[d]) begin
    real full = bit0 + real'(spans[d].first) * spb + onset * spb;
    real ends = bit0 + real'(spans[d].last) * spb - onset * spb;
    int  n = delay_count[beam];
    if (n == DelaySpans) $fatal(1, "more than %0d dropouts on beam %0d", DelaySpans, beam);
    delay_first[beam][n] = longint'($ceil(full / 2.0));
    delay_last[beam][n] = longint'($floor((ends - 1.0) / 2.0));
    delay_rise[beam][n] = -1;
    delay_first_low[beam][n] = -1;
    delay_low[beam][n] = 0;
    delay_judged[beam][n] = 0;
    if (delay_last[beam][n] > delay_first[beam][n] + longint'(delay_cycles)) delay_count[beam]++;
  end
endtask

task automatic test_dropout_delay(string name);
  bit mode = name_has(name, "_8x");
  int judged = 0;
  int late = 0;
  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, 64, 1'b1);
  start_beams({"top4_", name}, '0);
  delay_cycles = mode ? 64 : 32;
  for (int b = 0; b < Beams; b++) delay_load_spans(b);
  delay_watch = 1'b1;
  wait_beams_end('0);
  delay_watch = 1'b0;

  for (int b = 0; b < Beams; b++) begin
    for (int d = 0; d < delay_count[b]; d++) begin
      judged++;
      $display(
          "beam %0d dropout %0d: full depth lines %0d to %0d, defect_o %s, low in %0d of %0d cycles from t0 + %0d on%s",
          b, d, delay_first[b][d], delay_last[b][d], delay_rise[b][d] < 0 ? "never high" : $sformatf
          ("high from t0 + %0d", delay_rise[b][d] - delay_first[b][d]), delay_low[b][d],
          delay_judged[b][d], delay_cycles, delay_low[b][d] == 0 ? "" : $sformatf
          (", first at t0 + %0d", delay_first_low[b][d] - delay_first[b][d]));
      if (delay_judged[b][d] == 0) fail($sformatf("beam %0d dropout %0d: no cycle judged", b, d));
      if (delay_low[b][d] != 0) late++;
    end
  end
  $display("%s: %0d of %0d dropouts with defect_o low after t0 + %0d", name, late, judged,
           delay_cycles);
  if (judged == 0) fail("no dropout judged");
  if (late != 0)
    fail($sformatf(
         "%s: defect_o low after t0 + %0d in %0d of %0d dropouts", name, delay_cycles, late, judged
         ));
  acq_compare();
endtask
