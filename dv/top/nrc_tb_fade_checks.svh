// included by the fade tests of tb_nrc_rdc1 and tb_nrc_rdc4

localparam int FadeErrorSpacing = 64;
localparam int FadeSpanAfter = 1000;

// Frames are placed where the BER meter put them. A frame that it could not place is put on
// the grid of the frame before, as the meter's own guess does, so that its errors still count.
// Returns the faults found, a span missing from the stream and each cluster, and the first in
// fault.
function automatic int unerased_clusters(
    const ref beat_rec_t beats[$], input nrc_stream_checker frames, input nrc_ber_meter meter,
    input longint first, input longint last, input string name, output string fault);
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
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : beats.size();
    if (meter.frame_position[f] >= 0) position = meter.frame_position[f];
    else if (position >= 0)
      $display("%s: frame %0d not placed by the meter, taken at bit %0d", name, f, position);
    if (position >= 0) begin
      for (int i = start; i < stop; i++) begin
        for (int b = 0; b < 16; b++) begin
          longint nominal = position + 16 * (i - start) + b;
          if (nominal < first || nominal >= last || nominal >= meter.tx.size()) continue;
          delivered[nominal-first] = 1'b1;
          if (!beats[i].data[112+b] && beats[i].data[b] != meter.tx[nominal])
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
  fault = "";
  if (widest_gap >= FadeErrorSpacing)
    fault = $sformatf(
        "%s: %0d transmitted bits before bit %0d are missing in the stream",
        name,
        widest_gap,
        gap_end
    );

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
  if (violations != 0 && fault == "")
    fault = $sformatf(
        "%s: %0d clusters of unerased errors within %0d bits between bits %0d and %0d",
        name,
        violations,
        FadeErrorSpacing,
        first,
        last
    );
  return violations + (widest_gap >= FadeErrorSpacing ? 1 : 0);
endfunction
