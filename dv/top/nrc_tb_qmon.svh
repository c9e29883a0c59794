// included in the top-level testbenches

typedef struct {
  logic [31:0] status;
  logic [31:0] jitter;
  logic [31:0] bits;
  logic [31:0] bit_errors;
  logic [31:0] error_events;
  logic [31:0] histogram[64];
} qm_result_t;

typedef struct {
  longint unsigned bits;
  longint unsigned bit_errors;
  longint unsigned error_events;
  longint unsigned erased;
  int frame_errors[$];
  int frame_erased[$];
} qm_counts_t;

localparam logic [6:0] QmPrbsSeed = 7'h7E;
localparam int QmMarkBits = 32;

// set from the start of a window until its done is seen
bit qm_watch = 1'b0;

function automatic logic [6:0] qm_prbs_step(logic [6:0] state);
  return {state[5:0], state[6] ^ state[5]};
endfunction

function automatic logic [31:0] qm_ctrl(logic [2:0] select, logic [3:0] shift, bit pattern,
                                        bit start);
  return {15'h0, pattern, 4'h0, shift, 1'b0, select, 3'h0, start};
endfunction

// The pattern check of the monitor over beats [first, stop), from the first frame start on.
// Each frame also gives its own error count, for the match against the transmitted frames.
function automatic qm_counts_t qm_pattern_counts(const ref beat_rec_t beats[$], input int first,
                                                 input int stop, input int run);
  qm_counts_t counts;
  logic [6:0] state = QmPrbsSeed;
  int position = 0;
  int repeat_count = 0;
  int gap = 8;
  bit aligned = 0;
  int frame = -1;
  counts.bits = 0;
  counts.bit_errors = 0;
  counts.error_events = 0;
  counts.erased = 0;
  for (int i = first; i < stop; i++) begin
    for (int k = 0; k < 16; k++) begin
      bit data = beats[i].data[k];
      bit erased = beats[i].data[112+k];
      if (k == 0 && beats[i].user[0]) begin
        position = 0;
        state = QmPrbsSeed;
        repeat_count = 0;
        gap = 8;
        aligned = 1;
        frame++;
        counts.frame_errors.push_back(0);
        counts.frame_erased.push_back(0);
      end
      if (!aligned) continue;
      if (position >= QmMarkBits) begin
        if (erased) begin
          counts.erased++;
          counts.frame_erased[frame] += 1;
        end else begin
          counts.bits++;
          if (data != state[0]) begin
            counts.bit_errors++;
            counts.frame_errors[frame] += 1;
            if (gap == 8) counts.error_events++;
            gap = 0;
          end else if (gap < 8) gap++;
        end
        repeat_count++;
        if (repeat_count == run) begin
          repeat_count = 0;
          state = qm_prbs_step(state);
        end
      end
      if (position < 32) position++;
    end
  end
  return counts;
endfunction

