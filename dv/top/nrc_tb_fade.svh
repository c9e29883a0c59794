// included in tb_nrc_rdc1

`include "nrc_tb_fade_checks.svh"

// first and end bit and clock of the first fade in the channel case
task automatic read_fade_span(output longint first_bit, output longint end_bit,
                              output longint first_cycle, output longint end_cycle);
  int fd;
  string kind;
  longint first;
  longint last;
  longint cycle_first;
  longint cycle_last;
  real depth;
  first_bit = -1;
  end_bit = -1;
  first_cycle = -1;
  end_cycle = -1;
  fd = $fopen({run_dir, "/channel.defects"}, "r");
  if (fd == 0) begin
    fail("channel.defects not readable");
    return;
  end
  while ($fscanf(
      fd, "%s %d %d %d %d %f", kind, first, last, cycle_first, cycle_last, depth
  ) == 6) begin
    if (kind == "fade" && first_bit < 0) begin
      first_bit = first;
      end_bit = last;
      first_cycle = cycle_first;
      end_cycle = cycle_last;
    end
  end
  $fclose(fd);
  if (first_bit < 0) fail("no fade in channel.defects");
endtask

// a fade must be flagged off-track, and no burst of errors may leave the block unerased
task automatic test_fade(string case_name, bit mode);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  bit offtrack_seen = 0;
  int unsigned held = 0;
  longint first_bit;
  longint end_bit;
  longint first_cycle;
  longint end_cycle;
  string fault;
  start_read_traffic(case_name, mode, 64);
  read_fade_span(first_bit, end_bit, first_cycle, end_cycle);

  wait (u_afe.lines >= first_cycle);
  while (u_afe.lines < end_cycle) begin
    read_beam("STATUS", value);
    if (value[8]) offtrack_seen = 1;
    if (defect === 1'b1) held++;
  end
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  $display("%s: off-track %0s, defect_o high at %0d polls, %0d bit errors from bit %0d to %0d",
           case_name, offtrack_seen ? "seen" : "not seen", held, meter.errors_between(
           first_bit, end_bit), first_bit, end_bit);
  if (!offtrack_seen) fail("the fade never flagged off-track");
  read_beam("EVENT", value);
  if (!value[4]) fail("EVENT.defect_start not set by the fade");
  if (unerased_clusters(
          sink.beats, frames, meter, first_bit, end_bit + FadeSpanAfter, case_name, fault
      ) != 0)
    fail(fault);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask
