// included in tb_nrc_rdc1

`include "nrc_tb_lock_loss_checks.svh"

// reacquisition level 34 with the other TIM_TRACK fields at reset, and guard_pre 63, which a
// beam that sets the level needs
localparam logic [31:0] LockLossTimTrack = 32'h2280_0580;
localparam logic [31:0] LockLossSova = 32'h1C08_3FA2;
localparam int LockLossFrameBeats = 64;

// phase lock through the run: first fall and last rise after the event line, as afe lines
task automatic lock_loss_watch(longint event_line, output int falls, output longint fall_line,
                               output longint rise_line, output logic [31:0] final_status);
  logic [31:0] value;
  logic [ 9:0] shown;
  falls = 0;
  fall_line = -1;
  rise_line = -1;
  wait (u_afe.lines >= event_line);
  read_beam("STATUS", value);
  shown = value[9:0];
  $display("lock_loss: line %0d, event, %s", u_afe.lines, fade_status_text(value));
  if (value[3:2] != 2'b11)
    fail($sformatf("timing loop not locked at the event (STATUS %h)", value));
  while (!u_afe.exhausted) begin
    read_beam("STATUS", value);
    if (value[3] != shown[3]) begin
      if (!value[3]) begin
        falls++;
        if (fall_line < 0) fall_line = longint'(u_afe.lines);
      end else rise_line = longint'(u_afe.lines);
    end
    if (value[9:0] != shown) begin
      $display("lock_loss: line %0d, %s", u_afe.lines, fade_status_text(value));
      shown = value[9:0];
    end
  end
  final_status = value;
endtask

task automatic test_lock_loss(string case_name, bit mode);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  lock_loss_event_t found;
  longint starts[$];
  int mark_of[$];
  int falls;
  longint fall_line;
  longint rise_line;
  longint loss_bit;
  longint relock_bit;
  logic [31:0] status;
  int frame_bits = 16 * LockLossFrameBeats;
  real span = lock_loss_exit_span(LockLossTimTrack);
  int allowed;
  int errors;
  int realigned;
  longint span_end;
  int level_bit = plusarg_int("level_bit", 0);
  logic [31:0] tim_track = LockLossTimTrack | (32'(plusarg_int("reacq_confirm", 0)) << 12);

  open_traces();
  power_on();
  write_reg("SOVA", LockLossSova);
  write_reg("TIM_TRACK", level_bit > 0 ? tim_track & ~32'h3F00_0000 : tim_track);
  configure_read(mode, LockLossFrameBeats);
  start_channel(plusarg_string("channel", case_name));
  if (!lock_loss_read_event({run_dir, "/channel.events"}, found))
    $fatal(1, "no timing event in channel.events");
  lock_loss_read_marks({run_dir, "/channel.sync"}, starts);

  loss_bit = lock_loss_loss_bit(found, lock_loss_start_rate({run_dir, "/channel.json"}));
  $display("%s: %s at bit %0d (line %0d), loss of lock taken at bit %0d, exit span %.0f bits",
           case_name, found.kind, found.bit_index, found.line, loss_bit, span);

  // reacquisition level written after lock
  if (level_bit > 0) begin
    wait (u_afe.lines >= longint'(real'(level_bit) * lock_loss_start_rate(
        {run_dir, "/channel.json"}
    ) / 2.0));
    write_reg("TIM_TRACK", tim_track);
    $display("%s: reacquisition level written at bit %0d", case_name, level_bit);
  end

  lock_loss_watch(found.line - 64, falls, fall_line, rise_line, status);
  wait_channel_end();

  // exit from TRACK
  if (falls > 0) begin
    longint exit_bit = lock_loss_bit_at(found, fall_line);
    $display("%s: TRACK left at bit %0d, %0d bits after the loss, %0d exits", case_name, exit_bit,
             exit_bit - loss_bit, falls);
    if (real'(exit_bit - loss_bit) > span)
      fail($sformatf("TRACK left %0d bits after the loss, span %.0f", exit_bit - loss_bit, span));
  end else begin
    $display("%s: TRACK not left", case_name);
    if (found.kind == "step") fail("the frequency step did not take the loop out of TRACK");
  end
  if (status[3] !== 1'b1) fail($sformatf("phase lock not regained (STATUS %h)", status));
  relock_bit = rise_line >= 0 ? lock_loss_bit_at(found, rise_line) : found.bit_index;
  $display("%s: phase lock again from bit %0d", case_name, relock_bit);

  // the stream against the transmitted bits at the alignment of the marks
  frames = check_stream();
  meter  = measure_ber(frames);
  lock_loss_frame_marks(starts, meter, frame_bits, mark_of);

  // the span must close at the realigned mark, and its frame is checked with it
  allowed = found.kind == "step" ? 4 : (falls > 0 ? 0 : 1);
  if (lock_loss_realigned(
          sink.beats,
          frames.first_beat_of,
          mark_of,
          starts,
          meter,
          LockLossFrameBeats,
          found.bit_index,
          relock_bit,
          allowed,
          case_name,
          realigned
      ) != 0)
    fail("the stream did not realign on the mark grid after the relock");
  span_end = realigned >= 0 ? starts[realigned] + frame_bits : longint'(meter.tx.size());
  errors = lock_loss_unerased(
      sink.beats,
      frames.first_beat_of,
      mark_of,
      starts,
      meter,
      frame_bits,
      found.bit_index,
      span_end,
      case_name
  );
  if (errors != 0)
    fail($sformatf(
         "%0d unerased errors between the %s and the end of the realigned frame", errors, found.kind
         ));
  if (lock_loss_off_marks(
          sink.beats,
          frames.first_beat_of,
          mark_of,
          starts,
          meter,
          LockLossFrameBeats,
          found.bit_index,
          span_end,
          case_name
      ) != 0)
    fail($sformatf("a frame off its mark without a slip flag after the %s", found.kind));
  if (span_end < longint'(meter.tx.size()))
    void'(lock_loss_unerased(
        sink.beats,
        frames.first_beat_of,
        mark_of,
        starts,
        meter,
        frame_bits,
        span_end,
        longint'(meter.tx.size()),
        {
          case_name, " (after the span, not judged)"
        }
    ));
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask
