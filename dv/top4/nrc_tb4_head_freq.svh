// included in tb_nrc_rdc4 after nrc_tb4_lock_loss.svh

// head frequency settings of every aided test, each field open to a plusarg
localparam int HfStepShift = 12;
localparam int HfConfirmFrames = 2;
localparam int HfWindow = 131;
localparam int HfAidedLimit = 16;
localparam int HfSettleShift = 6;
localparam int HfSettleThr = 32;

localparam logic [15:0] HfCtrlAddr = 16'h0070;
localparam logic [15:0] HfStatusAddr = 16'h0074;
localparam logic [15:0] HfFreqAddr = 16'h0078;
localparam logic [15:0] HfSharedAddr = 16'h007C;
localparam logic [31:0] HfCtrlReset = 32'h1083_02C0;
localparam logic [31:0] HfCtrlWritable = 32'hFFFF_0FF1;
localparam logic [31:0] HfStatusDefined = 32'hFFFF_FF33;
localparam logic [31:0] TimSettleReset = 32'h0000_2060;

// channel heads of the aided tests, 512-bit frames
localparam int HfFrameBeats = 32;
localparam int HfFrameBits = 16 * HfFrameBeats;
localparam int HfAcquireBits = 3000;
localparam int HfRecoveryBits = 100;
localparam int HfJudgedBits = 1000;

function automatic logic [31:0] hf_ctrl_aided();
  return {
    8'(plusarg_int("hf_aided_limit", HfAidedLimit)),
    8'(plusarg_int("hf_window", HfWindow)),
    4'h0,
    4'(plusarg_int("hf_confirm_frames", HfConfirmFrames)),
    4'(plusarg_int("hf_step_shift", HfStepShift)),
    3'b000,
    1'(plusarg_int("hf_aid", 1))
  };
endfunction

function automatic logic [31:0] tim_settle_aided();
  return {
    16'h0,
    8'(plusarg_int("settle_thr", HfSettleThr)),
    4'(plusarg_int("settle_shift", HfSettleShift)),
    3'b000,
    1'(plusarg_int("settle_en", 1))
  };
endfunction

task automatic write_head_freq();
  write_reg("TIM_SETTLE", tim_settle_aided());
  bus.write_ok(HfCtrlAddr, hf_ctrl_aided());
  $display("head frequency: HF_CTRL %h, TIM_SETTLE %h", hf_ctrl_aided(), tim_settle_aided());
endtask

// register reads checked against the bit-true model, each logged with its executed cycle
int hf_reads_trace;
longint unsigned hf_read_cycles[$];

initial hf_reads_trace = 0;

always @(posedge clk) begin
  if (rst_n === 1'b1 && u_dut.u_core.u_regbank.access_i === 1'b1 &&
      u_dut.u_core.u_regbank.write_i === 1'b0)
    hf_read_cycles.push_back(cycle);
end

task automatic hf_open_reads();
  hf_reads_trace = $fopen({run_dir, "/reads.trace"}, "w");
  if (hf_reads_trace == 0) $fatal(1, "cannot write the read trace in %s", run_dir);
endtask

task automatic hf_read(logic [15:0] addr, output logic [31:0] value);
  longint unsigned executed = 0;
  hf_read_cycles.delete();
  bus.read_ok(addr, value);
  if (hf_read_cycles.size() != 1)
    fail($sformatf("read of %h: %0d executed reads seen", addr, hf_read_cycles.size()));
  else executed = hf_read_cycles.pop_front();
  if (hf_reads_trace != 0) $fdisplay(hf_reads_trace, "%0d %04h %08h", executed, addr, value);
endtask

// the register reads are checked in the replay of the bit-true compare, so that the model runs once
task automatic hf_finish(logic [Beams-1:0] silent = '0);
  for (int b = 0; b < Beams; b++) silent[b] |= sink[b].beats.size() == 0;
  if (hf_reads_trace != 0) $fclose(hf_reads_trace);
  hf_reads_trace = 0;
  bittrue_compare(silent, {" --reads ", run_dir, "/reads.trace"});
endtask

// transmitted bit of a beam at an afe line, from the channel's timing and its rate steps
typedef struct {
  longint bit_index;
  real time_samples;
  real samples_per_bit;
} hf_segment_t;

hf_segment_t hf_segments[Beams][$];
real hf_start_rate[Beams];
int hf_osr;

task automatic hf_load_timing(int osr);
  hf_osr = osr;
  for (int b = 0; b < Beams; b++) begin
    string meta = $sformatf("%s/beam%0d.json", run_dir, b);
    hf_segment_t first;
    string kind;
    longint line;
    real value;
    hf_segment_t next;
    int fd;
    first.bit_index = 0;
    first.time_samples = channel_number(meta, "bit0_time");
    first.samples_per_bit = channel_number(meta, "samples_per_bit");
    if (first.samples_per_bit <= 0.0) $fatal(1, "channel timing of beam %0d not readable", b);
    hf_start_rate[b] = first.samples_per_bit;
    hf_segments[b].delete();
    hf_segments[b].push_back(first);
    fd = $fopen($sformatf("%s/beam%0d.events", run_dir, b), "r");
    if (fd == 0) $fatal(1, "timing events of beam %0d not readable", b);
    while ($fscanf(
        fd,
        "%s %d %d %f %f %f",
        kind,
        next.bit_index,
        line,
        next.time_samples,
        next.samples_per_bit,
        value
    ) == 6)
    if (kind == "step") hf_segments[b].push_back(next);
    $fclose(fd);
  end
endtask

function automatic longint hf_bit_at(int beam, longint line);
  real now = 2.0 * real'(line);
  hf_segment_t segment = hf_segments[beam][0];
  foreach (hf_segments[beam][i])
  if (hf_segments[beam][i].time_samples <= now) segment = hf_segments[beam][i];
  return segment.bit_index + longint'($floor(
      (now - segment.time_samples) / segment.samples_per_bit
  ));
endfunction

function automatic longint hf_position(int beam);
  return hf_bit_at(beam, lock_loss_lines(beam));
endfunction

// bits of each beam at which defect_o rose
longint hf_defect_rises[Beams][$];
logic [Beams-1:0] hf_defect_last = '0;

always @(posedge clk) begin
  for (int b = 0; b < Beams; b++) begin
    if (defect[b] === 1'b1 && !hf_defect_last[b] && hf_segments[b].size() > 0)
      hf_defect_rises[b].push_back(hf_position(b));
    hf_defect_last[b] <= defect[b] === 1'b1;
  end
end

function automatic bit hf_defect_within(int beam, longint first, longint last);
  foreach (hf_defect_rises[beam][i])
  if (hf_defect_rises[beam][i] >= first && hf_defect_rises[beam][i] < last) return 1'b1;
  return 1'b0;
endfunction

// timing loop frequency word of a bit period, 20 bits in NCO LSB as FREQ reads it
function automatic int hf_word_of(real samples_per_bit);
  return int'(((samples_per_bit / real'(hf_osr)) - 1.0) * 8388608.0);
