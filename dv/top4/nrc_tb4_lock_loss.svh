// included in tb_nrc_rdc4

`include "nrc_tb_lock_loss_checks.svh"

// The timing loop takes the crosstalk settings with reacq_level at 0, and the level is written
// at bit LockLossReacqBit, once the canceller has converged, because before that the error
// average of a locked beam reaches the level. guard_pre is 63, because the average reaches the
// level 50 to 70 bits after the first mistimed bit. reacq_confirm is set, because a loop that
// declares lock on a wrong frequency makes the framer realign at every mark.
localparam logic [31:0] LockLossSova = 32'h1C08_3FA2;
localparam int LockLossReacqLevel = 32;
localparam int LockLossReacqBit = 16000;
localparam logic [31:0] LockLossXtcCtrl = 32'h0014_0403;
localparam int LockLossFrameBeats = 32;
localparam int LockLossBeam = 1;

// aided runs poll HF_STATUS beside the beam and count every poll that breaks the head's rules
bit lock_loss_aided = 1'b0;
bit lock_loss_common = 1'b0;
int lock_loss_hf_polls;
int lock_loss_hf_invalid;
int lock_loss_hf_others;
int lock_loss_hf_unaided;

// Skew fields of the lower and upper neighbour of each beam, -round(s) for a channel skew of
// s bits. The fields of the missing neighbours of the outer beams are reserved and written 0.
localparam int LockLossSkew[Beams][2] = '{'{0, -3}, '{3, 8}, '{8, -2}, '{-1, 0}};

// short LMS error average of the fade unit, and whether it is running in this cycle
function automatic int lock_loss_error_average(int beam);
  case (beam)
    0: return int'(u_dut.u_core.g_beam[0].u_beam.u_fade.reacq_average_q);
    1: return int'(u_dut.u_core.g_beam[1].u_beam.u_fade.reacq_average_q);
    2: return int'(u_dut.u_core.g_beam[2].u_beam.u_fade.reacq_average_q);
    default: return int'(u_dut.u_core.g_beam[3].u_beam.u_fade.reacq_average_q);
  endcase
endfunction

function automatic bit lock_loss_average_running(int beam);
  case (beam)
    0:
    return u_dut.u_core.g_beam[0].u_beam.u_fade.locked_i === 1'b1 &&
        u_dut.u_core.g_beam[0].u_beam.u_fade.unreliable_i === 1'b0;
    1:
    return u_dut.u_core.g_beam[1].u_beam.u_fade.locked_i === 1'b1 &&
        u_dut.u_core.g_beam[1].u_beam.u_fade.unreliable_i === 1'b0;
    2:
    return u_dut.u_core.g_beam[2].u_beam.u_fade.locked_i === 1'b1 &&
        u_dut.u_core.g_beam[2].u_beam.u_fade.unreliable_i === 1'b0;
    default:
    return u_dut.u_core.g_beam[3].u_beam.u_fade.locked_i === 1'b1 &&
        u_dut.u_core.g_beam[3].u_beam.u_fade.unreliable_i === 1'b0;
  endcase
endfunction

function automatic longint lock_loss_lines(int beam);
  case (beam)
    0: return longint'(g_beam[0].u_afe.lines);
    1: return longint'(g_beam[1].u_afe.lines);
    2: return longint'(g_beam[2].u_afe.lines);
    default: return longint'(g_beam[3].u_afe.lines);
  endcase
endfunction

// one channel call writes every beam of the head
task automatic lock_loss_start_head(string case_name);
  string command = $sformatf(
      "python3 %s/dv/model/channel.py %s/dv/tests/cases/%s.json --out %s/beam{beam} --seed %0d",
      root_dir,
      root_dir,
      case_name,
      run_dir,
      seed
  );
  $display("channel: %s", command);
  if ($system(command) != 0) $fatal(1, "channel model failed for %s", case_name);
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
endtask

task automatic lock_loss_configure();
  logic [31:0] sova = LockLossSova;
  logic [31:0] track = xtalk_tim_track();
  sova[13:8] = 6'(plusarg_int("guard_pre", int'(LockLossSova[13:8])));
  write_reg("SOVA", sova);
  write_xtalk_lock();
  if (lock_loss_aided) write_head_freq();
  track[29:24] = '0;
  track[12] = 1'(plusarg_int("reacq_confirm", 1));
  write_reg("TIM_TRACK", track);

  // a build without the canceller refuses these writes, and the run goes on uncancelled so
  // that the lock loss checks still report
  for (int b = 0; b < Beams; b++) begin
    logic [4:0] lower = 5'(LockLossSkew[b][0]);
    logic [4:0] upper = 5'(LockLossSkew[b][1]);
    apb_status_e status;
    bus.write(beam_addr(b, "STATUS") + 16'h0404, {19'd0, upper, 3'd0, lower}, status);
    if (status != APB_OKAY) fail($sformatf("beam %0d: XTC_SKEW write ended %s", b, status.name()));
    bus.write(beam_addr(b, "STATUS") + 16'h0400, LockLossXtcCtrl, status);
    if (status != APB_OKAY) fail($sformatf("beam %0d: XTC_CTRL write ended %s", b, status.name()));
  end

  configure_read(LockLossFrameBeats);
endtask

task automatic lock_loss_watch4(int beam, longint event_line, output int falls,
                                output longint fall_line, output longint rise_line,
                                output logic [31:0] final_status);
  logic [31:0] value;
  logic [ 9:0] shown;
  falls = 0;
  fall_line = -1;
  rise_line = -1;
  while (lock_loss_lines(beam) < event_line) core_clocks(1);
  read_beam(beam, "STATUS", value);
  shown = value[9:0];
  $display("beam %0d: line %0d, event, STATUS %h", beam, lock_loss_lines(beam), value);
  if (value[3:2] != 2'b11)
    fail($sformatf("beam %0d: timing loop not locked at the event (STATUS %h)", beam, value));
  while (!afe_exhausted(
      beam
  )) begin
    if (lock_loss_aided) lock_loss_hf_poll(beam);
    read_beam(beam, "STATUS", value);
    if (value[3] != shown[3]) begin
      if (!value[3]) begin
        falls++;
        if (fall_line < 0) fall_line = lock_loss_lines(beam);
      end else rise_line = lock_loss_lines(beam);
    end
    if (value[9:0] != shown) begin
      $display("beam %0d: line %0d, STATUS %h", beam, lock_loss_lines(beam), value);
      shown = value[9:0];
    end
  end
  final_status = value;
endtask

// H valid, the other beams confirmed, and the beam reacquiring from H rather than in the
// shared set or alone
task automatic lock_loss_hf_poll(int beam);
  logic [31:0] value;
  logic [Beams-1:0] others = ~(Beams'(1) << beam);
  hf_read(HfStatusAddr, value);
  lock_loss_hf_polls++;

  // a step of the whole head beyond the window drops H, which the head frequency rules require
  if (lock_loss_common) begin
    if (!value[1]) lock_loss_hf_invalid++;
    return;
  end
  if (!value[0] || !value[1]) lock_loss_hf_invalid++;
  if ((value[8+:Beams] & others) != others) lock_loss_hf_others++;
  if (value[16+beam] || value[24+beam]) lock_loss_hf_unaided++;
  if (lock_loss_hf_invalid + lock_loss_hf_others + lock_loss_hf_unaided == 1 &&
      (!value[1] || (value[8+:Beams] & others) != others || value[16+beam] || value[24+beam]))
    $display(
        "beam %0d: line %0d, first HF_STATUS off the rules %h", beam, lock_loss_lines(beam), value
    );
endtask

// bit of the inner beam's track that reaches the afe at a line, before or after the event
function automatic longint lock_loss_bit_near(lock_loss_event_t found, real rate_before,
                                              longint line);
  if (2.0 * real'(line) >= found.time_samples) return lock_loss_bit_at(found, line);
  return found.bit_index + longint'($floor((2.0 * real'(line) - found.time_samples) / rate_before));
endfunction

// line at which a bit before the event reaches the afe
function automatic longint lock_loss_line_of(lock_loss_event_t found, real rate_before,
                                             longint bit_index);
  return longint'((found.time_samples - real'(found.bit_index - bit_index) * rate_before) / 2.0);
endfunction

// Error average of the beam in windows of bits, in units of reacq_level. The minimum and mean
// take only the cycles in which the average runs.
task automatic lock_loss_average_monitor(int beam, lock_loss_event_t found, real rate_before);
  int window = int'(plusarg_int("average_window", 256));
  longint current = -1;
  int peak = 0;
  int low = 0;
  real sum = 0.0;
  longint samples = 0;
  forever begin
    longint bit_index;
    int value;
    @(posedge clk);
    bit_index = lock_loss_bit_near(found, rate_before, lock_loss_lines(beam));
    if (bit_index < 0) continue;
    if (bit_index / window != current) begin
      if (current >= 0 && samples > 0)
        $display(
            "beam %0d: error average, bits %0d to %0d, max %.2f min %.2f mean %.2f",
            beam,
            current * window,
            current * window + window - 1,
            real'(peak) / 4.0,
            real'(low) / 4.0,
            sum / real'(samples) / 4.0
        );
      current = bit_index / window;
      peak = 0;
      low = 1 << 30;
      sum = 0.0;
      samples = 0;
    end
    if (!lock_loss_average_running(beam)) continue;
    value = lock_loss_error_average(beam);
    if (value > peak) peak = value;
    if (value < low) low = value;
    sum += real'(value);
    samples++;
  end
endtask

// the event on the inner beam of a head with each neighbour at -16 dB
task automatic test_lock_loss4(string case_name, bit aided = 1'b0);
  nrc_stream_checker frames[Beams];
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
  real span = lock_loss_exit_span(xtalk_tim_track());
  int allowed;
  int errors;
  int realigned;
  longint span_end;
  real rate_before;
  logic [31:0] track;
  longint reacq_bit = longint'(plusarg_int("reacq_bit", LockLossReacqBit));
  string name = $sformatf("%s beam %0d", case_name, LockLossBeam);

  lock_loss_aided = aided;
  lock_loss_hf_polls = 0;
  lock_loss_hf_invalid = 0;
  lock_loss_hf_others = 0;
  lock_loss_hf_unaided = 0;
  open_traces();
  if (aided) hf_open_reads();
  power_on();
  lock_loss_configure();
  lock_loss_start_head({"top4_", case_name});
  if (!lock_loss_read_event($sformatf("%s/beam%0d.events", run_dir, LockLossBeam), found))
    $fatal(1, "no timing event for beam %0d", LockLossBeam);
  lock_loss_common = 1'b1;
  for (int b = 0; b < Beams; b++) begin
    lock_loss_event_t other;
    if (!lock_loss_read_event(
            $sformatf("%s/beam%0d.events", run_dir, b), other
        ) || other.kind != found.kind || other.bit_index != found.bit_index)
      lock_loss_common = 1'b0;
  end
  lock_loss_read_marks($sformatf("%s/beam%0d.sync", run_dir, LockLossBeam), starts);

  rate_before = lock_loss_start_rate($sformatf("%s/beam%0d.json", run_dir, LockLossBeam));
  loss_bit = lock_loss_loss_bit(found, rate_before);
  $display("%s: %s at bit %0d (line %0d), loss of lock taken at bit %0d, exit span %.0f bits",
           name, found.kind, found.bit_index, found.line, loss_bit, span);

  fork
    lock_loss_average_monitor(LockLossBeam, found, rate_before);
  join_none

  // error level on once the canceller has converged
  if (reacq_bit != 0) begin
    longint reacq_line = lock_loss_line_of(found, rate_before, reacq_bit);
    while (lock_loss_lines(LockLossBeam) < reacq_line) core_clocks(1);
    track = xtalk_tim_track();
    track[29:24] = 6'(plusarg_int("reacq_level", LockLossReacqLevel));
    track[12] = 1'(plusarg_int("reacq_confirm", 1));
    write_reg("TIM_TRACK", track);
    $display("%s: reacq_level %0d written at bit %0d", name, track[29:24], lock_loss_bit_near(
             found, rate_before, lock_loss_lines(LockLossBeam)));
  end

  lock_loss_watch4(LockLossBeam, found.line - 64, falls, fall_line, rise_line, status);
  wait_beams_end('0);

  // exit from TRACK
  if (falls > 0) begin
    longint exit_bit = lock_loss_bit_at(found, fall_line);
    $display("%s: TRACK left at bit %0d, %0d bits after the loss, %0d exits", name, exit_bit,
             exit_bit - loss_bit, falls);
    if (real'(exit_bit - loss_bit) > span)
      fail($sformatf(
           "%s: TRACK left %0d bits after the loss, span %.0f", name, exit_bit - loss_bit, span));
  end else begin
    $display("%s: TRACK not left", name);
    if (found.kind == "step")
      fail({name, ": the frequency step did not take the loop out of TRACK"});
  end
  if (status[3] !== 1'b1) fail($sformatf("%s: phase lock not regained (STATUS %h)", name, status));
  relock_bit = rise_line >= 0 ? lock_loss_bit_at(found, rise_line) : found.bit_index;
  $display("%s: phase lock again from bit %0d", name, relock_bit);

  // every stream well formed, the inner beam against its own bits at the alignment of the marks
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  meter = measure_against(LockLossBeam, LockLossBeam, frames[LockLossBeam]);
  lock_loss_frame_marks(starts, meter, frame_bits, mark_of);

  // the span must close at the realigned mark, and its frame is checked with it
  allowed = found.kind == "step" ? 4 : (falls > 0 ? 0 : 1);
  if (lock_loss_realigned(
          sink[LockLossBeam].beats,
          frames[LockLossBeam].first_beat_of,
          mark_of,
          starts,
          meter,
          LockLossFrameBeats,
          found.bit_index,
          relock_bit,
          allowed,
          name,
          realigned
      ) != 0)
    fail($sformatf("%s: the stream did not realign on the mark grid after the relock", name));
  span_end = realigned >= 0 ? starts[realigned] + frame_bits : longint'(meter.tx.size());
  errors = lock_loss_unerased(
      sink[LockLossBeam].beats,
      frames[LockLossBeam].first_beat_of,
      mark_of,
      starts,
      meter,
      frame_bits,
      found.bit_index,
      span_end,
      name
  );
  if (errors != 0)
    fail($sformatf(
         "%s: %0d unerased errors between the %s and the end of the realigned frame",
         name,
         errors,
         found.kind
         ));
  if (span_end < longint'(meter.tx.size()))
    void'(lock_loss_unerased(
        sink[LockLossBeam].beats,
        frames[LockLossBeam].first_beat_of,
        mark_of,
        starts,
        meter,
        frame_bits,
        span_end,
        longint'(meter.tx.size()),
        {
          name, " (after the span, not judged)"
        }
    ));
  if (aided) begin
    $display(
        "%s: %0d HF_STATUS polls from the event on, %0d without a confirmed H, %0d with another beam unconfirmed, %0d with the beam shared or alone",
        name, lock_loss_hf_polls, lock_loss_hf_invalid, lock_loss_hf_others, lock_loss_hf_unaided);
    if (lock_loss_hf_polls == 0) fail({name, ": no HF_STATUS poll"});
    if (lock_loss_common) begin
      hf_read(HfStatusAddr, status);
      $display("%s: the %s is common to the head, HF_STATUS %h at the end", name, found.kind,
               status);
      if (lock_loss_hf_invalid == 0) fail({name, ": H not dropped by the common step"});
      if (status[1:0] != 2'b11 || status[15:8] != 8'h0F)
        fail({name, ": H not confirmed again by every beam after the common step"});
    end else if (lock_loss_hf_invalid != 0 || lock_loss_hf_others != 0 || lock_loss_hf_unaided != 0)
      fail({name, ": the loss of lock of one beam disturbed the head frequency"});
    hf_finish();
  end else bittrue_compare();
endtask
