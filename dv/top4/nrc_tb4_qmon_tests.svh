// included in tb_top4

`include "nrc_tb_qmon.svh"

longint unsigned qm_defect_cycles[Beams];

always @(posedge clk)
  if (qm_watch)
    for (int b = 0; b < Beams; b++) if (defect[b] === 1'b1) qm_defect_cycles[b]++;

task automatic qm_bittrue_compare(string qmon_path);
  string command;
  int status;
  if (regs_trace == 0) $fatal(1, "bit-true compare without traces");
  close_traces();
  command = $sformatf(
      {
        "python3 %s/dv/model/compare.py --beams %0d --regs %s/regs.trace",
        " --adc %s/adc{beam}.trace --beats %s/beats{beam}.trace --ready %s/ready{beam}.trace",
        " --qmon %s"
      },
      root_dir,
      Beams,
      run_dir,
      run_dir,
      run_dir,
      run_dir,
      qmon_path
  );
  $display("compare: %s", command);
  status = $system(command);
  if (status != 0)
    fail($sformatf("bit-true compare reported a mismatch or could not run (%0d)", status));
endtask

// Every beam reads the test pattern with its own set of flipped groups, and the monitor
// checks beam `beam` through its selector. The counts of the other beams must differ, so
// that a wrong selection cannot pass.
task automatic test_qmon4(int beam);
  localparam int Run = 3;
  localparam int Frames = 8;
  qm_result_t result;
  qm_counts_t counts;
  qm_counts_t other;
  nrc_ber_meter sent;
  longint starts[$];
  int sent_errors[$];
  int first_beat;
  int stop_beat;
  int offset;
  string qmon_path = {run_dir, "/qmon.model"};

  afe_run = '0;
  open_traces();
  power_on();
  configure_read(32);
  for (int b = 0; b < Beams; b++) begin
    make_channel($sformatf("top4_qmon_beam%0d", b), b);
    afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  end
  afe_run = '1;
  for (int b = 0; b < Beams; b++) qm_defect_cycles[b] = 0;

  qm_pattern_window(sink[beam], 32, 3'(beam), 4'd11, Frames, first_beat, stop_beat);
  if (first_beat < 0 || stop_beat < 0) return;
  qm_wait_done(60000);
  qm_watch = 1'b0;
  qm_read_results(result);

  counts = qm_pattern_counts(sink[beam].beats, first_beat, stop_beat, Run);
  qm_check_counts(result, counts);
  if (counts.frame_errors.size() != Frames)
    fail($sformatf("quality monitor: %0d frames counted", counts.frame_errors.size()));

  sent = new();
  if (!sent.load($sformatf("%s/beam%0d.bits", run_dir, beam)))
    fail("transmitted bits not readable");
  qm_read_sync_starts($sformatf("%s/beam%0d.sync", run_dir, beam), starts);
  qm_transmitted_errors(sent.tx, starts, 512, Run, sent_errors);
  offset = qm_match_frames(counts, sent_errors);
  $display("quality monitor: beam %0d frames are transmitted frames %0d on", beam, offset);
  if (offset < 0) fail("quality monitor: received frame errors differ from the planted ones");
  if (qm_defect_cycles[beam] != 0) fail("quality monitor: defect in the window");
  if (result.status[2:0] != 3'b001) fail($sformatf("QM_STATUS %h after done", result.status));

  // the same span of every other beam gives other counts
  for (int b = 0; b < Beams; b++) begin
    int first = -1;
    if (b == beam) continue;
    foreach (sink[b].beats[i])
    if (sink[b].beats[i].user[0] && sink[b].beats[i].cycle >= sink[beam].beats[first_beat].cycle) begin
      first = i;
      break;
    end
    if (first < 0 || first + Frames * 32 > sink[b].beats.size()) begin
      fail($sformatf("quality monitor: beam %0d has no frames beside the window", b));
      continue;
    end
    other = qm_pattern_counts(sink[b].beats, first, first + Frames * 32, Run);
    $display("quality monitor: beam %0d over the same span gives %0d bit errors", b,
             other.bit_errors);
    if (other.bit_errors == counts.bit_errors)
      fail($sformatf("quality monitor: beam %0d has the same error count as beam %0d", b, beam));
  end

  qm_bittrue_compare(qmon_path);
  qm_check_model(result, qmon_path);
endtask