endfunction

function automatic int hf_signed20(logic [31:0] value);
  return int'($signed(value[19:0]));
endfunction

// H and S read as the 20-bit word with bits 31:20 at 0, as FREQ of a beam does
function automatic bit hf_word_only(logic [31:0] value);
  return value[31:20] == '0;
endfunction

// polls of the head frequency and of every beam, with writes scheduled at a beam's bit
typedef struct {
  longint unsigned cycle;
  longint position[Beams];
  logic [31:0] hf_status;
  logic [31:0] beam_status[Beams];
  logic [Beams-1:0] defect;
} hf_poll_t;

typedef struct {
  int beam;
  longint bit_index;
  logic [15:0] addr;
  logic [31:0] data;
  string what;
} hf_action_t;

hf_poll_t hf_polls[$];
hf_action_t hf_actions[$];
int hf_freq_reads;

task automatic hf_schedule(int beam, longint bit_index, logic [15:0] addr, logic [31:0] data,
                           string what);
  hf_action_t action;
  action.beam = beam;
  action.bit_index = bit_index;
  action.addr = addr;
  action.data = data;
  action.what = what;
  hf_actions.push_back(action);
endtask

task automatic hf_run_actions();
  while (hf_actions.size() > 0 && hf_position(
      hf_actions[0].beam
  ) >= hf_actions[0].bit_index) begin
    hf_action_t action = hf_actions.pop_front();
    bus.write_ok(action.addr, action.data);
    $display("beam %0d bit %0d: %s (%h to %h)", action.beam, hf_position(action.beam), action.what,
             action.data, action.addr);
  end
endtask

