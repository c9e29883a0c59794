// included in tb_nrc_rdc4

`include "nrc_tb_fade_checks.svh"

localparam real FadeLowpassCutoff = 0.6;

// the first fade of a beam's track, in bits and afe lines
task automatic fade4_read_span(int beam, output longint first_bit, output longint end_bit,
                               output longint first_line, output longint end_line);
  int fd = $fopen($sformatf("%s/beam%0d.defects", run_dir, beam), "r");
  string kind;
  longint first;
  longint last;
  longint line_first;
  longint line_last;
  real depth;
  first_bit = -1;
  end_bit = -1;
  first_line = -1;
  end_line = -1;
  if (fd == 0) begin
    fail($sformatf("beam %0d: defects not readable", beam));
    return;
  end
  while ($fscanf(
      fd, "%s %d %d %d %d %f", kind, first, last, line_first, line_last, depth
  ) == 6) begin
    if (kind == "fade" && first_bit < 0) begin
      first_bit = first;
      end_bit = last;
      first_line = line_first;
      end_line = line_last;
    end
  end
  $fclose(fd);
  if (first_bit < 0) fail($sformatf("beam %0d: no fade in the channel case", beam));
endtask

// a windowed-sinc low-pass bank written to every beam and swapped in with the beams idle
task automatic fade4_load_lowpass(string case_name);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  logic [31:0] status;
  int count = 0;
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s/dv/tests/cases/%s.json --out %s --lowpass %.2f",
      root_dir,
      root_dir,
      case_name,
      bank_path,
      FadeLowpassCutoff
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "low-pass bank failed for %s", case_name);
  fd = $fopen(bank_path, "r");
  if (fd == 0) $fatal(1, "cannot read %s", bank_path);
  while ($fscanf(
      fd, "%h", code
  ) == 1) begin
    for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SHADOW", 32'(code), count);
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
  for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SWAP", 32'h0000_0801);
  for (int b = 0; b < Beams; b++) do read_beam(b, "STATUS", status); while (status[14]);
endtask

// The fade rule on every beam of the head. Each loop must be locked at its fade's start, so
// that a read that never acquired is not taken for a miss of the rule.
task automatic test_fade4(string name);
  bit mode = name_has(name, "_8x");
  string case_name = {"top4_", name};
  nrc_stream_checker frames[Beams];
  longint first_bit[Beams];
  longint end_bit[Beams];
  longint first_line[Beams];
  longint end_line[Beams];
  longint stop_line[Beams];
  logic [9:0] shown[Beams];
  bit started[Beams];
  bit offtrack_seen[Beams];
  logic [31:0] value;

  afe_run = '0;
  open_traces();
  power_on();
  acq_configure(mode, 128, 1'b0);
  if (plusarg_int("lowpass", 1) != 0) fade4_load_lowpass(case_name);
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  start_beams(case_name, '0);
  for (int b = 0; b < Beams; b++) begin
    fade4_read_span(b, first_bit[b], end_bit[b], first_line[b], end_line[b]);
    stop_line[b] = end_line[b] + (end_line[b] - first_line[b]) * FadeSpanAfter /
        (end_bit[b] - first_bit[b]);
    started[b] = 1'b0;
    offtrack_seen[b] = 1'b0;
  end

  // lock at each fade's start, and the flags through the judged span
  forever begin
    bit ended = 1'b1;
    for (int b = 0; b < Beams; b++) begin
      if (lock_loss_lines(b) < first_line[b] || lock_loss_lines(b) >= stop_line[b]) begin
        ended &= lock_loss_lines(b) >= stop_line[b] || afe_exhausted(b);
        continue;
      end
      ended = 1'b0;
      read_beam(b, "STATUS", value);
      if (!started[b]) begin
        started[b] = 1'b1;
        shown[b]   = value[9:0];
        $display("%s beam %0d: bit %0d, fade starts, STATUS %h", name, b, first_bit[b], value);
        if (value[3:2] != 2'b11)
          fail($sformatf(
               "%s beam %0d: timing loop not locked at the fade's start (STATUS %h)", name, b, value
               ));
      end
      if (value[8]) offtrack_seen[b] = 1'b1;
      if (value[9:0] != shown[b]) begin
        $display("%s beam %0d: line %0d, STATUS %h", name, b, lock_loss_lines(b), value);
        shown[b] = value[9:0];
      end
    end
    if (ended) break;
    core_clocks(1);
  end
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    string beam_name = $sformatf("%s beam %0d", name, b);
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    if (!started[b]) fail({beam_name, ": the fade's start was never reached"});
    $display("%s: off-track %0s, %0d bit errors before the fade, %0d from bit %0d to %0d",
             beam_name, offtrack_seen[b] ? "seen" : "not seen", meter.errors_between(0, first_bit[b]
             ), meter.errors_between(first_bit[b], end_bit[b]), first_bit[b], end_bit[b]);
    void'(check_unerased_errors(
        sink[b].beats,
        frames[b],
        meter,
        first_bit[b],
        end_bit[b] + longint'(FadeSpanAfter),
        beam_name
    ));
  end
  acq_compare();
endtask
