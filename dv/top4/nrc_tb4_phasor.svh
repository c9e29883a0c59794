// included in tb_nrc_rdc4 after nrc_tb4_head_freq.svh

// HF_PULL as the interface specification gives it
localparam logic [15:0] HfPullAddr = 16'h006C;
localparam logic [31:0] HfPullReset = 32'h0701_3653;
localparam logic [31:0] HfPullWritable = 32'h0F1F_3777;

function automatic int phasor_distance(int first, int second);
  return first > second ? first - second : second - first;
endfunction

// a refused read fails the test without stopping it
task automatic hf_pull_read(output logic [31:0] value);
  apb_status_e status;
  bus.read(HfPullAddr, value, status);
  if (status != APB_OKAY) fail($sformatf("read of HF_PULL ended %s", status.name()));
endtask

// Cold start of four beams with the phasor pull-in at the reset value of HF_PULL, aided, with
// the crosstalk timing settings and no canceller, on a head at +-2 % with track rates within
// 0.1 % of it, with or without each neighbour at -16 dB. H must be provisional within the
// window of every track, a beam in TRACK must read its integrator within the window of its own
// track, and every beam must find its first sync by bit 3,000. A name with _block7 writes the
// block of shot 2 as 7 right after the enables, the longest block and the only one whose block
// sum takes its top bit from the sign fill of the shift, and windows of 256 strobes, so that
// the window holds two such blocks and gives a product.
task automatic test_hf_phasor(string name);
  string case_name = {"top4_", name};
  bit mode = name_has(name, "_8x");
  logic [31:0] value;
  logic [31:0] freq;
  logic [31:0] pull = HfPullReset;
  int window;
  int track_word[Beams];
  longint provisional = -1;
  longint dropped = -1;
  int head_checks = 0;
  int head_misses = 0;
  int track_checks = 0;
  int track_misses = 0;
  int worst[Beams];
  int shot_seen = 0;
  int shots_before = -1;
  nrc_stream_checker frames[Beams];

  hf_start(case_name, mode, '1, 1'b0);
  if (name_has(name, "_block7")) begin
    pull = {HfPullReset[31:28], 4'd8, HfPullReset[23:11], 3'd7, HfPullReset[7:0]};
    bus.write_ok(HfPullAddr, pull);
  end
  hf_pull_read(value);
  if (value !== pull) fail($sformatf("HF_PULL %h, expected %h", value, pull));
  hf_read(HfCtrlAddr, value);
  window = int'(value[23:16]) * 256;
  for (int b = 0; b < Beams; b++) begin
    track_word[b] = hf_word_of(hf_start_rate[b]);
    worst[b] = 0;
    $display("%s: beam %0d track at %0d NCO LSB, window %0d", name, b, track_word[b], window);
  end

  forever begin
    bit ended = 1'b0;
    hf_poll_t poll;
    for (int b = 0; b < Beams; b++) ended |= afe_exhausted(b);
    if (ended) break;
    hf_poll_once();
    poll = hf_polls[$];

    // the shot number climbs to the last shot of HF_PULL before H, and reads 0 with H valid
    if (poll.hf_status[5:4] == 2'd3) fail($sformatf("HF_STATUS %h, shot 3", poll.hf_status));
    if (poll.hf_status[0] && poll.hf_status[5:4] != 2'd0)
      fail($sformatf("HF_STATUS %h, a shot with H valid", poll.hf_status));
    if (!poll.hf_status[0] && int'(poll.hf_status[5:4]) > shot_seen)
      shot_seen = int'(poll.hf_status[5:4]);

    // every provisional H against every track
    if (poll.hf_status[1:0] == 2'b01 &&
        (hf_polls.size() < 2 || hf_polls[hf_polls.size()-2].hf_status[1:0] != 2'b01)) begin
      hf_read(HfFreqAddr, freq);
      if (provisional < 0) begin
        provisional  = poll.position[0];
        shots_before = shot_seen;
      end
      $display("%s: H provisional at bit %0d, HF_STATUS %h, HF_FREQ %0d", name, poll.position[0],
               poll.hf_status, hf_signed20(freq));
      for (int b = 0; b < Beams; b++) begin
        int distance = phasor_distance(hf_signed20(freq), track_word[b]);
        head_checks++;
        $display("%s: beam %0d track %0d from H", name, b, track_word[b] - hf_signed20(freq));
        if (distance > window) begin
          fail($sformatf(
               "%s: H %0d is %0d from beam %0d's track at %0d, window %0d",
               name,
               hf_signed20(
                   freq
               ),
               distance,
               b,
               track_word[b],
               window
               ));
          head_misses++;
        end
      end
    end
    if (provisional >= 0 && !poll.hf_status[0] && dropped < 0) dropped = poll.position[0];

    // every beam in TRACK against its own track, reads of one NCO LSB of truncation allowed
    for (int b = 0; b < Beams; b++) begin
      int distance;
      if (!poll.beam_status[b][3] || poll.beam_status[b][6]) continue;
      hf_read(beam_addr(b, "FREQ"), value);
      distance = phasor_distance(hf_signed20(value), track_word[b]);
      track_checks++;
      if (distance > worst[b]) worst[b] = distance;
      if (distance > window + 1) begin
        if (track_misses < 6)
          $display(
              "%s: beam %0d in TRACK at bit %0d with FREQ %0d, track %0d",
              name,
              b,
              poll.position[b],
              hf_signed20(
                  value
              ),
              track_word[b]
          );
        track_misses++;
      end
    end
  end

  $display("%s: H provisional from bit %0d, dropped at bit %0d", name, provisional, dropped);
  if (provisional < 0) fail($sformatf("%s: H never provisional", name));
  else if (shots_before != 2)
    fail($sformatf(
         "%s: shot %0d the highest polled before H, expected 2 of three shots", name, shots_before
         ));
  if (track_misses != 0)
    fail($sformatf(
         "%s: %0d of %0d reads of a beam in TRACK off its track's window",
         name,
         track_misses,
         track_checks
         ));
  hf_pull_read(value);
  if (value !== pull) fail($sformatf("HF_PULL %h after the run", value));

  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) frames[b] = check_stream(b);
  for (int b = 0; b < Beams; b++) begin
    longint starts[$];
    int mark_of[$];
    nrc_ber_meter meter = measure_against(b, b, frames[b]);
    longint first_frame = hf_first_frame(meter);
    longint first_sync = -1;
    string beam_name = $sformatf("%s beam %0d", name, b);
    foreach (hf_polls[i])
    if (first_sync < 0 && hf_polls[i].beam_status[b][5:4] == 2'd1)
      first_sync = hf_polls[i].position[b];
    read_syncs(b, starts);
    lock_loss_frame_marks(starts, meter, frame_beats * 16, mark_of);
    $display(
        "%s: frequency lock at bit %0d, TRACK at bit %0d, sync polled at bit %0d, first frame at bit %0d, widest TRACK read %0d from the track",
        beam_name, hf_first_beam_bit(b, 2, 1'b1), hf_first_beam_bit(b, 3, 1'b1), first_sync,
        first_frame, worst[b]);
    if (first_frame < 0 || first_frame > HfAcquireBits)
      fail($sformatf("%s: first frame at bit %0d, limit 3,000", beam_name, first_frame));
    else if (hf_grid_faults(b, frames[b], meter, mark_of, starts, first_frame, beam_name) != 0)
      fail($sformatf("%s: frames left the mark grid after the first", beam_name));
    if (frames[b].truncated != 0 || frames[b].overflows != 0)
      fail($sformatf("%s: truncation or overflow with a free stream", beam_name));
  end
  hf_finish();
endtask

// HF_PULL reset value, fields written with random data and strobes and read back, and the
// value kept across a run of the other head frequency registers
task automatic test_hf_pull_regs();
  logic [31:0] model = HfPullReset;
  logic [31:0] value;
  apb_status_e status;

  afe_run = '1;
  power_on();
  hf_pull_read(value);
  if (value !== HfPullReset)
    fail($sformatf("HF_PULL %h after power-up, expected %h", value, HfPullReset));
  for (int i = 0; i < 60; i++) begin
    logic [31:0] data = $urandom;
    logic [ 3:0] strb = 4'($urandom);
    logic [31:0] byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    bus.write(HfPullAddr, data, status, strb);
    if (status != APB_OKAY)
      fail($sformatf("HF_PULL write %h/%b ended %s", data, strb, status.name()));
    model = ((model & ~byte_mask) | (data & byte_mask)) & HfPullWritable;
    core_clocks($urandom_range(40, 2));
    hf_pull_read(value);
    if (value !== model)
      fail($sformatf("HF_PULL reads %h after %h/%b, expected %h", value, data, strb, model));
    bus.read_ok(HfCtrlAddr, value);
    if (value !== HfCtrlReset) fail($sformatf("HF_CTRL %h after an HF_PULL write", value));
  end

  // each field alone at its largest and smallest value
  for (int field_index = 0; field_index < 6; field_index++) begin
    int lsb[6] = '{0, 4, 8, 12, 16, 24};
    int width[6] = '{3, 3, 3, 2, 5, 4};
    logic [31:0] field_mask = ((32'h1 << width[field_index]) - 1) << lsb[field_index];
    bus.write(HfPullAddr, HfPullReset | field_mask, status);
    if (status != APB_OKAY) fail($sformatf("HF_PULL write ended %s", status.name()));
    hf_pull_read(value);
    if (value !== (HfPullReset | field_mask))
      fail($sformatf("HF_PULL reads %h, expected %h", value, HfPullReset | field_mask));
    bus.write(HfPullAddr, HfPullReset & ~field_mask, status);
    if (status != APB_OKAY) fail($sformatf("HF_PULL write ended %s", status.name()));
    hf_pull_read(value);
    if (value !== (HfPullReset & ~field_mask))
      fail($sformatf("HF_PULL reads %h, expected %h", value, HfPullReset & ~field_mask));
  end

  // a power-on reset returns the reset value
  bus.write(HfPullAddr, 32'h0, status);
  power_on();
  hf_pull_read(value);
  if (value !== HfPullReset)
    fail($sformatf("HF_PULL %h after a reset, expected %h", value, HfPullReset));
endtask