// one poll; H and S are read every eighth poll for the model
task automatic hf_poll_once();
  hf_poll_t poll;
  logic [31:0] value;
  hf_run_actions();
  poll.cycle  = cycle;
  poll.defect = defect;
  for (int b = 0; b < Beams; b++) poll.position[b] = hf_position(b);
  hf_read(HfStatusAddr, poll.hf_status);
  if ((poll.hf_status & ~HfStatusDefined) != 0)
    fail($sformatf("HF_STATUS %h, reserved bits set", poll.hf_status));
  if ((poll.hf_status[31:8] & ~32'h0F0F0F) != 0)
    fail($sformatf("HF_STATUS %h names a beam that is not built", poll.hf_status));
  if (poll.hf_status[1] && !poll.hf_status[0])
    fail($sformatf("HF_STATUS %h confirmed without valid", poll.hf_status));
  for (int b = 0; b < Beams; b++) read_beam(b, "STATUS", poll.beam_status[b]);
  if (hf_polls.size() == 0 || hf_polls[$].hf_status != poll.hf_status)
    $display("bit %0d: HF_STATUS %h", poll.position[0], poll.hf_status);
  if (hf_polls.size() % 8 == 0) begin
    hf_read(HfFreqAddr, value);
    if (!hf_word_only(value)) fail($sformatf("HF_FREQ %h, bits 31:20 set", value));
    hf_read(HfSharedAddr, value);
    if (!hf_word_only(value)) fail($sformatf("HF_SHARED %h, bits 31:20 set", value));
    hf_freq_reads++;
  end
  hf_polls.push_back(poll);
  core_clocks(plusarg_int("poll_gap", 60));
endtask

task automatic hf_poll_until_end();
  forever begin
    bit ended = 1'b0;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;
    hf_poll_once();
  end
  if (hf_actions.size() != 0)
    fail($sformatf("%0d writes not made before the end", hf_actions.size()));
endtask

task automatic hf_poll_to_bit(int beam, longint bit_index);
  while (hf_position(beam) < bit_index && !afe_exhausted(beam)) hf_poll_once();
endtask

// first poll at or after a bit of a beam with a status bit at a level, -1 when none
function automatic longint hf_first_beam_bit(int beam, int bit_index, bit level, longint from = 0);
  foreach (hf_polls[i])
  if (hf_polls[i].position[beam] >= from && hf_polls[i].beam_status[beam][bit_index] == level)
    return hf_polls[i].position[beam];
  return -1;
endfunction

function automatic longint hf_first_hf_bit(int bit_index, bit level, longint from = 0);
  foreach (hf_polls[i])
  if (hf_polls[i].position[0] >= from && hf_polls[i].hf_status[bit_index] == level)
    return hf_polls[i].position[0];
  return -1;
endfunction

// polls of beam 0's bits [first, last) whose head frequency status differs from the mask
function automatic int hf_status_misses(longint first, longint last, logic [31:0] mask,
                                        logic [31:0] expected, string what);
  int misses = 0;
  foreach (hf_polls[i]) begin
    if (hf_polls[i].position[0] < first || hf_polls[i].position[0] >= last) continue;
    if ((hf_polls[i].hf_status & mask) != expected) begin
      if (misses < 4)
        $display(
            "%s: HF_STATUS %h at bit %0d", what, hf_polls[i].hf_status, hf_polls[i].position[0]
        );
      misses++;
    end
  end
  return misses;
endfunction

// beam polls out of TRACK between two of its bits
function automatic int hf_track_exits(int beam, longint first, longint last);
  int exits = 0;
  foreach (hf_polls[i])
  if (hf_polls[i].position[beam] >= first && hf_polls[i].position[beam] < last &&
      !hf_polls[i].beam_status[beam][3])
    exits++;
  return exits;
endfunction

// one channel call writes every beam of the head
task automatic hf_make_head(string case_name);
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
endtask

// settings with every beam idle, the designed bank swapped in, the canceller at the skews of
// the lock loss head, aiding, then the enables of the beams to run
task automatic hf_configure(string case_name, bit mode, logic [Beams-1:0] enables,
                            bit canceller = 1'b1);
  logic [31:0] status;
  frame_beats = plusarg_int("frame_beats", HfFrameBeats);
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  write_xtalk_lock();
  xtc_load_bank(case_name);
  for (int b = 0; b < Beams; b++) begin
    write_beam(b, "EVENT_EN", 32'h3F);
    write_beam(b, "PEQ_SWAP", 32'h0000_0801);
    bus.write_ok(xtc_addr(b, XtcSkew), xtc_skew_word(LockLossSkew[b][0], LockLossSkew[b][1]));
    bus.write_ok(xtc_addr(b, XtcCtrl), canceller ? LockLossXtcCtrl : XtcCtrlReset);
  end
  for (int b = 0; b < Beams; b++) do read_beam(b, "STATUS", status); while (status[14]);
  write_head_freq();
  write_reg("CTRL", {16'h0, 4'h0, 4'(enables), 7'h0, mode});
endtask

task automatic hf_start(string case_name, bit mode, logic [Beams-1:0] enables,
                        bit canceller = 1'b1);
  afe_run = '0;
  hf_polls.delete();
  hf_actions.delete();
  hf_freq_reads = 0;
  for (int b = 0; b < Beams; b++) hf_defect_rises[b].delete();
  open_traces();
  hf_open_reads();
  power_on();
  hf_make_head(case_name);
  hf_load_timing(mode ? 8 : 4);
  hf_configure(case_name, mode, enables, canceller);
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
endtask

typedef struct {
  string  kind;
  longint first;
  longint last;
} hf_defect_t;

function automatic void hf_read_defects(int beam, ref hf_defect_t spans[$]);
  int fd = $fopen($sformatf("%s/beam%0d.defects", run_dir, beam), "r");
  hf_defect_t span;
  longint first_line;
  longint last_line;
  real depth;
  spans.delete();
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s %d %d %d %d %f", span.kind, span.first, span.last, first_line, last_line, depth
  ) == 6)
  spans.push_back(span);
  $fclose(fd);
endfunction

// the stream of a beam against its own marks: frames from a bit on sit on consecutive marks
// with no slip, unsynchronized or truncated flag
function automatic int hf_grid_faults(int beam, nrc_stream_checker frames, nrc_ber_meter meter,
                                      const ref int mark_of[$], const ref longint starts[$],
                                      input longint from, input string name);
  int faults = 0;
  int last_mark = -1;
  foreach (frames.first_beat_of[f]) begin
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
        sink[beam].beats.size();
    int mark = mark_of[f];
    logic [4:0] user = sink[beam].beats[frames.first_beat_of[f]].user;
    bit placed = meter.frame_position[f] >= 0;
    if (f + 1 == frames.first_beat_of.size() && stop - frames.first_beat_of[f] != frame_beats)
      break;
    if (mark < 0 || mark >= starts.size() || starts[mark] < from) continue;
    if ((placed && meter.frame_position[f] != starts[mark]) ||
        (last_mark >= 0 && mark != last_mark + 1) || user[3:1] != 3'b000 ||
        stop - frames.first_beat_of[f] != frame_beats) begin
      if (faults < 6)
        $display(
            "%s: frame %0d at bit %0d, mark %0d after %0d, %0d beats, tuser %b",
            name,
            f,
            meter.frame_position[f],
            mark,
            last_mark,
            stop - frames.first_beat_of[f],
            user
        );
      faults++;
    end
    last_mark = mark;
  end
  return faults;
endfunction

// first frame of a beam that matches its own source, its start bit or -1
function automatic longint hf_first_frame(nrc_ber_meter meter);
  foreach (meter.frame_position[f])
  if (meter.frame_position[f] >= 0) return meter.frame_position[f];
  return -1;
endfunction

// Dropouts of 200 to 5,000 bits with crosstalk, the canceller and aiding. Every loop must
// recover within 100 bits with no slip, so from bit 100 to bit 1,100 after each dropout the
// stream is free of errors and erasures, its frames stay on the mark grid, the framer never
// loses sync and the loop never leaves TRACK. H stays valid and confirmed throughout, and the
// beam is confirmed again after the dropout.
task automatic test_hf_dropout(string name);
  string case_name = {"top4_", name};
  nrc_stream_checker frames[Beams];
  logic [31:0] value;
  int recovered = 0;
  int judged = 0;

  hf_start(case_name, 1'b0, '1);
  hf_poll_until_end();
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) begin
    hf_defect_t spans[$];
    longint starts[$];
    int mark_of[$];
    nrc_ber_meter meter;
    string beam_name = $sformatf("%s beam %0d", name, b);
    frames[b] = check_stream(b);
    hf_read_defects(b, spans);
    read_syncs(b, starts);
    meter = measure_against(b, b, frames[b]);
    lock_loss_frame_marks(starts, meter, HfFrameBits, mark_of);
    if (hf_first_frame(meter) < 0 || hf_first_frame(meter) > HfAcquireBits)
      fail($sformatf("%s: first frame at bit %0d, limit 3,000", beam_name, hf_first_frame(meter)));
    if (spans.size() > 0 && hf_first_beam_bit(b, 3, 1'b1) > spans[0].first)
      fail($sformatf("%s: not in TRACK before the first dropout", beam_name));

    // no slip from the first frame on
    if (hf_grid_faults(b, frames[b], meter, mark_of, starts, hf_first_frame(meter), beam_name) != 0)
      fail($sformatf("%s: frames left the mark grid", beam_name));
    read_beam(b, "EVENT", value);
    if (value[1]) fail($sformatf("%s: EVENT %h, sync lost", beam_name, value));

    foreach (spans[i]) begin
      longint from = spans[i].last + HfRecoveryBits;
      longint judged_end = from + HfJudgedBits;
      int errors;
      int erased;
      int exits;
      bit covered;
      if (spans[i].kind != "dropout") continue;
      judged++;
      errors  = meter.errors_between(from, judged_end);
      erased  = meter.erased_between(from, judged_end);
      covered = meter.covered(frames[b].first_beat_of, sink[b].beats.size(), from, judged_end);
      exits   = hf_track_exits(b, spans[i].first, judged_end);
      $display(
          "%s: dropout at bits %0d to %0d (%0d bits), %0d errors and %0d erased bits from bit %0d to %0d, %0d polls out of TRACK",
          beam_name, spans[i].first, spans[i].last, spans[i].last - spans[i].first, errors, erased,
          from, judged_end, exits);
      if (errors != 0 || erased != 0 || !covered || exits != 0)
        fail($sformatf(
             "%s: the dropout at bit %0d did not recover within 100 bits", beam_name, spans[i].first
             ));
      else recovered++;
      if (!hf_defect_within(b, spans[i].first, spans[i].last))
        fail($sformatf("%s: no defect flagged for the dropout at bit %0d", beam_name, spans[i].first
             ));

      // confirmed again within confirm_frames and two frames of the end
      begin
        longint again = -1;
        foreach (hf_polls[p])
        if (again < 0 && hf_polls[p].position[b] >= spans[i].last && hf_polls[p].hf_status[8+b])
          again = hf_polls[p].position[b];
        $display("%s: confirmed again at bit %0d", beam_name, again);
        if (again < 0 || again > spans[i].last + (HfConfirmFrames + 2) * HfFrameBits)
          fail($sformatf(
               "%s: not confirmed again within %0d bits of the dropout at bit %0d",
               beam_name,
               (HfConfirmFrames + 2) * HfFrameBits,
               spans[i].first
               ));
      end
    end
  end
  if (judged == 0) fail("no dropout in the channel");
  $display("%s: %0d of %0d dropouts recovered within 100 bits", name, recovered, judged);

  // H kept from the first confirmation to the end
  begin
    longint confirmed = hf_first_hf_bit(1, 1'b1);
    $display("%s: H confirmed from bit %0d", name, confirmed);
    if (confirmed < 0) fail("H never confirmed");
    else if (hf_status_misses(confirmed, longint'(1) << 40, 32'h3, 32'h3, name) != 0)
      fail("H not kept valid and confirmed through the dropouts");
  end
  hf_finish();
endtask

// A dropout on beam 2 during a cold start of the four beams. The held beam leaves the shared
// pull-in set for its hold, the other three acquire within 3,000 bits, and beam 2 acquires
// within 3,000 bits of the dropout's end.
task automatic test_hf_cold_dropout();
  int held = 2;
  nrc_stream_checker frames[Beams];
  hf_defect_t spans[$];
  int in_set = 0;
  int held_polls = 0;

  hf_start("top4_hf_cold_dropout", 1'b0, '1);
  hf_read_defects(held, spans);
  if (spans.size() != 1) $fatal(1, "the case needs one dropout on beam %0d", held);
  hf_poll_until_end();
  wait_beams_end('0);

  // the shared set never holds a beam in its hold
  foreach (hf_polls[i]) begin
    if (!hf_polls[i].beam_status[held][6]) continue;
    held_polls++;
    if (hf_polls[i].hf_status[16+held]) in_set++;
  end
  $display("beam %0d: %0d polls in its hold, %0d of them in the shared set", held, held_polls,
           in_set);
  if (held_polls == 0) fail($sformatf("beam %0d: no poll saw its defect", held));
  if (in_set != 0) fail($sformatf("beam %0d in the shared set during its hold", held));

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    int mark_of[$];
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint origin = b == held ? spans[0].last : 0;
    longint first_track = hf_first_beam_bit(b, 3, 1'b1, origin);
    longint first_frame = -1;
    string beam_name = $sformatf("hf_cold_dropout beam %0d", b);
    read_syncs(b, starts);
    lock_loss_frame_marks(starts, meter, HfFrameBits, mark_of);
    foreach (meter.frame_position[f])
    if (first_frame < 0 && meter.frame_position[f] >= origin) first_frame = meter.frame_position[f];
    $display("%s: TRACK at bit %0d, first frame at bit %0d, counted from bit %0d", beam_name,
             first_track, first_frame, origin);
    if (first_track < 0 || first_track - origin > HfAcquireBits)
      fail($sformatf(
           "%s: TRACK at bit %0d, limit %0d", beam_name, first_track, origin + HfAcquireBits));
    if (first_frame < 0 || first_frame - origin > HfAcquireBits)
      fail($sformatf(
           "%s: first frame at bit %0d, limit %0d", beam_name, first_frame, origin + HfAcquireBits
           ));
    if (first_frame >= 0 && hf_grid_faults(
            b, frames[b], meter, mark_of, starts, first_frame, beam_name
        ) != 0)
      fail($sformatf("%s: frames left the mark grid after the first", beam_name));
    if (first_track >= 0 && hf_track_exits(b, first_track, longint'(1) << 40) != 0)
      fail($sformatf("%s: out of TRACK after reaching it", beam_name));
  end
  hf_finish();
endtask

// Beams 0 to 2 run until H is confirmed, then beam 3 is enabled. It loads H and leaves
// PULL_IN at once, and is never a member of the shared set. A 2,000-bit dropout 300 bits after
// the enable makes it coast on the average after the load, which must lie on its own track's
// frequency, and it must come back with no slip.
task automatic test_hf_enable_load();
  int late = 3;
  longint enable_bit = longint'(plusarg_int("enable_bit", 7000));
  nrc_stream_checker frames[Beams];
  hf_defect_t spans[$];
  logic [31:0] value;
  logic [31:0] avg_before;
  int coast_reads = 0;
  int expected_word;
  int coast_word = 0;
  bit coasting_seen = 1'b0;
  longint loaded = -1;
  longint starts[$];
  int mark_of[$];
  nrc_ber_meter meter;

  hf_start("top4_hf_enable_load", 1'b0, 4'b0111);
  hf_read_defects(late, spans);
  if (spans.size() != 1 || spans[0].first < enable_bit)
    $fatal(1, "the case needs one dropout on beam %0d after bit %0d", late, enable_bit);

  hf_poll_to_bit(late, enable_bit);
  hf_read(HfStatusAddr, value);
  $display("beam %0d enabled at bit %0d, HF_STATUS %h", late, hf_position(late), value);
  if (value[1:0] != 2'b11 || value[15:8] != 8'h07)
    fail($sformatf("HF_STATUS %h before the enable, expected H confirmed by beams 0 to 2", value));
  hf_read(beam_addr(late, "FREQ_AVG"), avg_before);
  write_reg("CTRL", 32'h0000_0F00);

  // the load, seen as the first poll out of PULL_IN
  while (hf_position(
      late
  ) < spans[0].first) begin
    hf_poll_once();
    if (hf_polls[$].hf_status[16+late]) fail($sformatf("beam %0d in the shared set", late));
    if (loaded < 0 && hf_polls[$].beam_status[late][2]) loaded = hf_polls[$].position[late];
  end
  $display("beam %0d: out of PULL_IN by bit %0d", late, loaded);
  if (loaded < 0 || loaded > enable_bit + 100)
    fail($sformatf("beam %0d not out of PULL_IN within 100 bits of the enable", late));

  // coast frequency read back through the dropout
  expected_word = hf_word_of(hf_start_rate[late]);
  while (hf_position(
      late
  ) < spans[0].last) begin
    read_beam(late, "STATUS", value);
    if (value[9]) begin
      coasting_seen = 1'b1;
      hf_read(beam_addr(late, "FREQ_AVG"), value);
      coast_word = hf_signed20(value);
      coast_reads++;
    end
    core_clocks(200);
  end
  $display(
      "beam %0d: coast frequency %0d in %0d reads, its track %0d, FREQ_AVG before the enable %0d",
      late, coast_word, coast_reads, expected_word, hf_signed20(avg_before));
  if (!coasting_seen) fail($sformatf("beam %0d never coasted in its dropout", late));
  else if (coast_word - expected_word > 2100 || expected_word - coast_word > 2100)
    fail($sformatf("beam %0d coasts on %0d, its track is at %0d", late, coast_word, expected_word));
  hf_poll_until_end();
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  meter = measure_against(late, late, frames[late]);
  read_syncs(late, starts);
  lock_loss_frame_marks(starts, meter, HfFrameBits, mark_of);
  if (hf_first_frame(meter) < 0 || hf_first_frame(meter) > spans[0].first)
    fail($sformatf("beam %0d: no frame before its dropout", late));
  else if (hf_grid_faults(
          late, frames[late], meter, mark_of, starts, hf_first_frame(meter), "hf_enable_load beam 3"
      ) != 0)
    fail($sformatf("beam %0d: slip across the dropout", late));
  if (meter.errors_between(
          spans[0].last + HfRecoveryBits, spans[0].last + HfRecoveryBits + HfJudgedBits
      ) != 0)
    fail($sformatf("beam %0d: errors from bit 100 to 1,100 after the dropout", late));
  for (int b = 0; b < late; b++) begin
    nrc_ber_meter other = measure_against(b, b, frames[b]);
    read_syncs(b, starts);
    lock_loss_frame_marks(starts, other, HfFrameBits, mark_of);
    if (hf_grid_faults(
            b,
            frames[b],
            other,
            mark_of,
            starts,
            hf_first_frame(
                other
            ),
            $sformatf(
                "hf_enable_load beam %0d", b)
        ) != 0)
      fail($sformatf("beam %0d: frames left the mark grid", b));
  end
  if (hf_status_misses(
          enable_bit, longint'(1) << 40, 32'h0000_0703, 32'h0000_0703, "hf_enable_load"
      ) != 0)
    fail("beams 0 to 2 not kept confirmed through the enable of beam 3");
  hf_finish();
endtask

// A common bit-rate step on all four beams after H is confirmed, or with +hf_aid=0 while H
// stays invalid. Recovery is bounded by the framer's loss limit and window plus one
// acquisition, no error leaves unerased between the step and the realigned frame of each beam,
// and no frame after the step leaves its marks without a flag.
task automatic test_hf_rate_step(string case_name);
  nrc_stream_checker frames[Beams];
  longint step_bit = -1;
  longint reacq_bit = longint'(plusarg_int("reacq_bit", LockLossReacqBit));
  int loss_limit = 4;
  int window = 4;
  int frame_bits = 16 * plusarg_int("frame_beats", HfFrameBeats);
  longint bound = loss_limit * frame_bits + window + HfAcquireBits;
  longint recovered = -1;
  bit aided = plusarg_int("hf_aid", 1) != 0;
  logic [31:0] track;
  logic [31:0] value;

  afe_run = '0;
  hf_polls.delete();
  hf_actions.delete();
  open_traces();
  hf_open_reads();
  power_on();
  hf_make_head({"top4_", case_name});
  hf_load_timing(4);
  if (hf_segments[0].size() < 2) $fatal(1, "%s has no rate step", case_name);
  step_bit = hf_segments[0][1].bit_index;
  for (int b = 1; b < Beams; b++)
    if (hf_segments[b].size() < 2 || hf_segments[b][1].bit_index != step_bit)
      $fatal(1, "%s: the step is not common to every beam", case_name);

  // the lock loss settings, aided
  write_reg("SOVA", LockLossSova);
  hf_configure({"top4_", case_name}, 1'b0, '1, 1'(plusarg_int("canceller", 1)));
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
  $display("%s: step at bit %0d, HF_STATUS %h, bound %0d bits", case_name, step_bit, value, bound);
  if (aided && (value[1:0] != 2'b11 || value[15:8] != 8'h0F))
    fail($sformatf("HF_STATUS %h at the step, expected H confirmed by every beam", value));
  if (!aided && value[1:0] != 2'b00)
    fail($sformatf("HF_STATUS %h at the step, expected H invalid without aiding", value));
  hf_poll_until_end();
  wait_beams_end('0);

  // H dropped, then confirmed by every beam again
  if (aided) begin
    longint dropped = hf_first_hf_bit(1, 1'b0, step_bit);
    longint again = dropped >= 0 ? hf_first_hf_bit(1, 1'b1, dropped) : -1;
    $display("%s: H dropped at bit %0d and confirmed again at bit %0d", case_name, dropped, again);
    if (dropped < 0) fail("H was not dropped after the step");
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
    end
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
      fail($sformatf(
           "%s: %0d unerased errors between the step and the realigned frame", name, errors));
    errors = acq_off_grid(b, frames[b], meter, starts, step_bit, name, mark_of);
    if (errors != 0)
      fail($sformatf("%s: %0d frames off their marks without a flag after the step", name, errors));
    if (realigned >= 0 && starts[realigned] > recovered) recovered = starts[realigned];
    $display("%s: phase lock again from bit %0d, realigned at bit %0d, %0d bits after the step",
             name, relock, realigned >= 0 ? starts[realigned] : -1,
             realigned >= 0 ? starts[realigned] - step_bit : -1);
  end
  if (recovered < 0 || recovered - step_bit > bound)
    fail($sformatf(
         "%s: recovery %0d bits after the step, bound %0d", case_name, recovered - step_bit, bound
         ));

  // H back on the new rate
  if (!aided) begin
    hf_finish();
    return;
  end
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
  hf_finish();
endtask


// Beam 1 is flushed and beam 2 changes mode and back during the shared pull-in of a cold
// start. The flushed beam leaves the set while disabled, and every beam acquires within 3,000
// bits of its own start.
task automatic test_hf_pull_in_events();
  longint flush_bit = longint'(plusarg_int("flush_bit", 150));
  longint mode_bit = flush_bit + 50;
  longint back_bit = flush_bit + 200;
  longint origin[Beams] = '{0, back_bit, back_bit, 0};
  nrc_stream_checker frames[Beams];
  int disabled_in_set = 0;
  int disabled_polls = 0;

  hf_start("top4_hf_pull_in", 1'b0, '1);
  hf_schedule(0, flush_bit, global_addr("CTRL"), 32'h0000_0D00, "beam 1 disabled");
  hf_schedule(0, mode_bit, global_addr("CTRL"), 32'h0000_0D01, "8x requested");
  hf_schedule(0, mode_bit, beam_addr(2, "PEQ_SWAP"), 32'h0000_0801, "beam 2 swapped to 8x");
  hf_schedule(0, back_bit, global_addr("CTRL"), 32'h0000_0F00, "beam 1 enabled, 4x requested");
  hf_schedule(0, back_bit, beam_addr(2, "PEQ_SWAP"), 32'h0000_0801, "beam 2 swapped to 4x");
  hf_poll_until_end();
  wait_beams_end('0);

  foreach (hf_polls[i]) begin
    if (hf_polls[i].position[0] <= flush_bit + 20 || hf_polls[i].position[0] >= back_bit) continue;
    disabled_polls++;
    if (hf_polls[i].hf_status[17]) disabled_in_set++;
    if (hf_polls[i].beam_status[1][9:0] != 0)
      fail($sformatf("beam 1 STATUS %h while disabled", hf_polls[i].beam_status[1]));
  end
  $display("beam 1: %0d polls while disabled, %0d in the shared set", disabled_polls,
           disabled_in_set);
  if (disabled_polls == 0) fail("no poll while beam 1 was disabled");
  if (disabled_in_set != 0) fail("beam 1 in the shared set while disabled");

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    int mark_of[$];
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint first_track = hf_first_beam_bit(b, 3, 1'b1, origin[b]);
    longint first_frame = -1;
    string name = $sformatf("hf_pull_in_events beam %0d", b);
    read_syncs(b, starts);
    lock_loss_frame_marks(starts, meter, HfFrameBits, mark_of);
    foreach (meter.frame_position[f])
    if (first_frame < 0 && meter.frame_position[f] >= origin[b])
      first_frame = meter.frame_position[f];
    $display("%s: TRACK at bit %0d, first frame at bit %0d, counted from bit %0d", name,
             first_track, first_frame, origin[b]);
    if (first_track < 0 || first_track - origin[b] > HfAcquireBits)
      fail($sformatf("%s: TRACK at bit %0d, limit %0d", name, first_track, origin[b] + HfAcquireBits
           ));
    if (first_frame < 0 || first_frame - origin[b] > HfAcquireBits)
      fail($sformatf(
           "%s: first frame at bit %0d, limit %0d", name, first_frame, origin[b] + HfAcquireBits));
    else if (hf_grid_faults(b, frames[b], meter, mark_of, starts, first_frame, name) != 0)
      fail($sformatf("%s: frames left the mark grid after the first", name));
  end
  hf_finish();
endtask

// HF_CTRL written under traffic with random data and strobes, the read-only registers
// refused, aid_en cleared and set again
task automatic test_hf_regs();
  logic [31:0] model = hf_ctrl_aided();
  logic [31:0] value;
  logic [31:0] freq;
  apb_status_e status;
  longint again = -1;
  longint cleared;

  hf_start("top4_hf_regs", 1'b0, '1);
  hf_poll_to_bit(0, 6000);
  hf_read(HfStatusAddr, value);
  $display("hf_regs: HF_STATUS %h at bit %0d", value, hf_position(0));
  if (value[1:0] != 2'b11) fail($sformatf("HF_STATUS %h, H not confirmed by bit 6,000", value));

  // H against the integrators of the confirmed beams
  hf_read(HfFreqAddr, freq);
  for (int b = 0; b < Beams; b++) begin
    logic [31:0] own;
    if (!value[8+b]) continue;
    hf_read(beam_addr(b, "FREQ"), own);
    $display("hf_regs: HF_FREQ %0d, beam %0d FREQ %0d", hf_signed20(freq), b, hf_signed20(own));
    if (hf_signed20(
            freq
        ) - hf_signed20(
            own
        ) > HfWindow * 256 || hf_signed20(
            own
        ) - hf_signed20(
            freq
        ) > HfWindow * 256)
      fail($sformatf(
           "HF_FREQ %0d beyond the window from beam %0d at %0d",
           hf_signed20(
               freq
           ),
           b,
           hf_signed20(
               own
           )
           ));
  end

  // random fields and strobes
  for (int i = 0; i < 40; i++) begin
    logic [31:0] data = $urandom;
    logic [ 3:0] strb = 4'($urandom);
    logic [31:0] byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bus.write(HfCtrlAddr, data, status, strb);
    if (status != APB_OKAY)
      fail($sformatf("HF_CTRL write %h/%b ended %s", data, strb, status.name()));
    model = ((model & ~byte_mask) | (data & byte_mask)) & HfCtrlWritable;
    core_clocks($urandom_range(200, 20));
    hf_read(HfCtrlAddr, value);
    if (value !== model)
      fail($sformatf("HF_CTRL reads %h after %h/%b, expected %h", value, data, strb, model));
    hf_read(HfStatusAddr, value);
    if ((value & ~HfStatusDefined) != 0) fail($sformatf("HF_STATUS %h, reserved bits set", value));
    if (!model[0] && value !== 32'h0)
      fail($sformatf("HF_STATUS %h with aid_en clear, expected 0", value));
  end
  expect_slverr_write(HfStatusAddr, $urandom, 4'($urandom));
  expect_slverr_write(HfFreqAddr, $urandom, 4'($urandom));
  expect_slverr_write(HfSharedAddr, $urandom, 4'($urandom));

  // aiding off drops H and empties every set
  bus.write_ok(HfCtrlAddr, hf_ctrl_aided());
  hf_poll_to_bit(0, hf_position(0) + 3000);
  bus.write_ok(HfCtrlAddr, hf_ctrl_aided() & ~32'h1);
  cleared = hf_position(0);
  hf_read(HfStatusAddr, value);
  if (value !== 32'h0) fail($sformatf("HF_STATUS %h after aid_en was cleared, expected 0", value));
  hf_read(HfSharedAddr, value);
  if (value !== 32'h0) fail($sformatf("HF_SHARED %h after aid_en was cleared, expected 0", value));
  hf_poll_to_bit(0, cleared + 1000);
  bus.write_ok(HfCtrlAddr, hf_ctrl_aided());
  while (again < 0 && !afe_exhausted(
      0
  ) && hf_position(
      0
  ) < cleared + 1000 + (HfConfirmFrames + 2) * HfFrameBits) begin
    hf_poll_once();
    if (hf_polls[$].hf_status[1:0] == 2'b11) again = hf_polls[$].position[0];
  end
  $display("hf_regs: aid_en set again at bit %0d, H confirmed at bit %0d", cleared + 1000, again);
  if (again < 0) fail("H not confirmed again within confirm_frames and two frames of aid_en");
  hf_poll_until_end();
  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) void'(check_stream(b));
  hf_finish();
endtask

// core reset alone in mid-run: every head frequency register at its reset value, a write of
// HF_CTRL at the release either taken or refused, and the head acquired and confirmed again
task automatic test_hf_reset_core();
  logic [31:0] value;
  apb_status_e status;
  longint restart;
  nrc_stream_checker frames[Beams];
  int first_after[Beams];

  hf_start("top4_hf_reset", 1'b0, '1);
  hf_poll_to_bit(0, plusarg_int("reset_bit", 6000));
  hf_read(HfStatusAddr, value);
  if (value[1:0] != 2'b11) fail($sformatf("HF_STATUS %h before the reset, H not confirmed", value));

  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b0;
  core_clocks(20);
  restart_traces();
  if (hf_reads_trace != 0) $fclose(hf_reads_trace);
  hf_open_reads();
  hf_polls.delete();
  bus.read(HfStatusAddr, value, status);
  if (status != APB_SLVERR || value !== '0)
    fail($sformatf("HF_STATUS read in core reset ended %s with %h", status.name(), value));

  @(posedge pclk);
  fork
    #($urandom_range(ClkPeriod - 1)) rst_n = 1'b1;
    bus.write(HfCtrlAddr, hf_ctrl_aided(), status);
  join
  #(8 * ClkPeriod + 4 * pclk_period);
  hf_read(HfCtrlAddr, value);
  $display("hf_reset_core: HF_CTRL write at the release ended %s, HF_CTRL %h", status.name(),
           value);
  if (status == APB_OKAY && value !== hf_ctrl_aided()) fail("OKAY write at the release not taken");
  if (status == APB_SLVERR && value !== HfCtrlReset) fail("refused write at the release taken");
  if (status != APB_OKAY && status != APB_SLVERR) fail("write at the release did not complete");
  #(8 * ClkPeriod + 4 * pclk_period);
  hf_read(HfStatusAddr, value);
  if (value !== 32'h0) fail($sformatf("HF_STATUS %h after the core reset", value));
  hf_read(HfFreqAddr, value);
  if (value !== 32'h0) fail($sformatf("HF_FREQ %h after the core reset", value));
  hf_read(HfSharedAddr, value);
  if (value !== 32'h0) fail($sformatf("HF_SHARED %h after the core reset", value));
  read_reg("TIM_SETTLE", value);
  if (value !== TimSettleReset) fail($sformatf("TIM_SETTLE %h after the core reset", value));

  // the head acquires again, aided
  for (int b = 0; b < Beams; b++) first_after[b] = sink[b].beats.size();
  hf_configure("top4_hf_reset", 1'b0, '1);
  restart = hf_position(0);
  hf_poll_until_end();
  wait_beams_end('0);
  if (hf_first_hf_bit(1, 1'b1, restart) < 0) fail("H not confirmed after the core reset");
  for (int b = 0; b < Beams; b++) begin
    longint first_track = hf_first_beam_bit(b, 3, 1'b1, restart);
    nrc_ber_meter meter;
    frames[b] = new(frame_beats);
    frames[b].check(sink[b].beats, first_after[b]);
    if (frames[b].failures != 0) fail($sformatf("beam %0d: frame format failures", b));
    meter = measure_against(b, b, frames[b]);
    $display(
        "hf_reset_core beam %0d: TRACK at bit %0d after the restart at bit %0d, %0d frames aligned",
        b, first_track, restart, meter.frames_aligned);
    if (first_track < 0 || first_track - restart > HfAcquireBits)
      fail($sformatf("beam %0d: not in TRACK within 3,000 bits of the restart", b));
    if (meter.frames_aligned < 4 || meter.frames_unaligned > 1)
      fail($sformatf(
           "beam %0d: %0d frames match and %0d do not after the reset",
           b,
           meter.frames_aligned,
           meter.frames_unaligned
           ));
  end
  hf_finish();
endtask

// bus reset alone in mid-run with HF_CTRL writes in flight: the head stays confirmed and a read
// in the first bus cycle after the release returns it
task automatic test_hf_reset_bus();
  logic [31:0] value;
  apb_status_e status;
  nrc_stream_checker frames[Beams];

  hf_start("top4_hf_reset", 1'b0, '1);
  hf_poll_to_bit(0, plusarg_int("reset_bit", 6000));
  hf_read(HfStatusAddr, value);
  if (value[1:0] != 2'b11) fail($sformatf("HF_STATUS %h before the reset, H not confirmed", value));

  // writes of step_shift only, so that aiding stays on whichever write lands
  traffic_stop = 1'b0;
  fork
    begin
      traffic_done = 1'b0;
      while (!traffic_stop) begin
        if (!presetn) begin
          wait (presetn || traffic_stop);
          continue;
        end
        bus.write(HfCtrlAddr, {
                  hf_ctrl_aided() [31:8], 4'($urandom_range(13, 10)), hf_ctrl_aided() [3:0]},
                  status);
      end
      traffic_done = 1'b1;
    end
  join_none
  bus_clocks($urandom_range(6));
  bus_reset_read(HfStatusAddr, value, status);
  $display("hf_reset_bus: HF_STATUS read at the release ended %s with %h", status.name(), value);
  if (status != APB_OKAY || value[1:0] != 2'b11)
    fail($sformatf("HF_STATUS read at the release ended %s with %h", status.name(), value));
  hf_read(HfCtrlAddr, value);
  if ((value & ~32'hF0) !== (hf_ctrl_aided() & ~32'hF0) || value[7:4] < 10 || value[7:4] > 13)
    fail($sformatf("HF_CTRL %h after the bus reset, neither the old value nor a written one", value
         ));

  hf_poll_until_end();
  wait_beams_end('0);
  if (hf_status_misses(0, longint'(1) << 40, 32'h3, 32'h3, "hf_reset_bus") != 0)
    fail("H not kept confirmed across the bus reset");
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    check_reading_beam(b, '0, frames[b], 4);
    if (frames[b].slips != 0 || frames[b].unsynced != 0)
      fail($sformatf("beam %0d: slip or unsynchronized frame across the bus reset", b));
  end
  hf_finish();
endtask

// skew fields of the cold start heads, -round(s) of each channel skew, 0 for a neighbour
// outside the band
function automatic int hf_cold_skew(string name, int beam, int side);
  int table_4x_15db[Beams][2] = '{'{0, -5}, '{-8, 4}, '{-2, 8}, '{6, 0}};
  int table_4x_26db[Beams][2] = '{'{0, 8}, '{-8, 2}, '{8, -5}, '{-6, 0}};
  int table_8x_15db[Beams][2] = '{'{0, -7}, '{8, -2}, '{-5, 6}, '{-8, 0}};
  int table_8x_26db[Beams][2] = '{'{0, 3}, '{4, -8}, '{7, 8}, '{-2, 0}};
  case (name)
    "hf_cold_4x_15db": return table_4x_15db[beam][side];
    "hf_cold_4x_26db": return table_4x_26db[beam][side];
    "hf_cold_8x_15db": return table_8x_15db[beam][side];
    default: return table_8x_26db[beam][side];
  endcase
endfunction

// Cold start of a head with each neighbour at -16 dB under the calibration sequencer, from
// +-2 % and random phase, with aiding set in HF_CTRL before the run starts. Every beam must reach TRACK and its first sync within 3,000 bits, and H must stay valid
// from the shared lock to the end with every aided integrator inside its window.
task automatic test_hf_cold(string name);
  string case_name = {"top4_", name};
  string case_path = $sformatf("%s/dv/tests/cases/%s.json", root_dir, case_name);
  bit mode = name_has(name, "_8x_");
  int cycles_per_bit = mode ? 4 : 2;
  logic [31:0] sova = {8'h1C, 8'h08, 2'b00, 6'(plusarg_int("guard_pre", XtalkGuardPre)), 8'hA2};
  logic [31:0] value;
  logic [31:0] cal_status = '0;
  longint unsigned started;
  bit busy = 1'b1;
  bit aid_seen = 1'b0;
  longint provisional = -1;
  longint shared_seen = -1;
  longint dropped = -1;
  int window_misses = 0;
  int window_checks = 0;
  nrc_stream_checker frames[Beams];

  afe_run = '0;
  hf_polls.delete();
  hf_actions.delete();
  hf_freq_reads = 0;
  open_traces();
  hf_open_reads();
  power_on();
  hf_make_head(case_name);
  hf_load_timing(mode ? 8 : 4);

  // crosstalk settings with every beam idle
  frame_beats = XtalkFrameBeats;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  write_reg("SOVA", sova);
  write_xtalk_lock();
  write_reg("TIM_SETTLE", tim_settle_aided());
  for (int b = 0; b < Beams; b++) begin
    write_beam(b, "EVENT_EN", 32'h3F);
    bus.write_ok(xtc_addr(b, XtcSkew), xtc_skew_word(
                 hf_cold_skew(name, b, 0), hf_cold_skew(name, b, 1)));
  end
  load_head_bank(case_path);
  bus.write_ok(HfCtrlAddr, HfCtrlReset | 32'h1);
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));

  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;
  started = cycle;
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
  hf_read(HfCtrlAddr, value);
  aid_seen = value[0];
  if (value !== (HfCtrlReset | 32'h1))
    fail($sformatf("HF_CTRL %h after the start, expected the reset value with aid_en", value));

  // sequencer, head and beams polled until a source ends
  forever begin
    bit ended = 1'b0;
    logic [31:0] freq;
    hf_poll_t poll;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;
    if (busy) begin
      bus.read_ok(CalStatusAddr, cal_status);
      busy = cal_status[0];
      if (busy && cycle - started > longint'(XtalkLimitBits + 200) * cycles_per_bit) begin
        fail($sformatf(
             "sequencer still busy %0d bits after the start", (cycle - started) / cycles_per_bit));
        busy = 1'b0;
      end
    end
    hf_poll_once();
    poll = hf_polls[$];
    if (poll.hf_status[23:16] != 0 && shared_seen < 0) shared_seen = poll.position[0];
    if (poll.hf_status[0] && provisional < 0) begin
      provisional = poll.position[0];
      hf_read(HfFreqAddr, freq);
      $display("%s: H valid at bit %0d, HF_STATUS %h, HF_FREQ %0d", name, provisional,
               poll.hf_status, hf_signed20(freq));
      for (int b = 0; b < Beams; b++) begin
        int word = hf_word_of(hf_start_rate[b]);
        $display("%s: beam %0d track at %0d, %0d from H", name, b, word, word - hf_signed20(freq));
        if (word - hf_signed20(freq) > HfWindow * 256 || hf_signed20(freq) - word > HfWindow * 256)
          fail($sformatf(
               "%s: H %0d more than the window from beam %0d's track %0d",
               name,
               hf_signed20(
                   freq
               ),
               b,
               word
               ));
      end
    end
    if (provisional >= 0 && !poll.hf_status[0] && dropped < 0) dropped = poll.position[0];

    // every aided integrator within the window of a provisional H, which does not move
    if (poll.hf_status[1:0] == 2'b01 && hf_polls.size() % 4 == 0) begin
      hf_read(HfFreqAddr, freq);
      for (int b = 0; b < Beams; b++) begin
        logic [31:0] own;
        logic [31:0] status;
        read_beam(b, "STATUS", status);
        if (!status[2] || status[6]) continue;
        hf_read(beam_addr(b, "FREQ"), own);
        window_checks++;
        if (hf_signed20(
                own
            ) - hf_signed20(
                freq
            ) > HfWindow * 256 + 1 || hf_signed20(
                freq
            ) - hf_signed20(
                own
            ) > HfWindow * 256 + 1) begin
          if (window_misses < 4)
            $display("%s: beam %0d FREQ %0d, H %0d", name, b, hf_signed20(own), hf_signed20(freq));
          window_misses++;
        end
      end
    end
  end

  $display("%s: shared set from bit %0d, H valid from bit %0d, dropped at bit %0d", name,
           shared_seen, provisional, dropped);
  if (!aid_seen) fail("aid_en not set at the start of the run");
  if (busy) fail("the sources ended before the sequencer");
  if (cal_status[2:0] !== 3'b010 || cal_status[15:4] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done without fail", cal_status));
  for (int b = 0; b < Beams; b++) expect_result(b, 32'h0);
  if (shared_seen < 0) fail("no poll saw the shared pull-in set");
  if (provisional < 0) fail("H never valid");
  if (dropped >= 0) fail($sformatf("H dropped at bit %0d", dropped));
  if (window_checks == 0) fail("no aided integrator read while H was provisional");
  if (window_misses != 0)
    fail($sformatf("%0d of %0d integrator reads outside the window", window_misses, window_checks));
  hf_read(HfCtrlAddr, value);
  if (value !== (HfCtrlReset | 32'h1)) fail($sformatf("HF_CTRL %h after the run", value));

  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    int mark_of[$];
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint first_track = hf_first_beam_bit(b, 3, 1'b1);
    longint first_frame = hf_first_frame(meter);
    string beam_name = $sformatf("%s beam %0d", name, b);
    read_syncs(b, starts);
    lock_loss_frame_marks(starts, meter, frame_beats * 16, mark_of);
    $display("%s: frequency lock at bit %0d, TRACK at bit %0d, first frame at bit %0d, mark at %0d",
             beam_name, hf_first_beam_bit(b, 2, 1'b1), first_track, first_frame, starts[0]);
    if (first_track < 0 || first_track > HfAcquireBits)
      fail($sformatf("%s: TRACK at bit %0d, limit 3,000", beam_name, first_track));
    if (first_frame < 0 || first_frame > HfAcquireBits)
      fail($sformatf("%s: first frame at bit %0d, limit 3,000", beam_name, first_frame));
    else if (hf_grid_faults(b, frames[b], meter, mark_of, starts, first_frame, beam_name) != 0)
      fail($sformatf("%s: frames left the mark grid after the first", beam_name));
    if (first_track >= 0 && hf_track_exits(b, first_track, longint'(1) << 40) != 0)
      fail($sformatf("%s: out of TRACK after reaching it", beam_name));
    if (frames[b].truncated != 0 || frames[b].overflows != 0)
      fail($sformatf("%s: truncation or overflow with a free stream", beam_name));
  end
  hf_finish();
endtask
