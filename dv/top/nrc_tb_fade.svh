// included in tb_nrc_rdc1

localparam int FadeErrorSpacing = 64;
localparam int FadeSpanAfter = 1000;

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

// Frames are placed where the BER meter put them. A frame that it could not place is put on
// the grid of the frame before, as the meter's own guess does, so that its errors still count.
function automatic int check_unerased_errors(nrc_stream_checker frames, nrc_ber_meter meter,
                                             longint first, longint last, string name);
  longint errors[$];
  bit delivered[] = new[last - first];
  longint position = -1;
  int violations = 0;
  int gap = 0;
  int widest_gap = 0;
  longint gap_end = 0;
  int cluster_size = 0;
  longint cluster_first = 0;

  // unerased errors in the span
  foreach (frames.first_beat_of[f]) begin
    int start = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    if (meter.frame_position[f] >= 0) position = meter.frame_position[f];
    else if (position >= 0)
      $display("%s: frame %0d not placed by the meter, taken at bit %0d", name, f, position);
    if (position >= 0) begin
      for (int i = start; i < stop; i++) begin
        for (int b = 0; b < 16; b++) begin
          longint nominal = position + 16 * (i - start) + b;
          if (nominal < first || nominal >= last || nominal >= meter.tx.size()) continue;
          delivered[nominal-first] = 1'b1;
          if (!sink.beats[i].data[112+b] && sink.beats[i].data[b] != meter.tx[nominal])
            errors.push_back(nominal);
        end
      end
      position += 16 * (stop - start);
    end
  end
  errors.sort();

  // the span must reach the stream, or the check sees nothing
  foreach (delivered[i]) begin
    gap = delivered[i] ? 0 : gap + 1;
    if (gap > widest_gap) begin
      widest_gap = gap;
      gap_end = first + i + 1;
    end
  end
  if (widest_gap >= FadeErrorSpacing)
    fail($sformatf(
         "%s: %0d transmitted bits before bit %0d are missing in the stream",
         name,
         widest_gap,
         gap_end
         ));

  // clusters of errors closer than the spacing
  foreach (errors[i]) begin
    if (i > 0 && errors[i] - errors[i-1] <= FadeErrorSpacing) cluster_size++;
    else begin
      cluster_first = errors[i];
      cluster_size  = 1;
    end
    if (cluster_size > 1 && (i + 1 == errors.size() || errors[i+1] - errors[i] > FadeErrorSpacing))
    begin
      violations++;
      $display("%s: %0d unerased errors from bit %0d to %0d", name, cluster_size, cluster_first,
               errors[i]);
    end
  end
  $display("%s: %0d unerased errors from bit %0d to %0d, %0d clusters within %0d bits", name,
           errors.size(), first, last, violations, FadeErrorSpacing);
  if (violations != 0)
    fail($sformatf(
         "%s: %0d clusters of unerased errors within %0d bits between bits %0d and %0d",
         name,
         violations,
         FadeErrorSpacing,
         first,
         last
         ));
  return violations;
endfunction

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
  void'(check_unerased_errors(frames, meter, first_bit, end_bit + FadeSpanAfter, case_name));
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask
