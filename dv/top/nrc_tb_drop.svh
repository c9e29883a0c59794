// included in tb_nrc_rdc1

// dropouts of one depth, edge and start phase against the detection delay; holds that start
// between the dropouts are listed and counted, not judged
task automatic test_drop_edge(bit mode);
  int count = plusarg_int("dropouts", 8);
  int length = plusarg_int("length", 200);
  int gap = plusarg_int("gap", 1200);
  real snr_db = plusarg_real("snr_db", 20.0);
  real offset = plusarg_real("freq_offset", 0.0);
  real depth = plusarg_real("depth", 0.1);
  real onset = plusarg_real("onset", 0.0);
  real phase = plusarg_real("phase", 0.0);
  string runs = plusarg_string("runs", "maxentropic");
  int delay = mode ? 64 : 32;
  int first_bit = 3000;
  real starts[$];
  string items = "";
  int late = 0;
  int unflagged = 0;
  int false_holds = 0;
  int worst = 0;
  real position = real'(first_bit) + phase;
  for (int i = 0; i < count; i++) begin
    starts.push_back(position);
    items = $sformatf(
        "%s%s{\"type\": \"dropout\", \"start\": %.3f, \"length\": %0d, \"depth\": %.3f, \"onset\": %.2f}",
        items,
        i == 0 ? "" : ", ",
        position,
        length,
        depth,
        onset
    );
    position += real'(length + gap);
  end
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 1024, \"snr_db\": %.2f, \"freq_offset\": %.5f, \"run_distribution\": \"%s\", \"defects\": [%s]}",
                     int'(position) + 200,
                     mode ? 8 : 4,
                     snr_db,
                     offset,
                     runs,
                     items
                     ));
  max_cycles = 64'(int'(position) + 200) * (mode ? 4 : 2) + 20000;
  open_traces();
  power_on();
  configure_read(mode, RuleFrameBeats);
  start_channel_json();
  wait_channel_end();

  foreach (starts[i]) begin
    longint full = line_after_bit(starts[i] + onset);
    longint last = line_before_bit(starts[i] + real'(length) - onset);
    longint stop = line_before_bit(starts[i] + real'(length + gap));
    longint last_low = -1;
    longint hold_end = -1;
    int flag_delay;
    if (stop >= defect_trace.size()) begin
      fail("defect trace ends before the last dropout is judged");
      break;
    end
    for (longint line = full; line <= last; line++) if (!defect_trace[line]) last_low = line;
    flag_delay = last_low < 0 ? 0 : int'(last_low + 1 - full);
    for (longint line = last; line <= stop && hold_end < 0; line++)
    if (!defect_trace[line]) hold_end = line;
    if (flag_delay > worst) worst = flag_delay;
    $display(
        "drop_edge: dropout at bit %.3f, t0 at line %0d, defect_o held from t0 + %0d (limit %0d), hold ends %.1f bits after the dropout",
        starts[i], full, flag_delay, delay, real'(hold_end - line_after_bit(
        starts[i] + real'(length))) * 2.0 / channel_samples_per_bit());
    if (last_low == last) unflagged++;
    else if (flag_delay > delay && depth <= 0.1) late++;

    // holds that start more than 100 bits after this hold and before the next dropout
    for (longint line = hold_end + 1; hold_end >= 0 && line <= stop; line++) begin
      if (!defect_trace[line] || defect_trace[line-1]) continue;
      if (bit_of_line(line) - bit_of_line(hold_end) <= 100) continue;
      false_holds++;
      $display("drop_edge: hold at bit %0d between the dropouts", bit_of_line(line));
    end
  end
  $display(
      "drop_edge: %0dx, %.1f dB, depth %.3f, onset %.1f, phase %.2f, %s runs: worst delay %0d of %0d cycles, %0d late, %0d never flagged, %0d false holds",
      mode ? 8 : 4, snr_db, depth, onset, phase, runs, worst, delay, late, unflagged, false_holds);
  if (late != 0)
    fail($sformatf("defect_o low after t0 + %0d in %0d of %0d dropouts", delay, late, count));
  if (unflagged != 0 && depth <= 0.1)
    fail($sformatf("%0d of %0d dropouts never raised defect_o", unflagged, count));
endtask

task automatic run_drop_test(string name);
  case (name)
    "drop_edge_4x": test_drop_edge(0);
    "drop_edge_8x": test_drop_edge(1);
    "level_drop_case":
    test_level_step_holds(plusarg_string("case", "level_drop_20db"), plusarg_int("mode", 0), 1.0);
    default: $fatal(1, "unknown drop test %s", name);
  endcase
endtask
