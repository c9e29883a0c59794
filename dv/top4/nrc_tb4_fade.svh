// included in tb_nrc_rdc4 after nrc_tb4_acquire.svh

`include "nrc_tb_fade_checks.svh"

// the windowed-sinc low-pass of the case, written to every beam's shadow bank
task automatic fade4_load_lowpass(string case_name, real cutoff);
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s/dv/tests/cases/%s.json --out %s --lowpass %.3f",
      root_dir,
      root_dir,
      case_name,
      bank_path,
      cutoff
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
endtask

// The fade of the case on every track, each with a seed of its own, and the beams enabled at
// bit 0. With +lowpass=C the bank is a windowed-sinc low-pass with its cutoff at C times the
// bit rate, swapped in before the enable, and an 8x case swaps in the reset bank otherwise.
task automatic test_fade4(string name);
  bit mode = name_has(name, "_8x");
  string case_name = {"top4_", name};
  real cutoff = 0.0;
  logic [31:0] status;
  logic [9:0] shown[Beams];
  bit checked[Beams];
  bit defect_seen[Beams];
  longint first_bit[Beams];
  longint end_bit[Beams];
  longint first_line[Beams];
  longint stop_line[Beams];
  nrc_stream_checker frames[Beams];
  int frame_bits;

  if (!$value$plusargs("lowpass=%f", cutoff)) cutoff = 0.0;
  afe_run = '0;
  open_traces();
  power_on();
  for (int b = 0; b < Beams; b++) make_channel(case_name, b);
  frame_bits = int'(channel_number($sformatf("%s/beam0.json", run_dir), "frame_len"));
  if (frame_bits < 16 || frame_bits % 16 != 0)
    $fatal(1, "frame length %0d of the case", frame_bits);

  // fade of each track, checked to 1,000 bits after its end
  for (int b = 0; b < Beams; b++) begin
    int fd = $fopen($sformatf("%s/beam%0d.defects", run_dir, b), "r");
    string kind;
    longint first;
    longint last;
    longint line_first;
    longint line_last;
    real depth;
    first_bit[b] = -1;
    if (fd == 0) $fatal(1, "defects of beam %0d not readable", b);
    while ($fscanf(
        fd, "%s %d %d %d %d %f", kind, first, last, line_first, line_last, depth
    ) == 6) begin
      if (kind != "fade" || first_bit[b] >= 0) continue;
      first_bit[b] = first;
      end_bit[b] = last;
      first_line[b] = line_first;
      stop_line[b] = line_last + (line_last - line_first) * FadeSpanAfter / (last - first);
    end
    $fclose(fd);
    if (first_bit[b] < 0) $fatal(1, "no fade on beam %0d", b);
    checked[b] = 1'b0;
    defect_seen[b] = 1'b0;
  end

  // settings and bank with the beams idle, then the enable
  frame_beats = frame_bits / 16;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  for (int b = 0; b < Beams; b++) write_beam(b, "EVENT_EN", 32'h3F);
  if (cutoff > 0.0) fade4_load_lowpass(case_name, cutoff);
  if (cutoff > 0.0 || mode) begin
    for (int b = 0; b < Beams; b++) write_beam(b, "PEQ_SWAP", 32'h0000_0801);
    for (int b = 0; b < Beams; b++) begin
      longint unsigned start = cycle;
      do read_beam(b, "STATUS", status); while (status[14] && cycle - start < 4000);
      if (status[14] || status[12] !== mode)
        fail($sformatf("beam %0d: STATUS %h after the swap", b, status));
    end
  end
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  for (int b = 0; b < Beams; b++) afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  afe_run = '1;

  // lock at the fade's start, and the flags through the judged span
  forever begin
    bit ended = 1'b0;
    bit polled = 1'b0;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;
    for (int b = 0; b < Beams; b++) begin
      longint line = lock_loss_lines(b);
      if (line < first_line[b] || line > stop_line[b]) continue;
      polled = 1'b1;
      read_beam(b, "STATUS", status);
      if (status[6]) defect_seen[b] = 1'b1;
      if (!checked[b]) begin
        checked[b] = 1'b1;
        shown[b]   = status[9:0];
        $display("%s beam %0d: line %0d, fade starts, STATUS %h", name, b, line, status);
        if (status[3:2] != 2'b11)
          fail(
              $sformatf(
              "%s beam %0d: timing loop not locked at the fade's start (STATUS %h)", name, b, status
              ));
      end else if (status[9:0] != shown[b]) begin
        $display("%s beam %0d: line %0d, STATUS %h", name, b, line, status);
        shown[b] = status[9:0];
      end
    end
    if (!polled) core_clocks(16);
  end
  wait_beams_end('0);

  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    string beam_name = $sformatf("%s beam %0d", name, b);
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    string fault;
    if (!checked[b]) fail({beam_name, ": the fade's start was never polled"});
    $display(
        "%s: %0d errors and %0d erased before the fade, %0d errors and %0d erased to bit %0d, defect_o %0s",
        beam_name, meter.errors_between(0, first_bit[b]), meter.erased_between(0, first_bit[b]),
        meter.errors_between(first_bit[b], end_bit[b] + FadeSpanAfter), meter.erased_between(
        first_bit[b], end_bit[b] + FadeSpanAfter), end_bit[b] + FadeSpanAfter,
        defect_seen[b] ? "seen" : "not seen");
    if (unerased_clusters(
            sink[b].beats,
            frames[b],
            meter,
            first_bit[b],
            end_bit[b] + FadeSpanAfter,
            beam_name,
            fault
        ) != 0)
      fail(fault);
  end
  acq_compare();
endtask
