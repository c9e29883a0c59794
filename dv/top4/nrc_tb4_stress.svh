// included in tb_nrc_rdc4

bit stress_watch = 1'b0;
bit stress_access_open = 1'b0;
realtime stress_access_start;

// no unknown output, and every access within 5 pclk_i + 8 clk_i cycles
always @(posedge clk) begin
  if (stress_watch && $isunknown({gain_code, offset_code, cutoff_code, defect, tvalid, irq}))
    fail("unknown output while beams are switched");
end

always @(posedge pclk) begin
  if (stress_watch && apb.psel && apb.penable && !stress_access_open) begin
    stress_access_open  = 1'b1;
    stress_access_start = $realtime;
  end
  if (stress_access_open && apb.pready === 1'b1) begin
    stress_access_open = 1'b0;
    if ($realtime - stress_access_start > 5 * pclk_period + 8 * ClkPeriod)
      fail($sformatf("access at %h took %0t", apb.paddr, $realtime - stress_access_start));
  end
  if (stress_watch && $isunknown({apb.pready, apb.pslverr})) fail("unknown pready or pslverr");
end

// first sync within 3,000 bits, then the framer delay, the detection latency and one beat
localparam int unsigned StressRecovery = 2 * (3000 + FramerDelay + DetectLatency + 16) + 64;

logic [Beams-1:0] stress_on;
longint unsigned stress_touch[Beams][$];
int unsigned stress_disables[Beams];
int unsigned stress_overflows[Beams];

task automatic stress_ctrl(logic [Beams-1:0] enables);
  apb_status_e status;
  bus.write(global_addr("CTRL"), {20'h0, 4'(enables), 8'h00}, status);
  if (status != APB_OKAY) fail($sformatf("CTRL write of %b ended %s", enables, status.name()));
  for (int b = 0; b < Beams; b++) begin
    if (stress_on[b] != enables[b]) stress_touch[b].push_back(sink[b].cycle);
    if (stress_on[b] && !enables[b]) stress_disables[b]++;
  end
  stress_on = enables;
endtask

// a frame start of the beam accepted after the framer delay and detection latency
task automatic stress_wait_frame4(int beam, string what);
  longint unsigned from_sink = sink[beam].cycle;
  longint unsigned from = cycle;
  int unsigned seen = sink[beam].beats.size();
  forever begin
    while (sink[beam].beats.size() > seen) begin
      if (sink[beam].beats[seen].user[0] &&
            sink[beam].beats[seen].cycle > from_sink + 2 * (FramerDelay + DetectLatency))
        return;
      seen++;
    end
    if (cycle > from + StressRecovery) begin
      fail($sformatf(
           "beam %0d %s: no frame within %0d cycles of cycle %0d", beam, what, StressRecovery, from
           ));
      return;
    end
    @(posedge clk);
  end
endtask

// Frames follow each other without a gap while the beam itself is left alone, so a switch
// of another beam shows as a break. Pairs of frames around a switch of the beam and frames
// after dropped beats (overflow flag) are skipped.
// A frame cut to fewer than 5 beats can hold too few bits that are not erased to be placed.
task automatic stress_check_beam(int beam, nrc_stream_checker frames);
  nrc_ber_meter meter = measure_against(beam, beam, frames);
  int last = -1;
  int breaks = 0;
  $display("beam %0d: %0d errors in %0d bits, %0d frames aligned, %0d not, %0d switches", beam,
           meter.errors, meter.compared, meter.frames_aligned, meter.frames_unaligned,
           stress_touch[beam].size());
  if (frames.overflows > stress_overflows[beam])
    fail($sformatf(
         "beam %0d: %0d overflow frames after %0d long stalls",
         beam,
         frames.overflows,
         stress_overflows[beam]
         ));
  if (frames.truncated > stress_disables[beam] + stress_overflows[beam])
    fail($sformatf(
         "beam %0d: %0d truncated frames after %0d disables and %0d long stalls",
         beam,
         frames.truncated,
         stress_disables[beam],
         stress_overflows[beam]
         ));
  if (frames.slips != 0 || frames.unsynced != 0)
    fail($sformatf(
         "beam %0d: %0d slip and %0d unsynchronized frames", beam, frames.slips, frames.unsynced));
  for (int f = 0; f < frames.first_beat_of.size(); f++) begin
    int first = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
          sink[beam].beats.size();
    bit switched = 1'b0;
    if (meter.frame_position[f] < 0) begin
      if (stop - first >= 5 && stop != sink[beam].beats.size())
        fail($sformatf("beam %0d: frame %0d does not match its own source", beam, f));
      continue;
    end
    if (last >= 0) begin
      longint from = sink[beam].beats[frames.first_beat_of[last]].cycle;
      longint to = sink[beam].beats[first].cycle;
      longint gap = meter.frame_position[f] - meter.frame_position[last];
      int beats_between = first - frames.first_beat_of[last];
      foreach (stress_touch[beam][i])
      if (stress_touch[beam][i] >= from && stress_touch[beam][i] <= to) switched = 1'b1;
      if (!switched && !sink[beam].beats[first].user[4] &&
          gap != longint'(16 * beats_between)) begin
        breaks++;
        $display("beam %0d: frame %0d at bit %0d, %0d beats after frame %0d at bit %0d", beam, f,
                 meter.frame_position[f], beats_between, last, meter.frame_position[last]);
      end
    end
    last = f;
  end
  if (breaks != 0)
    fail($sformatf("beam %0d: %0d breaks while the beam was left alone", beam, breaks));
endtask

// beams 1 to 3 switched, flushed and swapped at random while beam 0 reads on
task automatic test_stress_beams4();
  nrc_stream_checker frames[Beams];
  apb_status_e status;
  int unsigned operations = plusarg_int("operations", 12);
  int unsigned count = 0;
  bit held = 1'b0;
  longint unsigned source_lines;
  nrc_ber_meter source = new();
  afe_run = '0;
  open_traces();
  power_on();
  configure_read(32);
  stress_on = '1;
  for (int b = 0; b < Beams; b++) begin
    stress_disables[b] = 0;
    stress_overflows[b] = 0;
    sink[b].ready_percent = 50 + $urandom_range(50);
  end
  start_beams("top4_stress", '0);
  if (!source.load($sformatf("%s/beam0.bits", run_dir))) $fatal(1, "beam 0 bits not readable");
  source_lines = 2 * longint'(source.tx.size());
  stress_watch = 1'b1;
  for (int b = 0; b < Beams; b++) stress_wait_frame4(b, "start");

  // an operation with its recovery takes up to about 12,000 cycles
  while (count < operations && g_beam[0].u_afe.lines + 12000 < source_lines) begin
    int beam = 1 + $urandom_range(Beams - 2);
    int unsigned kind = $urandom_range(5);
    logic [Beams-1:0] enables = stress_on;
    count++;

    // one held stream per run, so that enough operations fit
    if (kind == 4 && held) kind = 0;
    case (kind)
      0: begin
        $display("operation %0d: flush of beam %0d at cycle %0d", count, beam, cycle);
        enables[beam] = 1'b0;
        stress_ctrl(enables);
        core_clocks($urandom_range(200));
        enables[beam] = 1'b1;
        stress_ctrl(enables);
        stress_wait_frame4(beam, "flush");
      end
      1: begin
        $display("operation %0d: beam %0d %s at cycle %0d", count, beam,
                 stress_on[beam] ? "disabled" : "enabled", cycle);
        enables[beam] = !stress_on[beam];
        stress_ctrl(enables);
        if (enables[beam]) stress_wait_frame4(beam, "enable");
      end
      2: begin
        $display("operation %0d: swap of beam %0d at cycle %0d", count, beam, cycle);
        bus.write(beam_addr(beam, "PEQ_SWAP"), 32'h0000_0801, status);
        if (status != APB_OKAY) fail($sformatf("beam %0d: swap ended %s", beam, status.name()));
        stress_touch[beam].push_back(sink[beam].cycle);
      end
      3: begin
        bus.write(beam_addr(beam, "EVENT"), 32'h3F, status);
        if (status != APB_OKAY)
          fail($sformatf("beam %0d: EVENT write ended %s", beam, status.name()));
        bus.write(beam_addr(beam, "CNT_CLEAR"), 32'h3F, status);
        if (status != APB_OKAY)
          fail($sformatf("beam %0d: CNT_CLEAR ended %s", beam, status.name()));
      end
      4: begin
        // one stream held until its buffer overflows while the others run
        int unsigned length = 8800 + $urandom_range(1200);
        $display("operation %0d: stream of beam %0d held for %0d cycles at cycle %0d", count, beam,
                 length, cycle);
        stress_touch[beam].push_back(sink[beam].cycle);
        sink[beam].hold = 1'b1;
        core_clocks(length);
        sink[beam].hold = 1'b0;
        stress_touch[beam].push_back(sink[beam].cycle);
        if (stress_on[beam]) stress_overflows[beam]++;
        held = 1'b1;
      end
      default: begin
        // every switched beam at once, beam 0 left on
        $display("operation %0d: beams 1 to 3 flushed together at cycle %0d", count, cycle);
        stress_ctrl(4'b0001);
        core_clocks($urandom_range(400));
        stress_ctrl(4'b1111);
        for (int b = 1; b < Beams; b++) stress_wait_frame4(b, "common flush");
      end
    endcase
    core_clocks($urandom_range(2500));
  end

  // every beam on to the end of its source
  if (stress_on != '1) begin
    stress_ctrl('1);
    for (int b = 1; b < Beams; b++) stress_wait_frame4(b, "final enable");
  end
  $display("stress_beams4: %0d operations", count);
  if (count < 6) fail($sformatf("%0d operations before the sources ended, expected 6", count));
  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  check_reading_beam(0, '0, frames[0], 8);
  for (int b = 1; b < Beams; b++) stress_check_beam(b, frames[b]);
  bittrue_compare();
endtask
