// included in nrc_tb_tests.svh

// executed writes, from the register bank port
longint unsigned last_ctrl_write;
longint unsigned last_swap_write;
realtime write_done_time[logic [15:0]];

always @(posedge clk) begin
  logic executed;
  logic [15:0] addr;
  logic [3:0] strobes;
  logic [31:0] data;
  executed = `NRC_TB_REGBANK_PORT(u_dut, access_i) === 1'b1;
  executed &= `NRC_TB_REGBANK_PORT(u_dut, write_i) === 1'b1;
  addr = 16'(`NRC_TB_REGBANK_PORT(u_dut, addr_i));
  strobes = `NRC_TB_REGBANK_PORT(u_dut, strb_i);
  data = `NRC_TB_REGBANK_PORT(u_dut, wdata_i);
  if (rst_n === 1'b1 && executed) begin
    write_done_time[addr] = $realtime;
    if (addr == global_addr("CTRL")) last_ctrl_write = cycle;
    if (addr == beam_addr("PEQ_SWAP") && strobes[0] && data[0]) last_swap_write = cycle;
  end
end

// pready_o is high only at the end of an access phase, and read data and pslverr_o are zero in
// every other bus cycle
bit apb_idle_check;

always @(posedge pclk) begin
  if (apb_idle_check && presetn === 1'b1) begin
    if (apb.pready === 1'b1 && !(apb.psel && apb.penable))
      fail("apb: pready_o high outside an access phase");
    if (apb.pready !== 1'b1 && (apb.pslverr !== 1'b0 || apb.prdata !== '0))
      fail($sformatf("apb: pslverr_o %b prdata_o %h without pready_o", apb.pslverr, apb.prdata));
  end
end

// two channel files run one after the other
task automatic join_channel_parts(string first_part, string second_part, output int first_lines,
                                  output int first_bits);
  string command;
  int fd;
  int bit_value;
  real a;
  real b;
  command = $sformatf(
      "cat %s/%s.wave %s/%s.wave > %s/channel.wave && cat %s/%s.bits %s/%s.bits > %s/channel.bits",
      run_dir,
      first_part,
      run_dir,
      second_part,
      run_dir,
      run_dir,
      first_part,
      run_dir,
      second_part,
      run_dir
  );
  if ($system(command) != 0) $fatal(1, "cannot join the channel parts");
  first_lines = 0;
  first_bits = 0;
  fd = $fopen({run_dir, "/", first_part, ".wave"}, "r");
  while ($fscanf(fd, "%f %f", a, b) == 2) first_lines++;
  $fclose(fd);
  fd = $fopen({run_dir, "/", first_part, ".bits"}, "r");
  while ($fscanf(fd, "%d", bit_value) == 1) first_bits++;
  $fclose(fd);
endtask

task automatic write_case_file(string name, string text);
  int fd = $fopen({run_dir, "/", name, ".json"}, "w");
  if (fd == 0) $fatal(1, "cannot write %s/%s.json", run_dir, name);
  $fdisplay(fd, "%s", text);
  $fclose(fd);
endtask

task automatic check_detect_latency();
  logic [31:0] build;
  int low = nrc_tb_probe_pkg::detect_latency_min[0];
  int high = nrc_tb_probe_pkg::detect_latency_max[0];
  read_reg("BUILD", build);
  $display("detect_latency: %0d bits, L from %0d to %0d strobes, BUILD says %0d",
           nrc_tb_probe_pkg::detect_bits[0], low, high, build[15:8]);
  if (nrc_tb_probe_pkg::detect_bits[0] == 0) fail("no detected bit observed");
  if (nrc_tb_probe_pkg::detect_orphans[0] != 0)
    fail($sformatf("%0d bits with no strobe before them", nrc_tb_probe_pkg::detect_orphans[0]));
  if (low != high || high != int'(build[15:8]))
    fail("detection latency not constant at BUILD.detect_latency");
endtask

// Runs inside a frame that are closed by a transition on both sides and hold no erased bit
// must be at least the minimum run long. Erased bits and frame edges end a span.
function automatic int short_runs(int min_run);
  nrc_stream_checker frames = new(frame_beats);
  int count = 0;
  frames.check(sink.beats);
  foreach (frames.first_beat_of[f]) begin
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    int run = 0;
    bit opened = 0;
    logic last_bit = 1'bx;
    for (int i = frames.first_beat_of[f]; i < stop; i++) begin
      for (int b = 0; b < 16; b++) begin
        logic value = sink.beats[i].data[b];
        if (sink.beats[i].data[112+b]) begin
          opened   = 0;
          last_bit = 1'bx;
          continue;
        end
        if (value === last_bit) run++;
        else begin
          if (opened && run < min_run) count++;
          opened = last_bit !== 1'bx;
          run = 1;
          last_bit = value;
        end
      end
    end
  end
  return count;
endfunction

task automatic check_runs(int min_run);
  int count = short_runs(min_run);
  $display("runs: %0d runs shorter than %0d bits on the stream", count, min_run);
  if (count != 0) fail("run-length violation on the stream");
endtask

// PR(3,4,4,3) with the trellis pruned for minimum run 2, on a channel with minimum run 2
task automatic test_read_run2();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  open_traces();
  power_on();
  frame_beats = 64;
  write_reg("CTRL", 32'h0000_0000);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", 64);
  write_reg("TARGET", 32'h0000_0043);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  core_clocks(4);
  write_reg("CTRL", 32'h0000_0100);
  read_reg("TARGET", value);
  if (value !== 32'h0000_0043) fail($sformatf("TARGET reads %h", value));
  start_channel("read_run2");
  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  check_read_end(frames, meter);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  check_runs(2);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// Noise ahead of the signal drives the frequency register to its period clamp, so the pull-in
// starts from the edge of the range. Lock and the first sync are counted from the signal. The
// first mark is placed at bit 960, so the next one at bit 3,008 is too late and the first
// must be taken.
task automatic test_noise_acquire(bit mode, real offset);
  int noise_bits_asked = plusarg_int("noise_bits", 4000);
  localparam int SignalBits = 6000;
  int osr = mode ? 8 : 4;
  real bits_per_line = 2.0 * (1.0 + offset) / real'(osr);
  int noise_lines;
  int noise_bits;
  int lock_bit = -1;
  int first;
  logic [31:0] status;
  logic [31:0] value;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  max_cycles = 64'(noise_bits_asked + SignalBits) * (osr / 2) + 20000;
  open_traces();
  power_on();
  configure_read(mode, 128);
  write_case_file("noise", $sformatf(
                  "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 2048, \"snr_db\": 10.0, \"defects\": [{\"type\": \"dropout\", \"start\": 0, \"length\": %0d, \"depth\": 0.0, \"onset\": 0}]}",
                  noise_bits_asked > 0 ? noise_bits_asked : 64,
                  osr,
                  noise_bits_asked > 0 ? noise_bits_asked : 64
                  ));
  write_case_file("signal", $sformatf(
                  "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 2048, \"first_sync\": 960, \"snr_db\": 26.0, \"freq_offset\": %.4f}",
                  SignalBits,
                  osr,
                  offset
                  ));
  make_channel_from({run_dir, "/noise.json"}, "noise");
  make_channel_from({run_dir, "/signal.json"}, "signal", 1);
  if (noise_bits_asked > 0) join_channel_parts("noise", "signal", noise_lines, noise_bits);
  else begin
    // the signal alone, for comparison
    if ($system(
            {"cp ", run_dir, "/signal.wave ", run_dir, "/channel.wave && cp ", run_dir,
                 "/signal.bits ", run_dir, "/channel.bits"}
        ) != 0)
      $fatal(1, "cannot copy the signal part");
    noise_lines = 0;
    noise_bits  = 0;
  end
  clear_traces();
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;

  // noise: no lock, frequency register at the end of it
  wait (u_afe.lines + 100 >= noise_lines);
  read_beam("FREQ", value);
  read_beam("STATUS", status);
  $display("noise_acquire: FREQ %h, STATUS %h at the end of the noise", value[19:0], status);
  if (status[3:2] != 2'b00) fail($sformatf("STATUS %h: lock on noise", status));

  // signal: phase lock from polls of STATUS
  wait (u_afe.lines >= noise_lines);
  while (!u_afe.exhausted && lock_bit < 0) begin
    read_beam("STATUS", status);
    if (status[3]) lock_bit = int'(real'(u_afe.lines - noise_lines) * bits_per_line);
  end
  wait_channel_end();
  $display("noise_acquire: phase lock seen at signal bit %0d", lock_bit);
  if (lock_bit < 0 || lock_bit > 3000)
    fail($sformatf("no phase lock within 3,000 bits of the signal (%0d)", lock_bit));

  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  first = first_frame_position(meter);
  $display("noise_acquire: %0dx offset %.3f, first frame at signal bit %0d", osr, offset,
           first < 0 ? -1 : first - noise_bits);
  if (first < noise_bits || first - noise_bits > 3000)
    fail($sformatf("first sync at signal bit %0d, limit 3,000", first - noise_bits));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  check_detect_latency();
  check_runs(3);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// two banks that differ from the pass-through reset bank in every group of taps
function automatic logic [9:0] bank_coefficient(int bank, int k);
  if (bank == 0)
    case (k)
      0: return 10'h0F0;
      1: return 10'h010;
      2: return 10'h3F8;
      9: return 10'h004;
      16: return 10'h3FE;
      32: return 10'h003;
      default: return 10'h000;
    endcase
  case (k)
    0: return 10'h10C;
    1: return 10'h3F4;
    3: return 10'h006;
    8: return 10'h3FC;
    17: return 10'h002;
    31: return 10'h3FF;
    default: return 10'h000;
  endcase
endfunction

task automatic load_shadow(int bank);
  for (int k = 0; k < 33; k++) write_beam("PEQ_SHADOW", 32'(bank_coefficient(bank, k)), k);
endtask

task automatic check_active_bank(int bank, string when);
  logic [31:0] value;
  int wrong = 0;
  for (int k = 0; k < 33; k++) begin
    read_beam("PEQ_ACTIVE", value, k);
    if (value !== 32'(bank_coefficient(bank, k))) wrong++;
  end
  if (wrong != 0) fail($sformatf("%0d coefficients of PEQ_ACTIVE wrong %s", wrong, when));
endtask

// swaps to banks with other coefficients during a read, so the replay sees where each takes
// effect, and a mode write with no swap
task automatic test_bank_swap(bit mode);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] status_before;
  logic [31:0] value;
  int unsigned first_at = mode ? 12000 : 9000;
  int unsigned second_at = mode ? 22000 : 17000;
  start_read_traffic(mode ? "read_8x" : "read_4x", mode, 64);
  write_reg("PEQ_CFG", 32'h0080_0000 | plusarg_int("afe_latency", 4));
  load_shadow(0);
  core_clocks(first_at - int'(cycle));

  // first bank with cutoff 9
  read_beam("STATUS", status_before);
  write_beam("PEQ_SWAP", 32'h0000_0901);
  core_clocks(200);
  read_beam("STATUS", value);
  if (value[13] == status_before[13] || value[14])
    fail($sformatf("STATUS %h after the swap", value));
  if (cutoff_code !== 4'd9) fail($sformatf("cutoff %0d after a swap with code 9", cutoff_code));
  read_beam("CODES", value);
  if (value[19:16] != 4'd9) fail($sformatf("CODES %h after a swap with code 9", value));
  check_active_bank(0, "after the first swap");

  // a mode write alone changes nothing until a swap, and is put back before the next one
  write_reg("CTRL", 32'h0000_0100 | !mode);
  core_clocks(2000);
  read_beam("STATUS", value);
  if (value[12] != mode) fail($sformatf("STATUS %h, mode changed without a swap", value));
  write_reg("CTRL", 32'h0000_0100 | mode);

  // second bank, back to cutoff 8
  load_shadow(1);
  core_clocks(second_at - int'(cycle));
  read_beam("STATUS", status_before);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  core_clocks(200);
  read_beam("STATUS", value);
  if (value[13] == status_before[13] || value[14] || value[12] != mode)
    fail($sformatf("STATUS %h after the second swap", value));
  if (cutoff_code !== 4'd8) fail($sformatf("cutoff %0d after the second swap", cutoff_code));
  check_active_bank(1, "after the second swap");
  for (int k = 0; k < 33; k++) begin
    read_beam("PEQ_SHADOW", value, k);
    if (value !== 32'(bank_coefficient(0, k)))
      fail($sformatf("PEQ_SHADOW[%0d] reads %h, expected the first bank", k, value));
  end

  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0 || frames.slips != 0 || frames.unsynced != 0)
    fail("a swap disturbed the frames");
  meter = measure_ber(frames);
  check_read_end(frames, meter);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid at a swap");
  check_runs(3);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// 4x to 8x with CTRL.mode written while the swap waits for the AFE latency; the swap applies
// the mode present one cycle before it takes effect
task automatic test_mode_pending();
  int latency = plusarg_int("afe_latency", 4);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  int first_lines;
  int first_bits;
  longint unsigned effect;
  open_traces();
  power_on();
  configure_read(0, 64);
  write_reg("PEQ_CFG", 32'h0080_0000 | latency);
  make_channel("mode_4x", "part_4x");
  make_channel("mode_8x", "part_8x", 1);
  join_channel_parts("part_4x", "part_8x", first_lines, first_bits);
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;

  // the swap is requested so that it takes effect near the rate change
  wait (u_afe.lines >= first_lines - latency - 30);
  write_beam("PEQ_SWAP", 32'h0000_0901);
  write_reg("CTRL", 32'h0000_0101);
  effect = last_swap_write + 1 + latency;
  $display(
      "mode_pending: swap executed at cycle %0d, takes effect at the end of cycle %0d, CTRL at %0d",
      last_swap_write, effect, last_ctrl_write);
  if (last_ctrl_write + 1 > effect - 1)
    fail("the CTRL write came too late to be present before the swap took effect");
  core_clocks(latency + 20);
  read_beam("STATUS", value);
  if (value[12] !== 1'b1 || value[14])
    fail($sformatf("STATUS %h, not 8x after the pending swap", value));
  if (cutoff_code !== 4'd9) fail($sformatf("cutoff %0d after the swap", cutoff_code));
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  if (frames.overflows != 0 || frames.truncated > 1)
    fail("overflow or more than one truncated frame");
  begin
    int first_new = -1;
    foreach (meter.frame_position[f])
    if (first_new < 0 && meter.frame_position[f] >= first_bits) first_new = f;
    if (first_new < 0) fail("no frame found after the change to 8x");
    else begin
      $display("mode_pending: first 8x frame %0d bits into the 8x part",
               meter.frame_position[first_new] - first_bits);
      if (meter.frame_position[first_new] - first_bits > 3000)
        fail("first frame of the new mode later than 3,000 bits");
      if (sink.beats[frames.first_beat_of[first_new]].user[2:1] != 2'b00)
        fail("first frame of the new mode has the slip or unsynchronized flag");
      if (check_grid(frames, meter, first_new) != 0) fail("frames of the new mode left the grid");
    end
  end
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// The channel writes its mark with bits 7 to 9 inverted, so every mark differs from
// SYNC_PATTERN in exactly 3 bits. err_tol 3 takes it, err_tol 2 never does, and a mask
// over those bits with err_tol 0 takes it again. A 16-bit pattern of the last half of the
// mark heads a frame that starts 16 bits into the mark, sync_len 0 finds nothing, and
// sync_len 40 acts as 32.
localparam logic [31:0] FlippedBits = 32'h01C0_0000;
localparam int SyncPhases = 6;

task automatic sync_phase(logic [31:0] frame_ctrl, logic [31:0] pattern, logic [31:0] mask,
                          int unsigned cycles, output int unsigned found,
                          output int unsigned beats);
  logic [31:0] count_before;
  logic [31:0] count_after;
  int first_beat;
  write_reg("CTRL", 32'h0000_0000);
  write_reg("SYNC_PATTERN", pattern);
  write_reg("SYNC_MASK", mask);
  write_reg("FRAME_CTRL", frame_ctrl);
  write_reg("CTRL", 32'h0000_0100);
  read_beam("CNT_SYNC_FOUND", count_before);
  first_beat = sink.beats.size();
  core_clocks(cycles);
  read_beam("CNT_SYNC_FOUND", count_after);
  found = count_after - count_before;
  beats = sink.beats.size() - first_beat;
endtask

task automatic test_sync_tolerance();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] frame_ctrl[SyncPhases] = '{
      32'h0443_2001,
      32'h0442_2001,
      32'h0440_2001,
      32'h0440_1001,
      32'h0443_0001,
      32'h0443_2801
  };
  logic [31:0] pattern[SyncPhases] = '{
      SyncPattern,
      SyncPattern,
      SyncPattern,
      SyncPattern & 32'hFFFF,
      SyncPattern,
      SyncPattern
  };
  logic [31:0] mask[SyncPhases] = '{
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      ~FlippedBits,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  int expect_frames[SyncPhases] = '{1, 0, 1, 1, 0, 1};
  int frame_shift[SyncPhases] = '{0, 0, 0, 16, 0, 0};
  int unsigned found[SyncPhases];
  int unsigned beats[SyncPhases];
  int phase_start[SyncPhases+1];
  int marks[$];
  int fd;
  int index;
  int start;
  int stop;
  int cycle_at;
  start_read_traffic("sync_tolerance", 0, 64);
  for (int p = 0; p < SyncPhases; p++) begin
    phase_start[p] = sink.beats.size();
    sync_phase(frame_ctrl[p], pattern[p], mask[p], 13000, found[p], beats[p]);
  end
  phase_start[SyncPhases] = sink.beats.size();
  write_reg("CTRL", 32'h0000_0000);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_CTRL", reset_of("FRAME_CTRL"));
  write_reg("CTRL", 32'h0000_0100);
  wait_channel_end();

  fd = $fopen({run_dir, "/channel.sync"}, "r");
  if (fd == 0) fail("channel.sync not readable");
  else begin
    while ($fscanf(fd, "%d %d %d %d", index, start, stop, cycle_at) == 4) marks.push_back(start);
    $fclose(fd);
  end

  frames = check_stream();
  meter  = measure_ber(frames);
  for (int p = 0; p < SyncPhases; p++) begin
    int aligned = 0;
    int off_mark = 0;
    foreach (frames.first_beat_of[f]) begin
      int first = frames.first_beat_of[f];
      int length = (f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] :
                    sink.beats.size()) - first;
      bit on_mark = 0;
      if (first < phase_start[p] || first >= phase_start[p+1] || meter.frame_position[f] < 0)
        continue;
      aligned++;
      foreach (marks[m]) if (meter.frame_position[f] == marks[m] + frame_shift[p]) on_mark = 1;
      if (!on_mark && length == int'(frame_beats)) off_mark++;
    end
    $display(
        "sync_tolerance: phase %0d, %0d syncs found, %0d beats, %0d frames aligned, %0d full frames off the marks",
        p, found[p], beats[p], aligned, off_mark);
    if (expect_frames[p] && (found[p] < 3 || aligned < 3))
      fail($sformatf("phase %0d: marks not taken", p));
    if (!expect_frames[p] && (found[p] != 0 || beats[p] > 1))
      fail($sformatf("phase %0d: marks taken where none may match", p));
    if (off_mark != 0)
      fail($sformatf("phase %0d: frames that do not start %0d bits into a mark", p, frame_shift[p]
           ));
  end
  if (meter.frames_unaligned > frames.truncated) fail("full frames that match no transmitted bits");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// the NCO of nco_wrap at 8x: one lane per cycle, a strobe every fourth cycle
task automatic test_nco_wrap_8x();
  longint unsigned strobes_before;
  longint unsigned strobes_after;
  int off_grid = 0;
  open_traces();
  power_on();
  configure_read(1, 64);
  write_reg("TIM_CTRL", reset_of("TIM_CTRL") & ~32'h3);
  start_channel("nco_wrap_8x");
  core_clocks(4000);
  strobes_before = nrc_tb_probe_pkg::detect_strobes[0];
  repeat (8000) begin
    @(posedge clk);
    #1;
    if (nrc_tb_probe_pkg::remainder[0][20:0] != 0) off_grid++;
  end
  strobes_after = nrc_tb_probe_pkg::detect_strobes[0];
  $display("nco_wrap_8x: %0d strobes in 8000 cycles, %0d cycles with a fractional remainder",
           strobes_after - strobes_before, off_grid);
  if (strobes_after - strobes_before < 1999 || strobes_after - strobes_before > 2001)
    fail("strobe count differs from one per four cycles at the nominal period");
  if (off_grid != 0) fail("remainder left the whole-sample grid at the nominal period");
  wait_channel_end();
  void'(check_stream());
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a slow fade to 40 % over 2,000 bits at 8x, which the gain loop would cancel if defects
// were judged after the gain
task automatic test_fade_8x();
  test_fade("fade_8x", 1);
endtask

// irq_o must reach the level of EVENT & EVENT_EN within one core clock and three bus clocks
task automatic expect_irq(logic level, logic [15:0] addr, string when);
  realtime limit;
  limit = write_done_time[addr] + ClkPeriod + 3 * pclk_period;
  while (irq !== level && $realtime <= limit) @(posedge pclk or posedge clk);
  if (irq !== level) fail($sformatf("irq_o not %b by 1 clk + 3 pclk after %s", level, when));
endtask

task automatic expect_beam_value(string name, logic [31:0] expected, string when);
  logic [31:0] value;
  read_beam(name, value);
  if (value !== expected)
    fail($sformatf("%s reads %h %s, expected %h", name, value, when, expected));
endtask

// Silence makes the beam start a dropout, the only event source needed here. Action bits
// in bytes without their strobe must count as 0.
task automatic test_event_strobes();
  logic [31:0] value;
  apb_status_e status;
  logic [31:0] status_before;
  logic [15:0] event_addr = beam_addr("EVENT");
  logic [15:0] enable_addr = beam_addr("EVENT_EN");
  logic [15:0] clear_addr = beam_addr("CNT_CLEAR");
  longint unsigned arrival;
  logic defect_was = 1'b1;
  int rises = 0;
  power_on();
  configure_read(0, 64);
  core_clocks(400);
  read_beam("EVENT", value);
  if (!value[4]) fail($sformatf("EVENT %h, no defect_start in silence", value));
  read_beam("CNT_DEFECTS", value);
  if (value == 0) fail("CNT_DEFECTS did not count the silence");
  if (irq !== 1'b0) fail("irq_o high with EVENT_EN clear");

  // a flush in silence loads FE_INIT, and the silence keeps it
  write_beam("FE_INIT", 32'h0000_FB64);
  write_reg("CTRL", 32'h0000_0000);
  write_reg("CTRL", 32'h0000_0100);
  core_clocks(8);
  for (int i = 0; i < 400; i++) begin
    @(posedge clk);
    if (gain_code !== 8'h64 || offset_code !== 8'hFB) begin
      fail($sformatf(
           "codes %h %h after a flush in silence, expected FE_INIT 64 FB", gain_code, offset_code));
      break;
    end
  end

  write_beam("FE_INIT", 32'h0000_0080);
  write_reg("CTRL", 32'h0000_0000);
  write_reg("CTRL", 32'h0000_0100);

  // PEQ_SWAP: a swap bit without its byte strobe is no request, byte 1 alone stores the
  // code, and a swap without byte 1 carries the stored code
  read_beam("STATUS", status_before);
  bus.write(beam_addr("PEQ_SWAP"), 32'h0000_0901, status, 4'b0010);
  if (status != APB_OKAY) fail($sformatf("PEQ_SWAP write of byte 1 ended %s", status.name()));
  core_clocks(100);
  read_beam("STATUS", value);
  if (value[14:13] != status_before[14:13] || cutoff_code !== 4'd8)
    fail($sformatf("STATUS %h, cutoff %0d after a swap bit without its strobe", value, cutoff_code
         ));
  read_beam("PEQ_SWAP", value);
  if (value !== 32'h0000_0900) fail($sformatf("PEQ_SWAP reads %h, expected 0x900", value));

  // swap bit alone: the swap carries the stored code 9
  bus.write(beam_addr("PEQ_SWAP"), 32'h0000_0F01, status, 4'b0001);
  if (status != APB_OKAY) fail($sformatf("PEQ_SWAP write of byte 0 ended %s", status.name()));
  core_clocks(200);
  read_beam("STATUS", value);
  if (value[13] == status_before[13] || value[14])
    fail($sformatf("STATUS %h after the swap", value));
  if (cutoff_code !== 4'd9)
    fail($sformatf("cutoff %0d after a swap with stored code 9", cutoff_code));
  read_beam("CODES", value);
  if (value[19:16] != 4'd9) fail($sformatf("CODES %h after a swap with stored code 9", value));

  // enable, then clears without and with the strobe
  write_beam("EVENT_EN", 32'h10);
  expect_irq(1'b1, enable_addr, "enabling defect_start");
  read_reg("IRQ_STATUS", value);
  if (value !== 32'h1) fail($sformatf("IRQ_STATUS %h with beam 0 raising", value));
  bus.write(event_addr, 32'h0000_0010, status, 4'b1110);
  core_clocks(20);
  expect_beam_value("EVENT", 32'h10, "after a W1C without its byte strobe");
  if (irq !== 1'b1) fail("irq_o fell on a W1C without its byte strobe");
  bus.write(event_addr, 32'hFFFF_FF10, status, 4'b0001);
  expect_irq(1'b0, event_addr, "clearing defect_start");
  expect_beam_value("EVENT", 32'h0, "after its W1C");
  read_reg("IRQ_STATUS", value);
  if (value !== 32'h0) fail($sformatf("IRQ_STATUS %h after the clear", value));

  // counter clear without and with the strobe
  read_beam("CNT_DEFECTS", value);
  bus.write(clear_addr, 32'h0000_0020, status, 4'b1110);
  expect_beam_value("CNT_DEFECTS", value, "after CNT_CLEAR without its byte strobe");
  bus.write(clear_addr, 32'h0000_0020, status, 4'b0001);
  expect_beam_value("CNT_DEFECTS", 32'h0, "after CNT_CLEAR");

  // Signal: the detector restarts within 32 cycles of the first pair and no hold follows, as
  // in late_signal. Then silence again for a second event, which irq_o follows through its
  // enable.
  start_channel("read_4x");
  arrival = cycle;
  for (int i = 0; i < 3000; i++) begin
    @(posedge clk);
    if (defect === 1'b1 && defect_was === 1'b0 && cycle > arrival + 34) begin
      rises++;
      $display("event_strobes: defect_o rose %0d cycles after the signal, codes %0d %0d",
               cycle - arrival, gain_code, $signed(offset_code));
    end
    defect_was = defect;
  end
  if (rises != 0) fail($sformatf("defect_o rose %0d times after the restart", rises));
  read_beam("EVENT", value);
  $display("event_strobes: EVENT %h at the end of the signal", value);
  afe_run = 1'b0;
  core_clocks(400);
  read_beam("EVENT", value);
  if (!value[4]) fail($sformatf("EVENT %h, no defect_start on the second silence", value));
  if (irq !== 1'b1) fail("irq_o low with defect_start set and enabled");
  expect_beam_value("CNT_DEFECTS", 32'h1, "after the second silence");
  write_beam("EVENT_EN", 32'h00);
  expect_irq(1'b0, enable_addr, "disabling every event");
  write_beam("EVENT_EN", 32'h10);
  expect_irq(1'b1, enable_addr, "enabling defect_start");
endtask

// late_signal from initial codes 2.8 dB below nominal gain and 2.5 LSB of offset, loaded by
// the flush that enables the beam. The gain code travels about 45 codes after the restart, so
// the drift test can arm at gain lock while the code still climbs. Its hold is bounded by the
// budget and may come once, as after a level step.
task automatic test_late_signal_init();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  longint unsigned arrival;
  logic defect_was = 1'b0;
  int rises = 0;
  int first;
  open_traces();
  power_on();
  write_beam("FE_INIT", 32'h0000_FB64);
  configure_read(0, 64);

  // silence from the initial codes
  for (int i = 0; i < 4000; i++) begin
    @(posedge clk);
    if (i >= 8 && (gain_code !== 8'h64 || offset_code !== 8'hFB)) begin
      fail($sformatf("codes %h %h in the silence, expected FE_INIT 64 FB", gain_code, offset_code));
      break;
    end
    if (i >= 100 && defect !== 1'b1) begin
      fail($sformatf("defect_o low %0d cycles into the silence", i));
      break;
    end
  end

  // signal: one restart, then at most one hold
  start_channel("read_4x");
  arrival = cycle;
  while (!u_afe.exhausted) begin
    @(posedge clk);
    if (defect === 1'b1 && defect_was === 1'b0 && cycle > arrival + 34) begin
      rises++;
      $display("late_signal_init: defect_o rose %0d cycles after the signal, codes %0d %0d",
               cycle - arrival, gain_code, $signed(offset_code));
    end
    defect_was = defect;
  end
  wait_channel_end();
  read_beam("EVENT", value);
  $display("late_signal_init: EVENT %h, gain code %0d at the end", value, gain_code);
  if (rises > 1) fail($sformatf("defect_o rose %0d times after the restart", rises));

  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0 || frames.slips != 0)
    fail("truncation, overflow or slip with a free stream");
  meter = measure_ber(frames);
  first = first_frame_position(meter);
  $display("late_signal_init: first frame at signal bit %0d", first);
  if (meter.frames_aligned == 0) fail("no frame matched the transmitted bits");
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// Two silent dropouts that each swallow two marks and a late slip of 3 bits give the six
// beam counters different values, so a read or clear that takes the wrong counter shows.
// Everything is read while the signal lasts, because the silence after it starts a defect.
localparam int CounterCount = 6;

task automatic read_counters(output logic [31:0] values[CounterCount]);
  string names[CounterCount] = '{
      "CNT_SYNC_FOUND",
      "CNT_SYNC_MISSED",
      "CNT_SLIPS",
      "CNT_DROPPED_BITS",
      "CNT_LOST_BEATS",
      "CNT_DEFECTS"
  };
  foreach (names[i]) read_beam(names[i], values[i]);
endtask

task automatic test_counters();
  localparam int JumpBit = 3100;
  logic [31:0] values[CounterCount];
  logic [31:0] cleared[CounterCount];
  logic [31:0] expected[CounterCount] = '{0, 4, 1, 3, 0, 2};
  int marks = 0;
  int fd;
  int index;
  int start;
  int stop;
  int cycle_at;
  start_read_traffic("counters", 0, 64);
  fd = $fopen({run_dir, "/channel.sync"}, "r");
  if (fd != 0) begin
    while ($fscanf(
        fd, "%d %d %d %d", index, start, stop, cycle_at
    ) == 4)
    if (start < 13300) marks++;
    $fclose(fd);
  end
  wait (u_afe.lines >= 2 * JumpBit);
  u_afe.jump(-2 * 3);
  wait (u_afe.lines >= 2 * 13800);

  // the six values, then each clear alone
  read_counters(values);
  $display(
      "counters: found %0d missed %0d slips %0d dropped %0d lost %0d defects %0d, %0d marks before bit 13,300",
      values[0], values[1], values[2], values[3], values[4], values[5], marks);
  for (int i = 1; i < CounterCount; i++)
    if (values[i] !== expected[i])
      fail($sformatf("counter %0d reads %0d, expected %0d", i, values[i], expected[i]));
  if (values[0] != marks - 4)
    fail($sformatf("CNT_SYNC_FOUND %0d, expected %0d marks less 4 missed", values[0], marks));
  for (int i = 0; i < CounterCount; i++) begin
    write_beam("CNT_CLEAR", 32'(1) << i);
    read_counters(cleared);
    for (int k = 0; k < CounterCount; k++) begin
      logic [31:0] want = k <= i ? 32'h0 : values[k];
      // a mark can be found between the clear and the reads
      if (k == 0 ? cleared[k] > 3 : cleared[k] !== want)
        fail($sformatf("counter %0d reads %0d after CNT_CLEAR bit %0d", k, cleared[k], i));
    end
  end
  wait_channel_end();
  void'(check_stream());
endtask

task automatic run_audit_test(string name);
  apb_idle_check = 1'b1;
  case (name)
    "noise_acq_4x_plus2": test_noise_acquire(0, 0.02);
    "noise_acq_4x_minus2": test_noise_acquire(0, -0.02);
    "noise_acq_8x_plus2": test_noise_acquire(1, 0.02);
    "noise_acq_8x_minus2": test_noise_acquire(1, -0.02);
    "bank_swap_4x": test_bank_swap(0);
    "bank_swap_8x": test_bank_swap(1);
    "mode_pending": test_mode_pending();
    "sync_tolerance": test_sync_tolerance();
    "nco_wrap_8x": test_nco_wrap_8x();
    "fade_8x": test_fade_8x();
    "event_strobes": test_event_strobes();
    "late_signal_init": test_late_signal_init();
    "counters": test_counters();
    "read_run2": test_read_run2();
    "read_bp_4x", "read_bp_8x", "long_run_8x", "long_run_8x_minus2": begin
      bit mode = name != "read_bp_4x";
      test_read(mode, name == "read_bp_4x" ? "read_4x" : name == "read_bp_8x" ? "read_8x" : name);
      check_runs(3);
    end
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