// errors of every whole transmitted frame against the pattern
function automatic void qm_transmitted_errors(const ref byte tx[], const ref longint starts[$],
                                              input int frame_bits, input int run,
                                              ref int errors[$]);
  errors.delete();
  foreach (starts[f]) begin
    logic [6:0] state = QmPrbsSeed;
    int count = 0;
    if (starts[f] + frame_bits > tx.size()) break;
    for (int j = 0; j < frame_bits - QmMarkBits; j++) begin
      if (tx[starts[f]+QmMarkBits+j] != byte'(state[0])) count++;
      if (j % run == run - 1) state = qm_prbs_step(state);
    end
    errors.push_back(count);
  end
endfunction

// offset of the received frames in the transmitted ones, -1 when they fit nowhere; a frame
// with erased bits may show fewer errors than were sent
function automatic int qm_match_frames(const ref qm_counts_t received, const ref int sent[$]);
  for (int k = 0; k + received.frame_errors.size() <= sent.size(); k++) begin
    bit same = 1;
    foreach (received.frame_errors[f]) begin
      if (received.frame_erased[f] == 0 ? received.frame_errors[f] != sent[k+f] :
          received.frame_errors[f] > sent[k+f])
        same = 0;
    end
    if (same) return k;
  end
  return -1;
endfunction

function automatic void qm_read_sync_starts(string path, ref longint starts[$]);
  int fd = $fopen(path, "r");
  longint frame;
  longint start;
  longint stop;
  longint start_cycle;
  starts.delete();
  if (fd == 0) begin
    fail($sformatf("%s not readable", path));
    return;
  end
  while ($fscanf(fd, "%d %d %d %d", frame, start, stop, start_cycle) == 4) starts.push_back(start);
  $fclose(fd);
endfunction

function automatic int qm_frame_starts(nrc_axis_sink stream, int first);
  int count = 0;
  for (int i = first; i < stream.beats.size(); i++) if (stream.beats[i].user[0]) count++;
  return count;
endfunction

function automatic int qm_last_frame_start(nrc_axis_sink stream);
  for (int i = stream.beats.size() - 1; i >= 0; i--) if (stream.beats[i].user[0]) return i;
  return -1;
endfunction

// Opens a window in the middle of a frame and ends the pattern check with a write of
// QM_CTRL as the mark of the frame after `frames` checked ones arrives. The mark positions
// are never compared, so the write only has to land before the third beat of that frame.
task automatic qm_pattern_window(nrc_axis_sink stream, int unsigned frame_beats, logic [2:0] select,
                                 logic [3:0] shift, int frames, output int first_beat,
                                 output int stop_beat);
  logic [31:0] value;
  int earlier_beats;
  int later_beats;
  longint unsigned start = cycle;
  first_beat = -1;
  stop_beat  = -1;

  // two frames, then the middle of the next one
  while (qm_frame_starts(stream, 0) < 3 && cycle - start < 20000) core_clocks(1);
  if (qm_frame_starts(stream, 0) < 3) begin
    fail("quality monitor: fewer than three frames before the window");
    return;
  end
  while (stream.beats.size() - qm_last_frame_start(stream) != frame_beats / 2) core_clocks(1);

  earlier_beats = stream.beats.size();
  write_reg("QM_CTRL", qm_ctrl(select, shift, 1, 1));
  qm_watch = 1'b1;
  later_beats = stream.beats.size();
  if (qm_frame_starts(stream, earlier_beats) != 0) fail("quality monitor: start met a frame start");

  while (qm_frame_starts(stream, later_beats) == 0) core_clocks(1);
  for (int i = later_beats; i < stream.beats.size(); i++)
    if (stream.beats[i].user[0]) begin
      first_beat = i;
      break;
    end

  while (qm_frame_starts(stream, first_beat) <= frames && cycle - start < 200000) core_clocks(1);
  stop_beat = qm_last_frame_start(stream);
  write_reg("QM_CTRL", qm_ctrl(select, shift, 0, 0));
  if (stream.beats.size() > stop_beat + 2)
    fail($sformatf(
         "quality monitor: the check was stopped %0d beats into the frame",
         stream.beats.size() - stop_beat
         ));
  if (qm_frame_starts(stream, first_beat) != frames + 1)
    fail($sformatf(
         "quality monitor: %0d frames in the window, %0d wanted",
         qm_frame_starts(
             stream, first_beat
         ) - 1,
         frames
         ));
  read_reg("QM_STATUS", value);
  if (!value[2] || value[0])
    fail($sformatf("quality monitor: QM_STATUS %h at the pattern stop, window not running", value));
endtask

task automatic qm_wait_done(int unsigned limit);
  logic [31:0] value;
  longint unsigned start = cycle;
  do begin
    core_clocks(256);
    read_reg("QM_STATUS", value);
  end while (!value[0] && cycle - start < limit);
  if (!value[0])
    fail($sformatf("quality monitor: no done in %0d cycles, QM_STATUS %h", limit, value));
endtask

task automatic qm_read_results(output qm_result_t result);
  read_reg("QM_STATUS", result.status);
  read_reg("QM_JITTER", result.jitter);
  read_reg("QM_BITS", result.bits);
  read_reg("QM_BIT_ERRORS", result.bit_errors);
  read_reg("QM_ERROR_EVENTS", result.error_events);
  for (int bin = 0; bin < 64; bin++) begin
    write_reg("QM_HIST_SEL", 32'(bin));
    read_reg("QM_HIST_DATA", result.histogram[bin]);
  end
  $display("quality monitor: QM_STATUS %h, jitter %0d, %0d bits, %0d bit errors, %0d events",
           result.status, result.jitter, result.bits, result.bit_errors, result.error_events);
endtask

// counts read from the registers against the counts from the received stream
function automatic void qm_check_counts(const ref qm_result_t result, input qm_counts_t counts);
  $display("quality monitor: stream gives %0d bits, %0d bit errors, %0d events, %0d erased",
           counts.bits, counts.bit_errors, counts.error_events, counts.erased);
  if (longint'(result.bits) != counts.bits)
    fail($sformatf("QM_BITS %0d, expected %0d", result.bits, counts.bits));
  if (longint'(result.bit_errors) != counts.bit_errors)
    fail($sformatf("QM_BIT_ERRORS %0d, expected %0d", result.bit_errors, counts.bit_errors));
  if (longint'(result.error_events) != counts.error_events)
    fail($sformatf("QM_ERROR_EVENTS %0d, expected %0d", result.error_events, counts.error_events));
endfunction

// status, jitter, counts and histogram against the bit-true replay, written by compare.py as a
// line of busy, done, invalid, jitter, bits, bit errors and events, then the 64 bins
function automatic void qm_check_model(const ref qm_result_t result, input string path);
  int fd = $fopen(path, "r");
  longint unsigned model[7];
  longint unsigned model_bins[64];
  int differing = 0;
  if (fd == 0) begin
    fail($sformatf("quality monitor replay %s not readable", path));
    return;
  end
  foreach (model[i]) if ($fscanf(fd, "%d", model[i]) != 1) differing = -1;
  foreach (model_bins[i]) if ($fscanf(fd, "%d", model_bins[i]) != 1) differing = -1;
  $fclose(fd);
  if (differing < 0) begin
    fail($sformatf("quality monitor replay %s cut short", path));
    return;
  end
  if (longint'(result.status[2]) != model[0] || longint'(result.status[0]) != model[1] ||
      longint'(result.status[1]) != model[2])
    fail($sformatf(
         "QM_STATUS %h, model busy %0d done %0d invalid %0d",
         result.status,
         model[0],
         model[1],
         model[2]
         ));
  if (longint'(result.jitter) != model[3])
    fail($sformatf("QM_JITTER %0d, model %0d", result.jitter, model[3]));
  if (longint'(result.bits) != model[4] || longint'(result.bit_errors) != model[5] ||
      longint'(result.error_events) != model[6])
    fail($sformatf(
         "counts %0d %0d %0d, model %0d %0d %0d",
         result.bits,
         result.bit_errors,
         result.error_events,
         model[4],
         model[5],
         model[6]
         ));
  foreach (model_bins[i]) begin
    if (longint'(result.histogram[i]) != model_bins[i]) begin
      differing++;
      if (differing <= 4)
        fail($sformatf("QM_HIST_DATA bin %0d %0d, model %0d", i, result.histogram[i], model_bins[i]
             ));
    end
  end
  if (differing > 4) fail($sformatf("%0d histogram bins differ from the model", differing));
  $display("quality monitor: model jitter %0d, %0d histogram bins differ", model[3], differing);
endfunction

// results away from zero before a reset, so that the reset has something to clear. A
// window that the silence before the core reset falls into also leaves invalid set.
int qm_busy_bin = 0;

task automatic qm_start_fill(logic [2:0] select);
  write_reg("QM_CTRL", qm_ctrl(select, 4'd9, 1, 1));
endtask

task automatic qm_finish_fill(bit defect_in_window);
  qm_result_t result;
  qm_wait_done(40000);
  qm_read_results(result);
  qm_busy_bin = 0;
  foreach (result.histogram[i])
    if (result.histogram[i] > result.histogram[qm_busy_bin]) qm_busy_bin = i;
  write_reg("QM_HIST_SEL", 32'(qm_busy_bin));
  if (result.jitter == 0 || result.bits == 0 || result.bit_errors == 0 ||
      result.error_events == 0 || result.histogram[qm_busy_bin] == 0)
    fail($sformatf(
         "quality monitor: a result is zero before the reset, bin %0d holds %0d",
         qm_busy_bin,
         result.histogram[qm_busy_bin]
         ));
  if (result.status[1] != defect_in_window)
    fail($sformatf("quality monitor: QM_STATUS %h before the reset", result.status));
endtask

task automatic qm_fill(logic [2:0] select);
  qm_start_fill(select);
  qm_finish_fill(0);
endtask

// the bin that was full before the reset
task automatic qm_check_cleared(string when);
  logic [31:0] value;
  write_reg("QM_HIST_SEL", 32'(qm_busy_bin));
  read_reg("QM_HIST_DATA", value);
  if (value != 0)
    fail($sformatf("%s: QM_HIST_DATA of bin %0d reads %0d", when, qm_busy_bin, value));
  write_reg("QM_HIST_SEL", 32'h0);
endtask
