// included in tb_nrc_rdc1

`include "nrc_tb_qmon.svh"

longint unsigned qm_defect_cycles;

always @(posedge clk) if (qm_watch && defect === 1'b1) qm_defect_cycles++;

task automatic qm_bittrue_compare(string qmon_path);
  string command;
  int status;
  sink.close_trace();
  $fflush(adc_trace);
  $fflush(regs_trace);
  $fflush(ready_trace);
  command = $sformatf(
      "python3 %s/dv/model/compare.py --regs %s/regs.trace --adc %s/adc.trace --beats %s/beats.trace --ready %s/ready.trace --qmon %s",
      root_dir,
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

// A read of the test pattern with flipped groups of channel bits, and with a dropout when
// `with_defect` is set. Eight frames are checked in a window of 2,048 crossings.
task automatic test_qmon_read(string case_name, bit with_defect, int run = 3, bit mode = 0);
  localparam int Frames = 8;
  qm_result_t result;
  qm_counts_t counts;
  nrc_ber_meter sent;
  longint starts[$];
  int sent_errors[$];
  int first_beat;
  int stop_beat;
  int offset;
  string qmon_path = {run_dir, "/qmon.model"};

  open_traces();
  power_on();
  configure_read(mode, 32);
  if (run == 2) begin
    write_reg("CTRL", 32'h0000_0000 | mode);
    write_reg("TARGET", 32'h0000_0043);
    write_reg("CTRL", 32'h0000_0100 | mode);
  end
  start_channel(case_name);
  qm_defect_cycles = 0;
  qm_pattern_window(sink, 32, 3'd0, 4'd11, Frames, first_beat, stop_beat);
  if (first_beat < 0 || stop_beat < 0) return;
  qm_wait_done(mode ? 100000 : 60000);
  qm_watch = 1'b0;
  qm_read_results(result);

  // counts from the received stream
  counts = qm_pattern_counts(sink.beats, first_beat, stop_beat, run);
  qm_check_counts(result, counts);
  if (counts.frame_errors.size() != Frames)
    fail($sformatf("quality monitor: %0d frames counted", counts.frame_errors.size()));
  if (counts.bit_errors == 0) fail("quality monitor: no planted error in the checked frames");

  // the checked frames against the transmitted ones
  sent = new();
  if (!sent.load({run_dir, "/channel.bits"})) fail("transmitted bits not readable");
  qm_read_sync_starts({run_dir, "/channel.sync"}, starts);
  qm_transmitted_errors(sent.tx, starts, 512, run, sent_errors);
  offset = qm_match_frames(counts, sent_errors);
  $display("quality monitor: checked frames are transmitted frames %0d on, defect %0d cycles",
           offset, qm_defect_cycles);
  if (offset < 0) fail("quality monitor: received frame errors differ from the planted ones");
  if (with_defect) begin
    if (qm_defect_cycles == 0) fail("quality monitor: no defect in the window");
    if (counts.erased == 0) fail("quality monitor: no erased bit in the checked frames");
  end else if (run == 3 && qm_defect_cycles != 0) begin
    fail("quality monitor: defect in a clean window");
  end
  if (result.status[1] != (qm_defect_cycles != 0))
    fail($sformatf(
         "quality monitor: QM_STATUS %h with defect_o high for %0d cycles of the window",
         result.status,
         qm_defect_cycles
         ));
  if (!result.status[0] || result.status[2])
    fail($sformatf("QM_STATUS %h after done", result.status));

  qm_bittrue_compare(qmon_path);
  qm_check_model(result, qmon_path);
endtask

task automatic run_qmon_test(string name);
  case (name)
    "qmon_pattern": test_qmon_read("qmon_pattern", 0);
    "qmon_defect": test_qmon_read("qmon_defect", 1);
    "qmon_pattern_run2": test_qmon_read("qmon_pattern_run2", 0, 2);
    "qmon_pattern_8x": test_qmon_read("qmon_pattern_8x", 0, 3, 1);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
