// included in tb_nrc_rdc1

reg_desc_t registers[$];
int unsigned seed;
int unsigned frame_beats;
bit core_reset_seen;
bit bus_reset_seen;

// checks report and count, so that one run lists every mismatch
function automatic void fail(string text);
  failures++;
  $display("[%0t] ERROR: %s", $time, text);
endfunction

task automatic finish_test();
  if (failures != 0) begin
    $error("%0d check failures", failures);
    $fatal(1, "TEST FAILED");
  end
  sink.close_trace();
  if (adc_trace != 0) $fclose(adc_trace);
  if (regs_trace != 0) $fclose(regs_trace);
  $display("TEST PASSED");
  $finish;
endtask

task automatic core_clocks(int unsigned count);
  repeat (count) @(posedge clk);
endtask

task automatic bus_clocks(int unsigned count);
  repeat (count) @(posedge pclk);
endtask

// register addresses
function automatic logic [15:0] global_addr(string name, int index = 0);
  return 16'(reg_addr(name, index));
endfunction

function automatic logic [15:0] beam_addr(string name, int index = 0);
  return 16'(reg_addr(name, index, 0));
endfunction

function automatic logic [15:0] entry_addr(reg_desc_t entry);
  return entry.beam ? beam_addr(entry.name, entry.index) : global_addr(entry.name, entry.index);
endfunction

task automatic write_reg(string name, logic [31:0] data, int index = 0);
  bus.write_ok(global_addr(name, index), data);
endtask

task automatic write_beam(string name, logic [31:0] data, int index = 0);
  bus.write_ok(beam_addr(name, index), data);
endtask

task automatic read_reg(string name, output logic [31:0] data, input int index = 0);
  bus.read_ok(global_addr(name, index), data);
endtask

task automatic read_beam(string name, output logic [31:0] data, input int index = 0);
  bus.read_ok(beam_addr(name, index), data);
endtask

// resets
task automatic assert_core_reset();
  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b0;
  core_reset_seen = 1'b1;
endtask

task automatic release_core_reset();
  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b1;
endtask

task automatic assert_bus_reset();
  #($urandom_range(pclk_period - 1));
  presetn = 1'b0;
  bus_reset_seen = 1'b1;
endtask

task automatic release_bus_reset();
  #($urandom_range(pclk_period - 1));
  presetn = 1'b1;
endtask

// both resets from power-up, then past the reset epoch
// start from released resets so that the first assertion is an edge, as in hardware
task automatic power_on();
  rst_n   = 1'b1;
  presetn = 1'b1;
  #(ClkPeriod / 3);
  rst_n   = 1'b0;
  presetn = 1'b0;
  core_clocks(8);
  bus_clocks(3);
  fork
    release_core_reset();
    release_bus_reset();
  join
  core_clocks(8);
  bus_clocks(6);
endtask

// apb access time limit, checked on every access made outside resets
realtime penable_rise;
realtime access_start;
realtime bus_release;
bit access_open;
bit access_disturbed;

// an access right after a bus reset waits for the core to confirm it is idle
always @(posedge presetn) bus_release = $realtime;

always @(posedge pclk) begin
  if (apb.psel && apb.penable && !access_open) begin
    access_open = 1'b1;
    access_disturbed = 1'b0;
    access_start = $realtime;
    if ($realtime - bus_release < 10 * pclk_period) access_disturbed = 1'b1;
  end
  if (!rst_n || !presetn) access_disturbed = 1'b1;
  if (access_open && apb.pready === 1'b1) begin
    access_open = 1'b0;
    if (!access_disturbed && $realtime - access_start > 5 * pclk_period + 8 * ClkPeriod)
      fail($sformatf(
           "apb: access at %h took %0t, over 5 pclk + 8 clk", apb.paddr, $realtime - access_start));
  end
  if (!apb.psel) access_open = 1'b0;
end

always @(negedge rst_n) access_disturbed = 1'b1;
always @(posedge apb.penable) penable_rise = $realtime;

// outputs while a reset is asserted
// an edge is checked once the reset was low at the previous falling edge, and after power-up
// once one rising edge has passed in reset, because a synchronized reset that starts low from
// random state clears its flops only at that edge
logic rst_low_at_fall;
logic core_reset_edge_seen = 1'b0;
always @(negedge clk) rst_low_at_fall = !rst_n;

always @(posedge clk) begin
  if (!rst_n) core_reset_edge_seen <= 1'b1;
  if (!rst_n && rst_low_at_fall && core_reset_edge_seen === 1'b1) begin
    if (gain_code !== 8'd128 || offset_code !== 8'd0 || cutoff_code !== 4'd8 || defect !== 1'b0)
      fail($sformatf(
           "dac codes %0d %0d %0d defect %b in core reset",
           gain_code,
           offset_code,
           cutoff_code,
           defect
           ));
  end
end

logic rst_n_last;
always @(posedge clk) begin
  if (rst_n && !rst_n_last && axis.tvalid !== 1'b0)
    fail("tvalid high in the first cycle after core reset");
  rst_n_last <= rst_n;
end

logic presetn_low_at_fall;
logic bus_reset_edge_seen = 1'b0;
always @(negedge pclk) presetn_low_at_fall = !presetn;

always @(posedge pclk) begin
  if (!presetn) bus_reset_edge_seen <= 1'b1;
  if (!presetn && presetn_low_at_fall && bus_reset_edge_seen === 1'b1 &&
      (apb.pready !== 1'b0 || apb.pslverr !== 1'b0 || apb.prdata !== '0 || irq !== 1'b0))
    fail($sformatf(
         "in bus reset: pready %b pslverr %b prdata %h irq %b",
         apb.pready,
         apb.pslverr,
         apb.prdata,
         irq
         ));
end

// traces and channel files
task automatic open_traces();
  adc_trace   = $fopen({run_dir, "/adc.trace"}, "w");
  regs_trace  = $fopen({run_dir, "/regs.trace"}, "w");
  ready_trace = $fopen({run_dir, "/ready.trace"}, "w");
  if (adc_trace == 0 || regs_trace == 0 || ready_trace == 0)
    $fatal(1, "cannot write traces in %s", run_dir);
  sink.open_trace({run_dir, "/beats.trace"});
endtask

// new traces while the core is in reset, so that the replay starts from its reset state
task automatic restart_traces();
  if (rst_n !== 1'b0) $fatal(1, "traces restarted outside a core reset");
  $fclose(adc_trace);
  $fclose(regs_trace);
  $fclose(ready_trace);
  sink.close_trace();
  open_traces();
endtask

task automatic make_channel_from(string json_path, string prefix, int seed_offset = 0);
  string command;
  command = $sformatf(
      "python3 %s/dv/model/channel.py %s --out %s/%s --seed %0d",
      root_dir,
      json_path,
      run_dir,
      prefix,
      seed + seed_offset
  );
  $display("channel: %s", command);
  if ($system(command) != 0) $fatal(1, "channel model failed for %s", json_path);
endtask

task automatic make_channel(string case_name, string prefix, int seed_offset = 0);
  make_channel_from($sformatf("%s/dv/tests/cases/top_%s.json", root_dir, case_name), prefix,
                    seed_offset);
endtask

// channel parameters written by the test itself
task automatic write_channel_json(string text);
  int fd = $fopen({run_dir, "/case.json"}, "w");
  if (fd == 0) $fatal(1, "cannot write %s/case.json", run_dir);
  $fdisplay(fd, "%s", text);
  $fclose(fd);
endtask

task automatic start_channel_json();
  make_channel_from({run_dir, "/case.json"}, "channel");
  clear_traces();
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;
endtask

// replay of the traces in the bit-true model
task automatic bittrue_compare();
  string command;
  int status;
  sink.close_trace();
  $fflush(adc_trace);
  $fflush(regs_trace);
  $fflush(ready_trace);
  command = $sformatf(
      "python3 %s/dv/model/compare.py --regs %s/regs.trace --adc %s/adc.trace --beats %s/beats.trace --ready %s/ready.trace",
      root_dir,
      run_dir,
      run_dir,
      run_dir,
      run_dir
  );
  $display("compare: %s", command);
  status = $system(command);
  if (status != 0)
    fail($sformatf("bit-true compare reported a mismatch or could not run (%0d)", status));
endtask

// channel setup for a read
localparam logic [31:0] SyncPattern = 32'hF000_FFF0;

task automatic configure_read(bit mode, int unsigned beats);
  frame_beats = beats;
  write_reg("CTRL", 32'h0000_0000 | mode);
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", beats);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  core_clocks(4);
  write_reg("CTRL", 32'h0000_0100 | mode);
  record_mode = mode;
endtask

task automatic start_channel(string case_name);
  make_channel(case_name, "channel");
  clear_traces();
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;
endtask

task automatic wait_channel_end(int unsigned drain = 600);
  wait (u_afe.exhausted);
  core_clocks(drain);
endtask

function automatic nrc_stream_checker check_stream(int first = 0);
  nrc_stream_checker frames = new(frame_beats);
  frames.check(sink.beats, first);
  if (frames.failures != 0) fail($sformatf("stream: %0d frame format failures", frames.failures));
  $display(
      "stream: %0d beats, %0d packets, %0d full, %0d truncated, %0d overflow, %0d slip, %0d unsynchronized",
      sink.beats.size() - first, frames.packets, frames.full_frames, frames.truncated,
      frames.overflows, frames.slips, frames.unsynced);
  return frames;
endfunction

// a seam is a jump of the test waveform by `skip` transmitted bits at bit `seam`
function automatic nrc_ber_meter measure_ber(nrc_stream_checker frames, longint seam = -1,
                                             int skip = 0);
  nrc_ber_meter meter = new();
  if (!meter.load({run_dir, "/channel.bits"})) begin
    fail("transmitted bits not readable");
    return meter;
  end
  if (seam >= 0) meter.add_seam(seam, skip, 8);
  meter.measure(sink.beats, frames.first_beat_of);
  $display(
      "ber: %0d errors in %0d bits (%e), %0d erased, %0d excluded at seams, %0d frames aligned, %0d not",
      meter.errors, meter.compared, meter.ber(), meter.erased, meter.excluded,
      meter.frames_aligned, meter.frames_unaligned);
  return meter;
endfunction

// frames must sit on a grid of N bits, shifted only at slip frames
function automatic int check_grid(nrc_stream_checker frames, nrc_ber_meter meter,
                                  int first_frame = 0);
  int last = -1;
  int breaks = 0;
  int bits = frame_beats * 16;
  for (int f = first_frame; f < meter.frame_position.size(); f++) begin
    bit slip = sink.beats[frames.first_beat_of[f]].user[1];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();

    // the packet still open when the channel ended is not on the grid check
    if (meter.frame_position[f] < 0 || stop - frames.first_beat_of[f] < frame_beats) continue;
    if (last >= 0 && !slip) begin
      longint distance = meter.frame_position[f] - meter.frame_position[last];
      if (distance != longint'(f - last) * bits) begin
        breaks++;
        $display("grid: frame %0d at bit %0d, %0d frames after bit %0d", f,
                 meter.frame_position[f], f - last, meter.frame_position[last]);
      end
    end
    last = f;
  end
  return breaks;
endfunction

function automatic int first_frame_position(nrc_ber_meter meter);
  foreach (meter.frame_position[f])
  if (meter.frame_position[f] >= 0) return int'(meter.frame_position[f]);
  return -1;
endfunction

// register tests
task automatic test_reg_reset();
  logic [31:0] value;
  afe_run = 1'b1;
  power_on();
  register_table(registers);
  foreach (registers[i]) begin
    reg_desc_t entry = registers[i];
    logic [15:0] addr = entry_addr(entry);
    read_reg_at(addr, value);
    if (entry.status) begin
      if ((value & ~entry.writable) != 0)
        fail($sformatf(
             "%s[%0d] at %h reads %h, undefined bits set", entry.name, entry.index, addr, value));
    end else if (value !== entry.reset) begin
      fail($sformatf(
           "%s[%0d] at %h resets to %h, expected %h",
           entry.name,
           entry.index,
           addr,
           value,
           entry.reset
           ));
    end
  end

  // live status after reset: 4x, bank 0, no swap pending, reset codes unless loops moved them
  read_beam("STATUS", value);
  if (value[14:12] != 3'b000)
    fail($sformatf("STATUS %h after reset, mode/bank/pending not 0", value));
  read_beam("CODES", value);
  if (value[19:16] != 4'd8) fail($sformatf("CODES %h after reset, cutoff not 8", value));
  $display("reg_reset: %0d registers read", registers.size());
endtask

task automatic read_reg_at(logic [15:0] addr, output logic [31:0] data);
  bus.read_ok(addr, data);
endtask

function automatic logic [31:0] reset_of(string name, int index = 0);
  reg_desc_t entries[$];
  register_table(entries);
  foreach (entries[i])
  if (entries[i].name == name && entries[i].index == index) return entries[i].reset;
  $fatal(1, "no reset value for %s", name);
endfunction

// the calibration, monitor and preset registers are mapped but not in the register table
function automatic bit is_mapped(logic [15:0] addr);
  logic [15:0] word = {addr[15:2], 2'b00};
  logic [ 7:0] preset_offset = word[7:0];
  foreach (registers[i]) if (entry_addr(registers[i]) == word) return 1;
  if (word >= global_addr("CAL_CTRL") && word <= global_addr("CAL_SWEEP")) return 1;
  if (word >= global_addr("CAL_RESULT", 0) && word <= global_addr("CAL_RESULT", 7)) return 1;
  if (word >= global_addr("QM_CTRL") && word <= global_addr("QM_BITS")) return 1;
  if (word >= 16'h0800 && word <= 16'h0FFF) return preset_offset <= 8'h80 || preset_offset == 8'h90;
  return 0;
endfunction

task automatic expect_slverr_read(logic [15:0] addr);
  logic [31:0] data;
  apb_status_e status;
  bus.read(addr, data, status);
  if (status != APB_SLVERR || data !== '0)
    fail($sformatf("read of unmapped %h ended %s with %h", addr, status.name(), data));
endtask

task automatic expect_slverr_write(logic [15:0] addr, logic [31:0] data);
  apb_status_e status;
  bus.write(addr, data, status, 4'($urandom));
  if (status != APB_SLVERR)
    fail($sformatf("write of %h to %h ended %s, expected PSLVERR", data, addr, status.name()));
endtask

task automatic test_reg_access();
  logic [31:0] value;
  logic [31:0] expect_value;
  apb_status_e status;
  bit shadow_refused;
  bit second_swap;
  bit bank_before;
  afe_run = 1'b1;
  power_on();
  register_table(registers);

  // rw: random data with random strobes, then restore, with the beam disabled
  // because settings may only change while it is held in flush
  write_reg("CTRL", 32'h0000_0000);
  foreach (registers[i]) begin
    reg_desc_t entry = registers[i];
    logic [15:0] addr = entry_addr(entry);
    logic [31:0] data = $urandom;
    logic [3:0] strb = 4'($urandom);
    logic [31:0] byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (entry.access != ACC_RW || entry.name == "CTRL") continue;
    bus.write(addr, data, status, strb);
    if (status != APB_OKAY) fail($sformatf("write to %s ended %s", entry.name, status.name()));
    expect_value = ((entry.reset & ~byte_mask) | (data & byte_mask)) & entry.writable;
    expect_value |= entry.reset & ~entry.writable & ~32'h1;
    if (entry.name == "PEQ_SWAP") expect_value = expect_value & 32'h0F00;
    read_reg_at(addr, value);
    if (value !== expect_value)
      fail($sformatf(
           "%s[%0d] reads %h after writing %h with strobes %b, expected %h",
           entry.name,
           entry.index,
           value,
           data,
           strb,
           expect_value
           ));
    bus.write_ok(addr, entry.reset);
  end

  // ro: pslverr and no change
  foreach (registers[i]) begin
    reg_desc_t entry = registers[i];
    logic [15:0] addr = entry_addr(entry);
    if (entry.access != ACC_RO || entry.status) continue;
    expect_slverr_write(addr, $urandom);

    // counters and the interrupt summary move with the signal, so only constants are compared
    if (entry.name != "ID" && entry.name != "BUILD" && entry.name != "PEQ_ACTIVE") continue;
    read_reg_at(addr, value);
    if (value !== entry.reset)
      fail($sformatf("%s changed to %h by a refused write", entry.name, value));
  end

  write_reg("CTRL", 32'h0000_0101);
  read_reg("CTRL", value);
  if (value !== 32'h0000_0101) fail($sformatf("CTRL reads %h after writing 0x101", value));
  write_reg("CTRL", reset_of("CTRL"));

  // action registers read 0, events clear on a write of 1 once no source is enabled
  write_reg("FE_DEFECT", reset_of("FE_DEFECT") & ~32'hF);
  write_reg("CTRL", 32'h0000_0000);
  write_reg("FRAME_CTRL", reset_of("FRAME_CTRL") & ~32'h1);
  write_reg("CTRL", reset_of("CTRL"));
  core_clocks(20);
  write_beam("EVENT", 32'h3F);
  read_beam("CNT_CLEAR", value);
  if (value !== 0) fail($sformatf("CNT_CLEAR reads %h", value));
  write_beam("CNT_CLEAR", 32'h3F);
  read_beam("EVENT", value);
  if (value !== 0) fail($sformatf("EVENT reads %h with no event", value));
  write_beam("EVENT", 32'h3F);
  write_reg("FE_DEFECT", reset_of("FE_DEFECT"));
  write_reg("CTRL", 32'h0000_0000);
  write_reg("FRAME_CTRL", reset_of("FRAME_CTRL"));
  write_reg("CTRL", reset_of("CTRL"));

  // unmapped addresses, unbuilt units and beam windows of other beams
  for (int i = 0; i < 24; i++) begin
    logic [15:0] addr;
    case (i % 6)
      0: addr = global_addr("CAL_CTRL") + 16'($urandom_range(15) * 4);
      1: addr = global_addr("QM_CTRL") + 16'($urandom_range(15) * 4);
      2: addr = global_addr("PRESET_CUTOFF") - 16'h0090 + 16'($urandom_range(511) * 4);
      3: addr = 16'h2000 + 16'($urandom_range(16'h0fff) & 16'h0ffc);
      default: addr = 16'($urandom) & 16'hfffc;
    endcase
    if (is_mapped(addr)) continue;
    expect_slverr_read(addr);
    expect_slverr_write(addr, $urandom);
  end
  expect_slverr_read(16'h0010);
  expect_slverr_write(16'h1038, $urandom);

  // canceller offsets exist in nrc_rdc4 only
  expect_slverr_read(16'h1400);
  expect_slverr_write(16'h1404, $urandom);
  expect_slverr_read(16'h1408);
  expect_slverr_read(16'h1500 + 16'($urandom_range(15) * 4));
  expect_slverr_write(16'h1500 + 16'($urandom_range(15) * 4), $urandom);

  // nothing was changed by the refused writes
  foreach (registers[i]) begin
    reg_desc_t entry = registers[i];
    if (entry.access != ACC_RW) continue;
    read_reg_at(entry_addr(entry), value);
    if (value !== entry.reset)
      fail($sformatf(
           "%s[%0d] reads %h after refused writes, expected %h",
           entry.name,
           entry.index,
           value,
           entry.reset
           ));
  end

  // swap with a new cutoff; a second request is accepted only once the first has ended. the
  // random PEQ_SWAP write above may already have swapped, so the bank is taken from STATUS
  read_beam("STATUS", value);
  bank_before = value[13];
  write_reg("PEQ_CFG", 32'h0080_003F);
  for (int k = 0; k < 33; k++) write_beam("PEQ_SHADOW", 10'(k * 7 + 1), k);
  write_beam("PEQ_SWAP", 32'h0000_0C01);
  bus.write(beam_addr("PEQ_SHADOW", 3), 32'h155, status);
  shadow_refused = status == APB_SLVERR;
  bus.write(beam_addr("PEQ_SWAP"), 32'h0000_0D01, status);
  second_swap = status == APB_OKAY;
  $display("reg_access: shadow write after the swap %s, second swap %s",
           shadow_refused ? "refused" : "accepted", second_swap ? "accepted" : "refused");
  core_clocks(80);
  read_beam("STATUS", value);
  if (value[14]) fail("swap still pending 80 cycles after the last request");
  if (value[13] != (bank_before ^ !second_swap))
    fail($sformatf("STATUS %h, active bank wrong after swaps from %0d", value, bank_before));
  if (cutoff_code != (second_swap ? 4'd13 : 4'd12))
    fail($sformatf("cutoff code %0d after the swaps", cutoff_code));
  // the accepted shadow write went into the bank that was shadow after the first swap
  for (int k = 0; k < 33; k++) begin
    logic [31:0] written = 32'(10'(k * 7 + 1));
    logic [31:0] initial_value = k == 0 ? 32'h100 : 32'h0;
    if (k == 3 && !shadow_refused) initial_value = 32'h155;
    read_beam("PEQ_ACTIVE", value, k);
    expect_value = second_swap ? initial_value : written;
    if (value !== expect_value)
      fail($sformatf("PEQ_ACTIVE[%0d] reads %h, expected %h", k, value, expect_value));
    read_beam("PEQ_SHADOW", value, k);
    expect_value = second_swap ? written : initial_value;
    if (value !== expect_value)
      fail($sformatf("PEQ_SHADOW[%0d] reads %h, expected %h", k, value, expect_value));
  end
endtask

// pending-swap refusal needs a fast bus, so it is checked in its own test
task automatic test_reg_swap_pending();
  logic [31:0] value;
  apb_status_e status;
  int unsigned refused = 0;
  power_on();
  write_reg("PEQ_CFG", 32'h0080_003F);
  for (int trial = 0; trial < 4; trial++) begin
    logic [ 3:0] code = 4'(trial % 2 == 0 ? 4'd3 : 4'd8);
    logic [31:0] previous;
    read_beam("PEQ_SHADOW", previous, 5);
    write_beam("PEQ_SWAP", {20'h0, code, 8'h01});
    bus.write(beam_addr("PEQ_SHADOW", 5), 32'h0AA, status);
    read_beam("STATUS", value);
    if (status == APB_SLVERR) begin
      refused++;
      core_clocks(80);
      read_beam("PEQ_SHADOW", value, 5);
      if (value !== previous) fail($sformatf("refused shadow write changed the bank to %h", value));
    end
    bus.write(beam_addr("PEQ_SWAP"), 32'h0000_0501, status);
    if (status == APB_SLVERR) refused++;
    core_clocks(80);
    if (cutoff_code == 4'd5 && status == APB_SLVERR)
      fail("refused swap request changed the cutoff");
  end
  $display("swap_pending: %0d writes refused", refused);
  if (refused == 0)
    fail("no write reached the core while a swap was pending, pclk too slow for the check");
endtask

// traffic helpers
bit traffic_stop;
bit traffic_done;
int unsigned traffic_errors;
int unsigned traffic_ok;

// runs until traffic_stop, a bus reset abandons the access in flight
task automatic apb_traffic(logic [15:0] addr);
  apb_status_e status;
  logic [31:0] data;
  traffic_done = 1'b0;
  while (!traffic_stop) begin
    if (!presetn) begin
      wait (presetn || traffic_stop);
      continue;
    end
    if ($urandom_range(1)) begin
      logic [31:0] value = $urandom & 32'h3F;
      bus.write(addr, value, status);
    end else bus.read(addr, data, status);
    if (status == APB_OKAY) traffic_ok++;
    else if (status == APB_SLVERR) traffic_errors++;
  end
  traffic_done = 1'b1;
endtask

task automatic start_read_traffic(string case_name, bit mode, int unsigned beats);
  open_traces();
  power_on();
  if (plusarg_int("designed_bank", 0) != 0) configure_read_with_bank(mode, beats, case_name);
  else configure_read(mode, beats);
  start_channel(case_name);
endtask

task automatic check_read_end(nrc_stream_checker frames, nrc_ber_meter meter);
  int first = first_frame_position(meter);
  $display("read: first frame at bit %0d", first);
  if (meter.frames_aligned == 0) fail("no frame matched the transmitted bits");
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
endtask

// normal reads
task automatic test_read(bit mode, string case_name = "", int unsigned beats = 64);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  if (case_name == "") case_name = mode ? "read_8x" : "read_4x";
  start_read_traffic(case_name, mode, beats);
  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  check_read_end(frames, meter);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// core reset alone in mid-traffic
task automatic test_reset_core_mid(bit mode);
  logic [31:0] value;
  apb_status_e status;
  int first_after;
  nrc_stream_checker frames;
  start_read_traffic(mode ? "reset_8x" : "read_4x", mode, 64);
  core_clocks(plusarg_int("reset_at", mode ? 20000 : 12000));
  write_beam("EVENT_EN", 32'h3F);
  traffic_stop = 0;
  fork
    apb_traffic(beam_addr("EVENT_EN"));
  join_none
  core_clocks($urandom_range(40));
  assert_core_reset();
  core_clocks(20);
  first_after = sink.beats.size();
  if (first_after == 0) fail("no beat before the core reset");
  restart_traces();

  // access during the reset, then one in the first bus cycle after it
  traffic_stop = 1;
  wait (traffic_done);
  bus.read(global_addr("POSTEQ_INIT"), value, status);
  if (status != APB_SLVERR || value !== '0)
    fail($sformatf("read in core reset ended %s with %h", status.name(), value));
  @(posedge pclk);
  fork
    release_core_reset();
    bus.write(global_addr("POSTEQ_INIT"), 32'h55, status);
  join
  read_reg("POSTEQ_INIT", value);
  $display("reset_core_mid: write at core reset release ended %s, POSTEQ_INIT[0] %h",
           status.name(), value);
  if (status == APB_OKAY && value !== 32'h55) fail("OKAY write at reset release not executed");
  if (status == APB_SLVERR && value !== 32'h0)
    fail("refused write at reset release changed POSTEQ_INIT[0]");
  if (status != APB_OKAY && status != APB_SLVERR) fail("write at reset release did not complete");

  // the core is back to reset values and the stream restarts with a frame
  register_table(registers);
  foreach (registers[i]) begin
    if (registers[i].access != ACC_RW ||
        (registers[i].name == "POSTEQ_INIT" && registers[i].index == 0))
      continue;
    read_reg_at(entry_addr(registers[i]), value);
    if (value !== registers[i].reset)
      fail($sformatf(
           "%s[%0d] reads %h after core reset", registers[i].name, registers[i].index, value));
  end
  configure_read(mode, 64);
  core_clocks(plusarg_int("after_reset", mode ? 26000 : 15000));
  frames = check_stream(first_after);
  if (frames.full_frames == 0) fail("no frame after the core reset");
  if (mode) begin
    read_beam("STATUS", value);
    if (!value[12]) fail($sformatf("STATUS %h, not back in 8x after the reconfiguration", value));
  end
  $display("reset_core_mid: %0d accesses OKAY, %0d PSLVERR during traffic", traffic_ok,
           traffic_errors);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// bus reset alone in mid-traffic
task automatic test_reset_bus_mid(bit mode);
  logic [31:0] value;
  apb_status_e status;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  start_read_traffic(mode ? "reset_8x" : "read_4x", mode, 64);
  write_beam("EVENT_EN", 32'h15);
  core_clocks(plusarg_int("reset_at", mode ? 20000 : 12000));
  traffic_stop = 0;
  fork
    apb_traffic(beam_addr("FE_INIT"));
  join_none
  bus_clocks($urandom_range(6));
  if (sink.beats.size() == 0) fail("no beat before the bus reset");
  assert_bus_reset();
  bus_clocks(2 + $urandom_range(4));
  traffic_stop = 1;
  wait (traffic_done);

  // access in the first bus cycle after release waits for the core and completes
  @(posedge pclk);
  fork
    release_bus_reset();
    bus.read(beam_addr("EVENT_EN"), value, status);
  join
  if (status != APB_OKAY || value !== 32'h15)
    fail($sformatf("read at bus reset release ended %s with %h", status.name(), value));
  read_beam("EVENT_EN", value);
  if (value !== 32'h15) fail($sformatf("EVENT_EN %h after a bus reset alone", value));
  read_beam("FE_INIT", value);
  if (value !== 32'h80 && (value & ~32'h3F) !== 0)
    fail($sformatf("FE_INIT %h, neither the old value nor a written one", value));
  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0 || frames.slips != 0)
    fail("bus reset disturbed the stream");
  meter = measure_ber(frames);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid across a bus reset");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// core reset shorter than one bus clock, swept over the whole access
task automatic test_reset_core_short();
  logic [31:0] value;
  apb_status_e status;
  longint unsigned start_cycle;
  int unsigned span;
  int unsigned okay_count = 0;
  int unsigned error_count = 0;
  bit after_request;
  logic [15:0] addr;
  power_on();
  addr = global_addr("FE_GAIN");
  if (pclk_period < 8 * ClkPeriod) fail("reset_core_short needs pclk at least 8 times slower");

  // undisturbed access length in core cycles, from the setup phase
  fork
    bus.write(addr, 32'h1111, status);
    begin
      wait (apb.psel === 1'b1 && apb.penable === 1'b0);
      start_cycle = cycle;
    end
  join
  span = int'(cycle - start_cycle) + 4;
  $display("reset_core_short: write takes %0d core cycles", span);

  for (int offset = 0; offset < span; offset++) begin
    for (int kind = 0; kind < 2; kind++) begin
      logic [31:0] data = 32'h0000_1234 + offset;
      fork
        begin
          if (kind == 0) bus.write(addr, data, status);
          else bus.read(addr, value, status);
        end
        begin
          wait (apb.psel === 1'b1 && apb.penable === 1'b0);
          core_clocks(offset);
          after_request = apb.penable === 1'b1 && $realtime - penable_rise >= 2 * pclk_period;
          assert_core_reset();
          core_clocks(1 + $urandom_range(2));
          release_core_reset();
        end
      join
      if (status == APB_OKAY) okay_count++;
      else if (status == APB_SLVERR) error_count++;
      else fail($sformatf("access with a short reset at %0d ended %s", offset, status.name()));
      if (kind == 1 && status == APB_SLVERR && value !== '0)
        fail($sformatf("PSLVERR read returned %h", value));

      // A write may run after the reset only if the bridge raised its request after it,
      // so with OKAY. The request is taken to be up two bus clocks into the access phase.
      begin
        apb_status_e access_status = status;
        bus_clocks(4);
        core_clocks(8);
        bus.read(addr, value, status);
        if (status != APB_OKAY)
          fail($sformatf("read after the short reset ended %s", status.name()));
        else if (value !== reset_of(
                "FE_GAIN"
            ) && (kind == 1 || after_request || access_status != APB_OKAY || value !== data))
          fail($sformatf(
               "%s at offset %0d (%s) ended %s, register holds %h after the reset",
               kind == 0 ? "write" : "read",
               offset,
               after_request ? "request up" : "request not yet up",
               access_status.name(),
               value
               ));
      end
      bus.write(addr, 32'h1111, status);
    end
  end
  $display("reset_core_short: %0d OKAY, %0d PSLVERR over %0d reset positions", okay_count,
           error_count, span);
  if (error_count == 0) fail("no access saw the short core reset");
endtask

// output backpressure until overflow
task automatic test_overflow(bit mode);
  logic [31:0] value;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  int unsigned lost_expected = 0;
  int unsigned truncated_at = 0;
  int last_flagged = -1;
  start_read_traffic(mode ? "overflow_8x" : "overflow", mode, 32);
  core_clocks(plusarg_int("hold_at", mode ? 16000 : 10000));
  sink.hold = 1;
  core_clocks(plusarg_int("hold_len", mode ? 24000 : 12000));
  read_beam("OUTBUF_LEVEL", value);
  $display("overflow: level %0d while held", value);
  if (value < 256) fail($sformatf("OUTBUF_LEVEL %0d with the stream held", value));
  sink.hold = 0;
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (frames.overflows == 0) fail("no overflow flag on the stream");

  // lost beats from the transmitted bit positions around each overflow flag
  for (int f = 1; f < frames.first_beat_of.size(); f++) begin
    int beat = frames.first_beat_of[f];
    if (!sink.beats[beat].user[4]) continue;
    if (meter.frame_position[f] < 0 || meter.frame_position[f-1] < 0) begin
      fail($sformatf("frames around overflow frame %0d do not match the transmitted bits", f));
      continue;
    end
    begin
      int previous_beats = beat - frames.first_beat_of[f-1];
      int gap_bits = int'(meter.frame_position[f] - meter.frame_position[f-1]);
      lost_expected += gap_bits / 16 - previous_beats;
      if (sink.beats[beat-1].user[3]) truncated_at++;
      if (gap_bits % (16 * frame_beats) != 0)
        fail($sformatf(
             "overflow frame %0d off the grid by %0d bits", f, gap_bits % (16 * frame_beats)));
    end
    last_flagged = f;
  end

  // after the last overflow the stream runs on the grid again with no flag
  if (last_flagged > 0) begin
    int full_after = 0;
    for (int f = last_flagged; f < frames.first_beat_of.size(); f++) begin
      int first = frames.first_beat_of[f];
      int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
      if (stop - first < frame_beats) continue;
      full_after++;
      if (f > last_flagged && sink.beats[first].user != 5'b00001)
        fail($sformatf("frame %0d after the overflow has tuser %b", f, sink.beats[first].user));
    end
    $display("overflow: %0d full frames from the last overflow frame on", full_after);
    if (full_after < 2) fail("the stream did not recover after the overflow");
    if (check_grid(frames, meter, last_flagged) != 0)
      fail("frames left the sync grid after the overflow");
  end
  read_beam("CNT_LOST_BEATS", value);
  $display("overflow: %0d beats lost by the transmitted bits, CNT_LOST_BEATS %0d", lost_expected,
           value);
  if (value != lost_expected) fail("CNT_LOST_BEATS differs from the beats missing in the stream");
  read_beam("EVENT", value);
  if (!value[0]) fail("EVENT.overflow not set");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// detection latency in strobes, measured by the probe on nrc_sova
task automatic test_detect_latency(bit mode);
  logic [31:0] build;
  int low;
  int high;
  start_read_traffic(mode ? "read_8x" : "read_4x", mode, 64);
  read_reg("BUILD", build);
  wait_channel_end();
  low  = nrc_tb_probe_pkg::detect_latency_min[0];
  high = nrc_tb_probe_pkg::detect_latency_max[0];
  $display("detect_latency: mode %0dx, %0d bits, L from %0d to %0d strobes, BUILD says %0d",
           mode ? 8 : 4, nrc_tb_probe_pkg::detect_bits[0], low, high, build[15:8]);
  if (nrc_tb_probe_pkg::detect_bits[0] == 0) fail("no detected bit observed");
  if (nrc_tb_probe_pkg::detect_orphans[0] != 0)
    fail($sformatf(
         "%0d bits left with no strobe two cycles before them", nrc_tb_probe_pkg::detect_orphans[0]
         ));
  if (low != high) fail("detection latency is not constant");
  if (high != int'(build[15:8])) fail("detection latency differs from BUILD.detect_latency");
  if (high > 96) fail("detection latency above 96 strobes");
endtask

// zero crossing between two pre-equalized samples, with margin over pd_amp_thr
function automatic bit is_crossing(int early, int late, int swing);
  return (early >= 0) != (late >= 0) && (early - late >= swing || late - early >= swing);
endfunction

function automatic bit sign_change(int early, int late);
  return (early >= 0) != (late >= 0);
endfunction

// New value for one sample of a pre-equalized sample `word` (the pair sum at 8x, where
// `partner` is the other sample of the pair). The word keeps its sign and moves away from or
// towards zero, so its crossing moves but is neither removed nor joined by a new one.
function automatic logic [7:0] moved_sample(int word, int partner);
  if (word >= 0) return word < 50 ? 8'sd100 : 8'(2 - partner);
  return word > -50 ? -8'sd100 : 8'(-2 - partner);
endfunction

// timing loop latency with two instances
// Each trial restarts both instances and moves one twin sample that sits next to a zero crossing
// of the pass-through pre-equalizer output. Trials cycle through the lane, the sample's place in
// the crossing (later or earlier sample) and exp_phase in steps of one sample, so that the
// strobes take every alignment to the crossings. At 8x the bank averages the two samples of a
// word, and the pair sum stands for the pre-equalized sample.
task automatic test_timing_latency(bit mode, string case_name);
  int lanes = mode ? 1 : 2;
  int clocks_per_bit = mode ? 4 : 2;
  int phase_steps = 2 * clocks_per_bit;
  int warmup = plusarg_int("warmup", 3000);
  int trials = plusarg_int("trials", 4 * phase_steps);
  int pd_threshold = plusarg_int("pd_amp_thr", 4);
  int swing = mode ? 4 * pd_threshold : 2 * pd_threshold;
  int worst = -1;
  int unchanged = 0;
  int unplaced = 0;
  int role_latency[4] = '{-1, -1, -1, -1};
  int alignment_latency[] = new[clocks_per_bit];
  foreach (alignment_latency[i]) alignment_latency[i] = -1;
  twin_enable = 1'b1;
  adc_lookahead = 1'b1;
  u_afe.latency = u_afe.latency - 1;
  u_afe.osr = mode ? 8 : 4;
  if (case_name != "") make_channel(case_name, "channel");
  for (int trial = 0; trial < trials; trial++) begin
    int lane = trial % 2;
    bit earlier = (trial / 2) % 2;
    int exp_phase = 256 / phase_steps * ((trial / 4) % phase_steps);
    int latency = -1;
    int since_strobe = -1;
    int role = lane + 2 * earlier;
    int previous[2];
    bit found = 0;
    afe_run = 1'b0;
    u_afe.restart();

    // The prbs source is locked to the sample clock, so a shifted bit phase is needed to place
    // its crossings on the other sample boundaries.
    u_afe.sample_in_bit = (trial + trial / 4) % u_afe.osr;
    if (case_name != "") u_afe.open_wave({run_dir, "/channel.wave"});
    power_on();
    write_reg("CTRL", 32'h0000_0000 | mode);

    // at 8x the pass-through bank keeps only lane 1, so both samples get half weight
    if (mode) begin
      write_beam("PEQ_SHADOW", 32'h80, 0);
      write_beam("PEQ_SHADOW", 32'h80, 1);
    end
    write_beam("PEQ_SWAP", 32'h0000_0801);
    core_clocks(4);
    write_reg("CTRL", 32'h0000_0100 | mode);
    write_reg("TIM_CTRL", (reset_of("TIM_CTRL"
              ) & ~32'h00FF_FF00) | (pd_threshold << 16) | (exp_phase << 8));
    afe_run = 1'b1;
    core_clocks(warmup + 7 * trial);

    // wanted sample in the pair on adc_i, with the next pair already known
    for (int c = 0; c < 1000 && !found; c++) begin
      int now [2];
      int next[2];
      @(posedge clk);
      #1;
      foreach (now[i]) begin
        now[i]  = int'($signed(adc[i]));
        next[i] = int'($signed(afe_adc[i]));
      end
      if (c > 0) begin
        if (mode) begin
          int word_before = previous[0] + previous[1];
          int word = now[0] + now[1];
          int word_after = next[0] + next[1];
          found = earlier ? is_crossing(word, word_after, swing) &&
              !sign_change(word_before, word) : is_crossing(word_before, word, swing);
        end else if (lane == 0) begin
          found = earlier ? is_crossing(now[0], now[1], swing) && !sign_change(previous[1], now[0])
              : is_crossing(previous[1], now[0], swing) && !sign_change(now[0], now[1]);
        end else begin
          found = earlier ? is_crossing(now[1], next[0], swing) && !sign_change(now[0], now[1]) :
              is_crossing(now[0], now[1], swing) && !sign_change(previous[1], now[0]);
        end
      end
      if (found) begin
        perturb_lane = lane;
        perturb_value = mode ? moved_sample(now[0] + now[1], now[1-lane]) :
            moved_sample(now[lane], 0);
        perturb_cycle = cycle;
      end
      previous = now;
    end
    if (!found) begin
      $display("timing_latency: trial %0d, no lane %0d %0s sample of a crossing in 1000 cycles",
               trial, lane, earlier ? "earlier" : "later");
      unplaced++;
      continue;
    end

    // compare the nco phase of both instances
    for (int c = 1; c <= 40; c++) begin
      @(posedge clk);
      #1;

      // strobe of the main instance: remainder below the lane count
      if (c <= 7) begin
        if (nrc_tb_probe_pkg::remainder[0] < 24'(lanes) << 21) since_strobe = 0;
        else if (since_strobe >= 0) since_strobe++;
      end
      if (latency < 0 && (nrc_tb_probe_pkg::remainder[0] !== nrc_tb_probe_pkg::remainder[1] ||
                          nrc_tb_probe_pkg::carry[0] !== nrc_tb_probe_pkg::carry[1]))
        latency = int'(cycle - perturb_cycle);
    end
    perturb_cycle = '1;
    if (since_strobe < 0) since_strobe = 0;
    $display(
        "timing_latency: trial %0d, lane %0d, %0s sample, exp_phase %0d, %0d cycles after a strobe: %0d cycles",
        trial, lane, earlier ? "earlier" : "later", exp_phase, since_strobe, latency);
    if (latency < 0) begin
      unchanged++;
      continue;
    end
    if (latency > role_latency[role]) role_latency[role] = latency;
    if (latency > alignment_latency[since_strobe%clocks_per_bit])
      alignment_latency[since_strobe%clocks_per_bit] = latency;
    if (latency > worst) worst = latency;
    if (latency > 12) fail($sformatf("trial %0d: %0d cycles, limit 12", trial, latency));
  end

  // every lane, place and alignment must have moved the phase
  foreach (role_latency[i]) begin
    $display("timing_latency: mode %0dx, lane %0d, %0s sample: worst %0d cycles", mode ? 8 : 4,
             i % 2, i / 2 ? "earlier" : "later", role_latency[i]);
    if (role_latency[i] < 0)
      fail($sformatf(
           "lane %0d %0s sample never changed the nco phase", i % 2, i / 2 ? "earlier" : "later"));
  end
  foreach (alignment_latency[i]) begin
    $display("timing_latency: mode %0dx, %0d cycles after a strobe: worst %0d cycles",
             mode ? 8 : 4, i, alignment_latency[i]);
    if (alignment_latency[i] < 0) fail($sformatf("no change at %0d cycles after a strobe", i));
  end
  $display(
      "timing_latency: mode %0dx, worst %0d cycles over %0d trials, %0d without a change, %0d not placed",
      mode ? 8 : 4, worst, trials, unchanged, unplaced);
endtask


// every defect span of the channel against the recovery rules
function automatic int check_recoveries(nrc_stream_checker frames, nrc_ber_meter meter, bit report,
                                        ref defect_span_t spans[$], ref string missed[$]);
  real samples_per_bit = read_samples_per_bit({run_dir, "/channel.json"});
  int  misses = 0;
  read_defects({run_dir, "/channel.defects"}, spans);
  dump_traces();
  missed.delete();
  if (spans.size() == 0 || samples_per_bit <= 0.0) begin
    fail("defect list or channel timing not readable");
    return 1;
  end
  foreach (spans[i]) begin
    missed.push_back(judge_recovery(
                     frames, meter, spans[i], samples_per_bit, frame_beats * 16, report));
    if (missed[i] != "") misses++;
  end
  return misses;
endfunction

// sync grid across defects: misses excused, no loss
task automatic check_defect_run(nrc_stream_checker frames, nrc_ber_meter meter);
  logic [31:0] value;
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  read_beam("EVENT", value);
  $display("defect: EVENT %h", value);
  if (value[1]) fail("sync lost during a defect");
  if (value[2]) fail("realignment after a defect");
  read_beam("CNT_DEFECTS", value);
  if (value == 0) fail("CNT_DEFECTS did not count the defect");
  read_beam("CNT_SYNC_MISSED", value);
  $display("defect: %0d syncs missed", value);
endtask

int unsigned defect_cycles;
always @(posedge clk) if (rst_n && defect === 1'b1) defect_cycles++;

task automatic test_dropout(string case_name, int unsigned beats);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  defect_span_t spans[$];
  string missed[$];
  start_read_traffic(case_name, 0, beats);
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  $display("dropout: defect_o high for %0d cycles", defect_cycles);
  if (defect_cycles == 0) fail("defect_o never rose");
  check_defect_run(frames, meter);
  if (check_recoveries(frames, meter, 1, spans, missed) != 0)
    fail("no recovery within 100 bits without a slip after the dropout");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// early and late slips from a jump in the waveform by d bits, the window edge;
// a skip makes the next mark early and a replay makes it late
task automatic test_slip(int bits);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  int slip_frames = 0;
  int jump_bit = 700 + 3 * 1024 + 500;
  start_read_traffic("slip", 0, 64);
  wait (u_afe.lines >= 2 * jump_bit);
  u_afe.jump(-2 * bits);
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames, jump_bit, -bits);

  // the channel runs at 30 dB, so every bit away from the jump must arrive
  if (meter.errors != 0)
    fail($sformatf("%0d bit errors away from the jump at bit %0d", meter.errors, jump_bit));
  for (int f = 1; f < meter.frame_position.size(); f++) begin
    int beat = frames.first_beat_of[f];
    int erased_tail = 0;
    if (!sink.beats[beat].user[1]) continue;
    slip_frames++;
    $display("slip: frame %0d flagged at bit %0d", f, meter.frame_position[f]);
    if (meter.frame_position[f] < jump_bit || meter.frame_position[f] > jump_bit + 1024)
      fail($sformatf(
           "slip flag on the frame at bit %0d, the jump was at bit %0d",
           meter.frame_position[f],
           jump_bit
           ));
    if (meter.frame_position[f-1] >= 0 && meter.frame_position[f] - meter.frame_position[f-1] != 1024)
      fail($sformatf(
           "slip frame %0d bits after the frame before it",
           meter.frame_position[f] - meter.frame_position[f-1]
           ));
    for (int b = 15; b >= 0 && sink.beats[beat-1].data[112+b]; b--) erased_tail++;
    if (bits < 0 && erased_tail != -bits)
      fail($sformatf("early slip by %0d left %0d erased fill bits", -bits, erased_tail));
    if (bits > 0 && erased_tail != 0) fail("late slip frame ends with erased fill");
  end
  if (slip_frames != 1) fail($sformatf("%0d frames flagged as slips, expected 1", slip_frames));
  read_beam("CNT_SLIPS", value);
  if (value != 1) fail($sformatf("CNT_SLIPS %0d", value));
  read_beam("CNT_DROPPED_BITS", value);
  if (value != (bits > 0 ? bits : 0))
    fail($sformatf("CNT_DROPPED_BITS %0d after a slip of %0d", value, bits));
  read_beam("EVENT", value);
  if (!value[3]) fail("EVENT.slip not set");
endtask

// bank swap under traffic, with or without a cutoff change
task automatic test_swap(bit new_cutoff);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] status_before;
  logic [31:0] value;
  logic [3:0] code = new_cutoff ? 4'd9 : 4'd8;
  start_read_traffic("read_4x", 0, 64);
  core_clocks(plusarg_int("swap_at", 10000));
  read_beam("STATUS", status_before);
  write_beam("PEQ_SWAP", {20'h0, code, 8'h01});
  core_clocks(200);
  read_beam("STATUS", value);
  if (value[13] == status_before[13]) fail("active bank did not change");
  if (value[14]) fail("swap still pending after 200 cycles");
  if (cutoff_code !== code)
    fail($sformatf("cutoff code %0d after a swap with %0d", cutoff_code, code));
  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0 || frames.slips != 0)
    fail("the swap disturbed the frames");
  meter = measure_ber(frames);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid at the swap");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// nominal period with the loop off, so every strobe falls on a whole sample
task automatic test_nco_wrap();
  longint unsigned strobes_before;
  longint unsigned strobes_after;
  longint unsigned start;
  int off_grid = 0;
  open_traces();
  power_on();
  configure_read(0, 64);
  write_reg("TIM_CTRL", reset_of("TIM_CTRL") & ~32'h3);
  start_channel("nco_wrap");
  core_clocks(2000);
  strobes_before = nrc_tb_probe_pkg::detect_strobes[0];
  start = cycle;
  repeat (4000) begin
    @(posedge clk);
    #1;
    if (nrc_tb_probe_pkg::remainder[0][20:0] != 0) off_grid++;
  end
  strobes_after = nrc_tb_probe_pkg::detect_strobes[0];
  $display("nco_wrap: %0d strobes in %0d cycles, %0d cycles with a fractional remainder",
           strobes_after - strobes_before, cycle - start, off_grid);
  if (strobes_after - strobes_before < 1999 || strobes_after - strobes_before > 2001)
    fail("strobe count differs from one per two cycles at the nominal period");
  if (off_grid != 0) fail("remainder left the whole-sample grid at the nominal period");
  wait_channel_end();
  void'(check_stream());
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// mode change with the channel rate switching at the same point
task automatic test_mode_change(bit to_mode);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  string command;
  string first_part = to_mode ? "part_4x" : "part_8x";
  string second_part = to_mode ? "part_8x" : "part_4x";
  longint unsigned switch_line;
  int fd;
  int first_lines = 0;
  int first_bits = 0;
  int bit_value;
  real a;
  real b;
  open_traces();
  power_on();
  configure_read(!to_mode, 64);
  make_channel(to_mode ? "mode_4x" : "mode_8x", first_part);
  make_channel(to_mode ? "mode_8x" : "mode_4x", second_part, 1);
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
  fd = $fopen({run_dir, "/", first_part, ".wave"}, "r");
  while ($fscanf(fd, "%f %f", a, b) == 2) first_lines++;
  $fclose(fd);
  fd = $fopen({run_dir, "/", first_part, ".bits"}, "r");
  while ($fscanf(fd, "%d", bit_value) == 1) first_bits++;
  $fclose(fd);
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;

  // request the mode so that the swap lands where the channel changes rate
  switch_line = first_lines - 40;
  wait (u_afe.lines >= switch_line);
  write_reg("CTRL", 32'h0000_0100 | to_mode);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  core_clocks(100);
  read_beam("STATUS", value);
  if (value[12] !== to_mode)
    fail($sformatf("STATUS %h, active mode not %0dx after the swap", value, to_mode ? 8 : 4));
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (frames.overflows != 0) fail("overflow with a free stream");

  // the flush closes the open frame, and the new mode starts from a search
  begin
    int frames_new = 0;
    int first_new = -1;
    foreach (meter.frame_position[f]) begin
      if (meter.frame_position[f] < first_bits) continue;
      frames_new++;
      if (first_new < 0) first_new = f;
    end
    $display("mode_change: %0d frames aligned in the %0dx part, the first at bit %0d", frames_new,
             to_mode ? 8 : 4, first_new < 0 ? -1 : meter.frame_position[first_new]);
    if (first_new < 0) fail($sformatf("no frame found after the change to %0dx", to_mode ? 8 : 4));
    else begin
      int cut = first_new - 1;
      int stop = frames.first_beat_of[first_new] - 1;
      int length = cut < 0 ? 0 : frames.first_beat_of[first_new] - frames.first_beat_of[cut];
      if (meter.frame_position[first_new] - first_bits > 3000)
        fail($sformatf(
             "first frame of the new mode %0d bits into it, limit 3,000",
             meter.frame_position[first_new] - first_bits
             ));
      if (sink.beats[frames.first_beat_of[first_new]].user[2:1] != 2'b00)
        fail("first frame of the new mode has the slip or unsynchronized flag");
      if (cut < 0 || meter.frame_position[cut] >= first_bits)
        fail("the packet before the first new-mode frame is not a frame of the old mode");
      else begin
        $display("mode_change: frame cut at the flush has %0d beats, tuser %b", length,
                 sink.beats[stop].user);
        if (length < int'(frame_beats) && !sink.beats[stop].data[127])
          fail("the frame cut by the flush does not end with an erased bit");
      end
      if (frames.truncated > 1) fail($sformatf("%0d truncated frames", frames.truncated));
      if (check_grid(frames, meter, first_new) != 0)
        fail("frames of the new mode left the sync grid");
    end
  end
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// seeded dropouts at one frequency offset; a chunk of the campaign that make campaign runs
task automatic test_dropout_campaign();
  int count = plusarg_int("dropouts", 3);
  bit mode = plusarg_int("mode", 0) != 0;
  real snr_db = plusarg_real("snr_db", 26.0);
  real offset = plusarg_real("freq_offset", 0.01);
  int fd;
  int misses = 0;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  defect_span_t spans[$];
  string missed[$];
  logic [31:0] value;
  int bits = 6000 + count * 9000;
  fd = $fopen({run_dir, "/campaign.json"}, "w");
  $fdisplay(
      fd,
      "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 1024, \"snr_db\": %.2f, \"freq_offset\": %.6f,",
      bits, mode ? 8 : 4, snr_db, offset);
  $fdisplay(
      fd,
      " \"random_dropouts\": {\"count\": %0d, \"min_length\": 200, \"max_length\": 5000, \"depth\": 0.1, \"start_after\": 4000, \"min_gap\": 2000}}",
      count);
  $fclose(fd);
  max_cycles = 64'(bits) * (mode ? 4 : 2) + 20000;
  open_traces();
  power_on();
  configure_read(mode, 64);
  begin
    string command = $sformatf(
        "python3 %s/dv/model/channel.py %s/campaign.json --out %s/channel --seed %0d",
        root_dir,
        run_dir,
        run_dir,
        seed
    );
    if ($system(command) != 0) $fatal(1, "channel model failed for the campaign");
  end
  clear_traces();
  u_afe.open_wave({run_dir, "/channel.wave"});
  afe_run = 1'b1;
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  misses = check_recoveries(frames, meter, plusarg_int("report", 0) != 0, spans, missed);
  foreach (spans[i]) begin
    if (missed[i] == "") continue;
    $display("campaign: miss seed %0d start %0d length %0d offset %.4f:%s", seed,
             spans[i].start_bit, spans[i].end_bit - spans[i].start_bit, offset, missed[i]);
  end
  $display("campaign: %0d dropouts, %0d recovered within 100 bits with no slip, %0d missed",
           spans.size(), spans.size() - misses, misses);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  read_beam("EVENT", value);
  if (value[1]) fail("sync lost during the campaign");
  if (!plusarg_int("report_only", 0) && misses * 20 > spans.size())
    fail("fewer than 95% of the dropouts recovered");
endtask

// first sync from a frequency offset and random phase, at 2,048-bit frames
task automatic test_acquire();
  bit mode = plusarg_int("mode", 0) != 0;
  real offset = plusarg_real("freq_offset", 0.02);
  int bits = 8000;
  int first;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  // The first mark is drawn over the whole first frame, because a mark that comes just
  // before lock is missed and the next one is a frame later.
  int first_mark = $urandom_range(2047, 32);
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 2048, \"first_sync\": %0d, \"snr_db\": %.2f, \"freq_offset\": %.6f}",
                     bits,
                     mode ? 8 : 4,
                     first_mark,
                     plusarg_real(
                         "snr_db", 26.0
                     ),
                     offset
                     ));
  max_cycles = 64'(bits) * (mode ? 4 : 2) + 20000;
  open_traces();
  power_on();
  configure_read(mode, 128);
  start_channel_json();
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  first  = first_frame_position(meter);
  $display("acquire: seed %0d offset %.4f mode %0dx first mark at bit %0d, first sync at bit %0d",
           seed, offset, mode ? 8 : 4, first_mark, first);
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 0)) bittrue_compare();
endtask

// a Hamming-windowed sinc with its cutoff in units of the bit rate, into the shadow bank
task automatic load_sinc_bank(bit mode, real cutoff);
  string case_path = {run_dir, "/bank.json"};
  string bank_path = {run_dir, "/bank.txt"};
  string command;
  int fd;
  logic [9:0] code;
  int count = 0;
  fd = $fopen(case_path, "w");
  if (fd == 0) $fatal(1, "cannot write %s", case_path);
  $fdisplay(fd, "{\"osr\": %0d}", mode ? 8 : 4);
  $fclose(fd);
  command = $sformatf(
      "python3 %s/dv/model/preeq_bank.py %s --out %s --lowpass %.4f",
      root_dir,
      case_path,
      bank_path,
      cutoff
  );
  $display("bank: %s", command);
  if ($system(command) != 0) $fatal(1, "windowed sinc bank failed");
  fd = $fopen(bank_path, "r");
  if (fd == 0) $fatal(1, "cannot read %s", bank_path);
  while ($fscanf(
      fd, "%h", code
  ) == 1) begin
    write_beam("PEQ_SHADOW", 32'(code), count);
    count++;
  end
  $fclose(fd);
  if (count != 33) fail($sformatf("bank file holds %0d coefficients, expected 33", count));
endtask

// Acquisition alone under the calibration sequencer from a frequency offset and random phase
// at 2,048-bit frames, from the reset bank or a windowed sinc (+sinc_cutoff), with TIM_SETTLE
// given in hex by +tim_settle.
task automatic test_acq_cal();
  bit mode = plusarg_int("mode", 0) != 0;
  int clocks_per_bit = mode ? 4 : 2;
  real offset = plusarg_real("freq_offset", 0.02);
  real cutoff = plusarg_real("sinc_cutoff", 0.0);
  int bits = 6000;
  int first;
  int step;
  int last_step = 0;
  longint count;
  longint polled = 0;
  longint locked_bit = -1;
  longint unsigned start;
  logic [31:0] settle;
  logic [31:0] status;
  logic [31:0] value;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  write_channel_json($sformatf(
                     "{\"bits\": %0d, \"osr\": %0d, \"frame_len\": 2048, \"snr_db\": %.2f, \"freq_offset\": %.6f, \"run_distribution\": \"%s\"}",
                     bits,
                     mode ? 8 : 4,
                     plusarg_real(
                         "snr_db", 26.0
                     ),
                     offset,
                     plusarg_string(
                         "runs", "maxentropic"
                     )
                     ));
  max_cycles = 64'(bits) * clocks_per_bit + 20000;
  open_traces();
  power_on();

  // settings with the beam idle, the bank swapped in, then the enable
  frame_beats = 128;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  if ($value$plusargs("tim_settle=%h", settle)) write_reg("TIM_SETTLE", settle);
  if (cutoff > 0.0) load_sinc_bank(mode, cutoff);
  write_beam("PEQ_SWAP", 32'h0000_0801);
  do read_beam("STATUS", status); while (status[14]);
  write_reg("CTRL", 32'h0000_0100 | 32'(mode));
  record_mode = mode;

  start_channel_json();
  // the count is taken from the end of the start write, so it never runs ahead of the
  // sequencer's own count, which starts after the flush
  write_reg("CAL_CTRL", 32'h0000_0105);
  start = cycle;

  // steps, and the first poll that shows phase lock, in bits of the count
  forever begin
    read_reg("CAL_STATUS", status);
    if (!status[0]) break;
    step  = int'(status[6:4]);
    count = longint'(cycle - start) / clocks_per_bit;
    if (step != last_step)
      $display("cycle %0d, bit %0d: step %0d, CAL_STATUS %h", cycle, count, step, status);
    last_step = step;
    if (locked_bit < 0) begin
      read_beam("STATUS", value);
      count = longint'(cycle - start) / clocks_per_bit;
      if (value[3]) begin
        locked_bit = count;
        $display("phase lock seen at bit %0d of the count, the poll before at bit %0d", count,
                 polled);
        if (polled > 820)
          fail($sformatf("no phase lock at bit %0d of the count, limit 820", polled));
      end
      polled = count;
    end
    if (cycle - start > 6400 * clocks_per_bit) begin
      fail($sformatf(
           "sequencer still busy %0d bits after the start", (cycle - start) / clocks_per_bit));
      break;
    end
  end
  read_reg("CAL_RESULT", value);
  $display("acq_cal: CAL_STATUS %h, CAL_RESULT[0] %h by bit %0d", status, value,
           (cycle - start) / clocks_per_bit);
  if (status[2:0] !== 3'b010 || status[15:8] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done with no failed beam", status));
  if (value !== '0) fail($sformatf("CAL_RESULT[0] reads %h, expected 00000000", value));

  wait_channel_end();
  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  first = first_frame_position(meter);
  $display("acq_cal: seed %0d offset %.4f mode %0dx, first sync at bit %0d", seed, offset,
           mode ? 8 : 4, first);
  if (first < 0 || first > 3000) fail($sformatf("first sync at bit %0d, limit 3,000", first));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a 6 dB fall of the level after lock, which the gain loop must follow with at most one hold
task automatic test_level_step();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  real samples_per_bit;
  int step_bit = plusarg_int("step_bit", 8000);
  longint step_line;
  int codes_before[$];
  int codes_after[$];
  int gain_before;
  int gain_after;
  int holds = 0;
  longint settle_line = -1;
  longint settle_bit;
  int errors;
  start_read_traffic("level_step", 0, 64);
  samples_per_bit = read_samples_per_bit({run_dir, "/channel.json"});
  if (samples_per_bit <= 0.0) $fatal(1, "channel timing not readable");
  step_line = longint'(real'(step_bit) * samples_per_bit / 2.0);
  wait (u_afe.lines >= step_line);
  u_afe.amp_scale = 0.5;
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  dump_traces();

  // gain code before the step and over the last 1,000 bits
  for (longint line = step_line - 1000; line < step_line; line++)
    codes_before.push_back(int'(gain_trace[line]));
  for (longint line = gain_trace.size() - 2000; line < gain_trace.size(); line++)
    codes_after.push_back(int'(gain_trace[line]));
  gain_before = median_of(codes_before);
  gain_after  = median_of(codes_after);
  // settled once the code stays within 4 of its final median for 1,000 bits
  begin
    longint last_out = step_line;
    longint span = longint'(1000.0 * samples_per_bit / 2.0);
    for (longint line = step_line; line < gain_trace.size(); line++) begin
      int deviation = int'(gain_trace[line]) - gain_after;
      if (deviation > 4 || deviation < -4) last_out = line;
      else if (line - last_out >= span) begin
        settle_line = last_out + 1;
        break;
      end
    end
  end
  for (longint line = step_line + 1; line < defect_trace.size(); line++)
    if (defect_trace[line] && !defect_trace[line-1]) holds++;
  settle_bit = settle_line < 0 ? meter.tx.size() : longint'(real'(settle_line) * 2.0 / samples_per_bit);
  // the last bits are erased because the waveform ends in silence
  errors = meter.errors_between(settle_bit, meter.tx.size() - 200) +
      meter.erased_between(settle_bit, meter.tx.size() - 200);
  $display(
      "level_step: gain %0d before, %0d after, settled at bit %0d (step at %0d), %0d holds, %0d errors or erasures after settling",
      gain_before, gain_after, settle_bit, step_bit, holds, errors);

  // 6.02 dB is 59.3 gain code steps
  if (gain_after - gain_before < 53 || gain_after - gain_before > 66)
    fail($sformatf("gain code moved by %0d for a 6 dB step", gain_after - gain_before));
  if (settle_line < 0) fail("gain loop did not settle");
  if (holds > 1) fail($sformatf("%0d holds after the level step", holds));
  if (errors != 0) fail("bit errors or erasures after the gain loop settled");
  if (frames.slips != 0 || frames.unsynced != 0 || frames.truncated != 0)
    fail("slip, unsynchronized or truncated frames around the level step");
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// the waveform jumps by more than the window, so sync is lost and then found on the new grid
task automatic test_sync_loss();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  int skip = plusarg_int("skip_bits", 300);
  int jump_bit = 700 + 2 * 1024 + 500;
  int realigned = -1;
  start_read_traffic("sync_loss", 0, 64);
  wait (u_afe.lines >= 2 * jump_bit);
  u_afe.jump(2 * skip);
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames, jump_bit, skip);
  if (meter.errors != 0) fail($sformatf("%0d bit errors away from the jump", meter.errors));

  // the realignment frame and the one it cuts
  for (int f = 1; f < frames.first_beat_of.size(); f++) begin
    int beat = frames.first_beat_of[f];
    if (meter.frame_position[f] < jump_bit || !sink.beats[beat].user[1]) continue;
    realigned = f;
    break;
  end
  if (realigned < 0) fail("no realignment frame after the jump");
  else begin
    int beat = frames.first_beat_of[realigned];
    int cut_beats = beat - frames.first_beat_of[realigned-1];
    int stop = realigned + 1 < frames.first_beat_of.size() ? frames.first_beat_of[realigned+1] :
        sink.beats.size();
    int erased_bits = 0;
    $display("sync_loss: realignment frame %0d at bit %0d, the frame before it has %0d beats",
             realigned, meter.frame_position[realigned], cut_beats);
    if (!sink.beats[beat-1].last || !sink.beats[beat-1].user[3])
      fail("the frame open at the realignment does not end with tlast and the truncated flag");
    if (cut_beats >= frame_beats) fail("the frame cut by the realignment is not shorter");
    if (!sink.beats[beat-1].user[2]) fail("the cut frame is not flagged unsynchronized");
    if (stop - beat != frame_beats) fail($sformatf("realignment frame has %0d beats", stop - beat));
    for (int i = beat; i < stop; i++)
    for (int b = 0; b < 16; b++) erased_bits += sink.beats[i].data[112+b];
    if (erased_bits != 0) fail($sformatf("%0d erased bits in the realignment frame", erased_bits));
    if (sink.beats[stop-1].user[3]) fail("realignment frame flagged truncated");
    if (meter.frame_position[realigned] < 0 || (meter.frame_position[realigned] - 700) % 1024 != 0)
      fail("realignment frame does not start at a sync mark");
    for (int f = realigned + 1; f < frames.first_beat_of.size(); f++)
    if (sink.beats[frames.first_beat_of[f]].user[2:1] != 0)
      fail($sformatf("frame %0d after the realignment is flagged", f));
  end
  read_beam("EVENT", value);
  $display("sync_loss: EVENT %h", value);
  if (!value[1] || !value[2]) fail("sync_lost or realign event missing");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a dropout that ends inside a run of the longest allowed length, at +2 %
task automatic test_dropout_long_run();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  defect_span_t spans[$];
  string missed[$];
  string base_case;
  nrc_ber_meter plain = new();
  int end_bit = -1;
  int length = plusarg_int("dropout_len", 1000);
  base_case = "\"bits\": 12000, \"osr\": 4, \"frame_len\": 1024, \"snr_db\": 26.0, \"freq_offset\": 0.02, \"max_run\": 9";
  write_channel_json({"{", base_case, "}"});
  make_channel_from({run_dir, "/case.json"}, "plain");
  if (!plain.load({run_dir, "/plain.bits"})) $fatal(1, "no bits from the channel model");

  // the first run of 9 after bit 5,000 holds the end of the dropout in its middle
  for (int n = 5000, run = 1; n < plain.tx.size(); n++) begin
    run = plain.tx[n] == plain.tx[n-1] ? run + 1 : 1;
    if (run == 9 && (n + 1 >= plain.tx.size() || plain.tx[n+1] != plain.tx[n])) begin
      end_bit = n - 4;
      break;
    end
  end
  if (end_bit < 0) $fatal(1, "no run of 9 bits in the channel");
  $display("dropout_long_run: dropout from bit %0d to %0d", end_bit - length, end_bit);
  write_channel_json($sformatf(
                     "{%s, \"defects\": [{\"type\": \"dropout\", \"start\": %0d, \"length\": %0d, \"depth\": 0.1}]}",
                     base_case,
                     end_bit - length,
                     length
                     ));
  open_traces();
  power_on();
  configure_read(0, 64);
  start_channel_json();
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  foreach (plain.tx[n])
    if (n >= meter.tx.size() || plain.tx[n] != meter.tx[n]) begin
      $fatal(1, "the channel with the dropout has other bits at %0d", n);
    end
  check_defect_run(frames, meter);
  if (check_recoveries(frames, meter, 1, spans, missed) != 0)
    fail("no recovery within 100 bits without a slip after the dropout");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// format, target, detector and framer settings refuse writes while the beam runs
function automatic reg_desc_t register_entry(string name);
  foreach (registers[i]) if (registers[i].name == name && !registers[i].beam) return registers[i];
  $fatal(1, "register %s is not in the table", name);
endfunction

task automatic test_settings_held();
  string held_names[7] = '{
      "FE_QUIET",
      "TARGET",
      "SOVA",
      "SYNC_PATTERN",
      "SYNC_MASK",
      "FRAME_CTRL",
      "FRAME_LEN"
  };
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  logic [31:0] held;
  logic [31:0] other;
  apb_status_e status;
  start_read_traffic("read_4x", 0, 64);
  core_clocks(plusarg_int("write_at", 8000));

  // beam enabled: a new value, the held value and a single byte are all refused
  foreach (held_names[i]) begin
    reg_desc_t entry = register_entry(held_names[i]);
    read_reg(entry.name, held);
    other = held ^ entry.writable;
    bus.write(global_addr(entry.name), other, status);
    if (status != APB_SLVERR)
      fail($sformatf("%s written with the beam enabled ended %s", entry.name, status.name()));
    bus.write(global_addr(entry.name), held, status);
    if (status != APB_SLVERR)
      fail($sformatf("%s rewritten with its own value ended %s", entry.name, status.name()));
    bus.write(global_addr(entry.name), other, status, 4'b0001);
    if (status != APB_SLVERR) fail($sformatf("%s byte write ended %s", entry.name, status.name()));
    read_reg(entry.name, value);
    if (value !== held)
      fail($sformatf("%s reads %h after refused writes, expected %h", entry.name, value, held));
  end
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  check_read_end(frames, meter);
  if (frames.slips != 0 || frames.truncated != 0 || frames.unsynced != 0)
    fail("frames disturbed by the refused writes");
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");

  // beam disabled: accepted, then put back
  write_reg("CTRL", 32'h0000_0000);
  foreach (held_names[i]) begin
    reg_desc_t entry = register_entry(held_names[i]);
    read_reg(entry.name, held);
    other = held ^ entry.writable;
    bus.write(global_addr(entry.name), other, status);
    if (status != APB_OKAY)
      fail($sformatf("%s written with the beam disabled ended %s", entry.name, status.name()));
    read_reg(entry.name, value);
    if (value !== other) fail($sformatf("%s reads %h, expected %h", entry.name, value, other));
    write_reg(entry.name, held);
  end
  write_reg("CTRL", 32'h0000_0100);
  core_clocks(200);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

task automatic run_test(string name);
  seed = plusarg_int("seed", 1);
  frame_beats = 64;
  register_table(registers);
  target_value = reset_of("TARGET");
  case (name)
    "reg_reset": test_reg_reset();
    "reg_access": test_reg_access();
    "reg_swap_pending": test_reg_swap_pending();
    "reset_core_mid": test_reset_core_mid(0);
    "reset_core_mid_8x": test_reset_core_mid(1);
    "reset_bus_mid": test_reset_bus_mid(0);
    "reset_bus_mid_8x": test_reset_bus_mid(1);
    "reset_core_short": test_reset_core_short();
    "read_4x", "read_8x": test_read(name == "read_8x");
    "acq_plus2", "acq_minus2", "long_run", "acq_early_mark", "long_run_minus2":
    test_read(0, name, plusarg_int("frame_beats", 64));
    "dropout_sync": test_dropout("dropout_sync", 64);
    "dropout_5000": test_dropout("dropout_5000", 32);
    "dropout_campaign": test_dropout_campaign();
    "dropout_lock": test_dropout("dropout_lock", 64);
    "dropout_long_run": test_dropout_long_run();
    "acquire": test_acquire();
    "acq_cal": test_acq_cal();
    "acq_cal_8x_seed512", "acq_cal_8x_seed921", "acq_cal_8x_seed800", "acq_cal_8x_seed892",
        "acq_cal_8x_seed755", "acq_cal_8x_seed736", "acq_cal_8x_seed915", "acq_cal_8x_seed621",
        "acq_cal_8x_uniform_seed806", "acq_cal_8x_uniform_seed616", "acq_cal_8x_uniform_seed591",
        "acq_cal_8x_uniform_seed819", "acq_cal_8x_uniform_seed525", "acq_cal_8x_uniform_seed312",
        "acq_cal_8x_uniform_seed573":
    test_acq_cal();
    "level_step": test_level_step();
    "sync_loss": test_sync_loss();
    "settings_held": test_settings_held();
    "slip_early": test_slip(-4);
    "slip_late": test_slip(4);
    "swap_traffic": test_swap(0);
    "swap_cutoff": test_swap(1);
    "nco_wrap": test_nco_wrap();
    "mode_change": test_mode_change(1);
    "mode_change_8x4": test_mode_change(0);
    "overflow": test_overflow(0);
    "overflow_8x": test_overflow(1);
    "detect_latency_4x", "detect_latency_8x": test_detect_latency(name == "detect_latency_8x");
    "timing_latency_4x": test_timing_latency(0, "");
    "timing_latency_8x": test_timing_latency(1, "");
    "timing_latency_4x_plus2": test_timing_latency(0, "acq_plus2");
    "timing_latency_4x_minus2": test_timing_latency(0, "acq_minus2");
    "timing_latency_8x_plus2": test_timing_latency(1, "latency_8x_plus2");
    "timing_latency_8x_minus2": test_timing_latency(1, "latency_8x_minus2");
    "reg_access_slow", "reg_access_fast": test_reg_access();
    "offtrack_mute": test_offtrack_mute();
    "late_signal": test_late_signal();
    "framer_clear": test_framer_clear();
    "framer_clear_sweep": test_framer_clear_sweep();
    "dropout_loss_limit": test_dropout_loss_limit();
    "dropout_mark_end": test_dropout_mark_end();
    "centre_step": test_centre_step();
    "dropout_low_centre": test_dropout_low_centre();
    "noise_only", "noise_only_8x": test_noise_only(name == "noise_only_8x");
    "quiet_weak", "quiet_low": run_quiet_test(name);
    "reset_release_slow", "reset_release_fast", "reset_release_near": test_reset_release();
    "reset_values": test_reset_values();
    "reset_stream": test_reset_stream();
    "idle_after_reset": test_idle_after_reset();
    "noise_acq_4x_plus2", "noise_acq_4x_minus2", "noise_acq_8x_plus2", "noise_acq_8x_minus2",
        "bank_swap_4x", "bank_swap_8x", "mode_pending", "sync_tolerance", "nco_wrap_8x",
        "fade_8x", "event_strobes", "late_signal_init", "read_bp_4x", "read_bp_8x",
        "long_run_8x", "long_run_8x_minus2", "read_run2", "counters":
    run_audit_test(name);
    "qmon_pattern", "qmon_defect", "qmon_pattern_run2", "qmon_pattern_8x": run_qmon_test(name);
    "fade_4x": test_fade("fade_4x", 0);
    "fade_slow_20db": test_fade("fade_slow_20db", 0);
    "clear_levels": test_clear_levels();
    "sync_lost_grid": test_sync_lost_grid();
    "acq20_4x_plus2", "acq20_4x_minus2", "acq20_8x_plus2", "acq20_8x_minus2", "fade_slow_20db_8x":
    run_low_snr_test(name);
    "stress_bp", "stress_regs", "stress_reset": run_stress_test(name);
    "fade_seeds_4x", "fade_seeds_8x", "fade_slow_plus2", "fade_slow_minus2", "fade_edge_20db",
        "fade_8x_20db", "fade_4x_20db", "fade_8x_minus17":
    run_fade_rule_test(name);
    "lock_loss_jump_4x": test_lock_loss(name, 0);
    "lock_loss_jump_8x": test_lock_loss(name, 1);
    "lock_loss_step_4x": test_lock_loss(name, 0);
    "lock_loss_step_8x": test_lock_loss(name, 1);
    "lock_loss_late_step_4x", "lock_loss_late_jump_4x": test_lock_loss(name, 0);
    "lock_loss_late_step_8x", "lock_loss_late_jump_8x": test_lock_loss(name, 1);
    "hf_rstep_rdc1_4x": test_lock_loss(name, 0);
    "weak_enable_4x", "weak_enable_8x", "noise_enable_4x", "noise_enable_8x", "dropout_delay_4x",
        "dropout_delay_8x", "level_rise_20db", "level_fall_20db", "level_rise_32db",
        "level_fall_32db", "level_rise_8x_20db", "level_fall_8x_20db", "level_drop_20db",
        "level_drop_8x_20db", "level_drop_model_20db", "fade_baseline_loops_off",
        "fe_init_in_hold_gain", "fe_init_in_hold_offset":
    run_rule_test(name);
    "drop_edge_4x", "drop_edge_8x", "level_drop_case": run_drop_test(name);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// a fade to 30 % from bit 3,000 to 9,000 stays off-track past the hold budget, so the
// front end mutes the flag. a drift hold can run into the off-track hold and each has its own
// budget, so no hold may outlast 2 x drift_hold_limit loop periods (2 x 32 x 16 cycles) and 8
// cycles, where an unmuted flag would hold the loops for the whole fade
task automatic test_offtrack_mute();
  nrc_stream_checker frames;
  logic [31:0] value;
  int unsigned held = 0;
  int unsigned longest = 0;
  int unsigned holds = 0;
  start_read_traffic("offtrack_mute", 0, 64);

  wait (u_afe.lines >= 2 * 3000);
  while (u_afe.lines < 2 * 8500) begin
    @(posedge clk);
    if (defect === 1'b1) begin
      if (held == 0) holds++;
      held++;
      if (held > longest) longest = held;
    end else begin
      held = 0;
    end
  end
  wait_channel_end();

  frames = check_stream();
  $display("offtrack_mute: %0d holds in the fade, the longest %0d cycles", holds, longest);
  if (holds == 0) fail("the fade never raised defect_o");
  if (longest > 2 * 32 * 16 + 8) fail("a hold in the fade outlasted the two hold budgets");
  read_beam("EVENT", value);
  if (!value[4]) fail("EVENT.defect_start not set by the fade");
  if (!value[5]) fail("EVENT.drift_disable not set by the muted off-track hold");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a beam with no signal from power-on is a dropout and keeps its reset codes. once the
// signal arrives its detector warms up again and the beam reads as it would from reset
task automatic test_late_signal();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  longint unsigned arrival;
  longint unsigned fall = 0;
  open_traces();
  power_on();
  configure_read(0, 64);

  // silence
  for (int i = 0; i < 4000; i++) begin
    @(posedge clk);
    if (gain_code !== 8'd128 || offset_code !== 8'd0) begin
      fail($sformatf(
           "codes %0d %0d during the silence, expected 128 0", gain_code, $signed(offset_code)));
      break;
    end
    if (i >= 100 && defect !== 1'b1) begin
      fail($sformatf("defect_o low %0d cycles into the silence", i));
      break;
    end
  end
  read_beam("STATUS", value);
  if (!value[6] || !value[7]) fail($sformatf("STATUS %h without defect and dropout", value));

  // signal. the detector restarts within 32 cycles of the first pair on adc_i, which comes
  // two registers after run rises, and no hold follows
  start_channel("read_4x");
  arrival = cycle;
  while (!u_afe.exhausted) begin
    @(posedge clk);
    if (defect === 1'b0 && fall == 0) fall = cycle;
    if (defect !== 1'b0 && cycle > arrival + 34) begin
      fail($sformatf("defect_o high %0d cycles after the signal arrived", cycle - arrival));
      break;
    end
  end
  wait_channel_end();
  $display("late_signal: defect_o fell %0d cycles after the signal arrived", fall - arrival);

  frames = check_stream();
  if (frames.truncated != 0 || frames.overflows != 0)
    fail("truncation or overflow with a free stream");
  meter = measure_ber(frames);
  check_read_end(frames, meter);
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// settings held while the beam runs are written with the beam disabled for the write
task automatic write_held(string name, logic [31:0] data);
  logic [31:0] ctrl;
  read_reg("CTRL", ctrl);
  write_reg("CTRL", ctrl & ~32'h0000_0100);
  write_reg(name, data);
  write_reg("CTRL", ctrl);
endtask

// a framer disabled in mid-frame closes the open frame with a truncated beat,
// and the framer searches again once it is enabled
task automatic test_framer_clear();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  int clear_beat;
  int after = 0;
  start_read_traffic("read_4x", 0, 64);

  wait (u_afe.lines >= 2 * (3 * 1024 + 1500));
  write_held("FRAME_CTRL", 32'h0443_2000);
  clear_beat = sink.beats.size();
  core_clocks(400);
  write_held("FRAME_CTRL", 32'h0443_2001);
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  if (frames.truncated != 1)
    fail($sformatf("%0d truncated frames, expected 1 from the clear", frames.truncated));
  foreach (frames.first_beat_of[f]) begin
    int beat = frames.first_beat_of[f];
    if (beat <= clear_beat) continue;
    after++;
    if (sink.beats[beat].user[2:1] != 2'b00)
      fail($sformatf("frame %0d after the clear has slip or unsynchronized set", f));
  end
  if (after == 0) fail("no frame after the framer was enabled again");
  if (meter.frames_aligned == 0) fail("no frame matched the transmitted bits");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// framer clears swept over every cycle of the 32-cycle beat period, so that one closes its
// frame in the cycle after a full beat, when the output queue pops the beat before it
task automatic test_framer_clear_sweep();
  nrc_stream_checker frames;
  int clears = 0;
  int seen;
  start_read_traffic("clear_sweep", 0, 32);
  while (sink.beats.size() < 40) @(posedge clk);

  for (int offset = 0; offset < 32; offset++) begin
    seen = sink.beats.size();
    while (sink.beats.size() == seen) @(posedge clk);
    core_clocks(offset);
    write_held("FRAME_CTRL", 32'h0443_2000);
    clears++;
    core_clocks(64);
    write_held("FRAME_CTRL", 32'h0443_2001);
    seen = sink.beats.size();
    while (sink.beats.size() < seen + 8) @(posedge clk);
  end
  wait_channel_end();

  frames = check_stream();
  if (frames.truncated != clears)
    fail($sformatf("%0d truncated frames after %0d clears", frames.truncated, clears));
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// the dropout of dropout_sync with a loss limit of one miss: the mark lost in the
// dropout must be excused, or sync is lost
task automatic test_dropout_loss_limit();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  start_read_traffic("dropout_sync", 0, 64);
  write_held("FRAME_CTRL", 32'h0143_2001);
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (defect_cycles == 0) fail("defect_o never rose");
  check_defect_run(frames, meter);
  if (frames.unsynced != 0) fail("unsynchronized frames with the miss excused");
endtask

// the inverted mark of frame 4 is missed just after the defect flag falls. Its miss is
// decided at mark start + L - 1 + W and excused by a defect bit in the last 2W + L steps,
// so a flag that ends within W bits of the mark start sits in the last two windows. The
// dropout ends 5 bits into the mark because the flag falls a few bits before the signal
// is back in full.
task automatic test_dropout_mark_end();
  localparam int Window = 7;
  localparam int MarkStart = 700 + 4 * 1024;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  longint last_erased = -1;
  longint last_defect;
  int guard_post;
  int marked = -1;
  open_traces();
  power_on();
  configure_read(0, 64);
  write_held("FRAME_CTRL", 32'h0173_2001);
  read_reg("SOVA", value);
  guard_post = int'(value[21:16]);
  start_channel("dropout_mark_end");
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (defect_cycles == 0) fail("defect_o never rose");
  check_defect_run(frames, meter);

  // where the defect flag ended, from the erasures and the guard after it
  foreach (meter.erased_position[i])
    if (meter.erased_position[i] < MarkStart + 200 && meter.erased_position[i] > last_erased)
      last_erased = meter.erased_position[i];
  last_defect = last_erased - guard_post;
  $display("dropout_mark_end: last defect bit %0d, mark at bit %0d", last_defect, MarkStart);
  if (last_erased < 0) fail("no erased bit before the damaged mark");
  else if (last_defect < MarkStart - Window || last_defect > MarkStart + Window - 1)
    fail($sformatf(
         "the defect ended at bit %0d, outside bits %0d to %0d, so the miss is not near the end of its excused span",
         last_defect,
         MarkStart - Window,
         MarkStart + Window - 1
         ));

  // the flywheel frame at the damaged mark and the frame after it, unflagged
  foreach (meter.frame_position[f]) if (meter.frame_position[f] == MarkStart) marked = f;
  if (marked < 0) fail("no frame starts at the damaged mark");
  else if (marked + 1 >= meter.frame_position.size() || meter.frame_position[marked+1] != MarkStart + 1024)
    fail("the frame after the damaged mark is not one frame length later");
  if (frames.slips != 0 || frames.unsynced != 0 || frames.truncated != 0)
    fail("slip, unsynchronized or truncated frames with the miss excused");
  read_beam("CNT_SYNC_MISSED", value);
  if (value != 1) fail($sformatf("CNT_SYNC_MISSED %0d, expected the damaged mark alone", value));
  read_beam("CNT_SLIPS", value);
  if (value != 0) fail($sformatf("CNT_SLIPS %0d", value));
  read_beam("STATUS", value);
  if (value[5:4] != 2'd1) fail($sformatf("sync state %0d at the end, expected locked", value[5:4]));
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a centre step of 20 for 200 bits leaves the centre window and comes back, so the
// centre flag is set and cleared through its hysteresis
task automatic test_centre_step();
  nrc_stream_checker frames;
  logic [31:0] value;
  start_read_traffic("centre_step", 0, 64);
  wait_channel_end();
  frames = check_stream();
  $display("centre_step: defect_o high for %0d cycles", defect_cycles);
  if (defect_cycles == 0) fail("the centre step never raised defect_o");
  read_beam("EVENT", value);
  if (!value[4]) fail("EVENT.defect_start not set by the centre step");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a 1,000-bit dropout from bit 3,684 whose level sits 10 below the centre, so the peak
// tracker follows samples that are all negative; defect_o must hold from the end of the
// detection delay to the end of the dropout
task automatic test_dropout_low_centre();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  int unsigned low = 0;
  start_read_traffic("dropout_low_centre", 0, 64);
  wait (u_afe.lines >= 2 * (3684 + 100));
  while (u_afe.lines < 2 * (4684 - 50)) begin
    @(posedge clk);
    if (defect !== 1'b1) low++;
  end
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (low != 0) fail($sformatf("defect_o low for %0d cycles inside the dropout", low));
  check_defect_run(frames, meter);
endtask

// The case file scales the signal to zero over the whole record and keeps the noise, at 10 dB
// below the nominal signal so that the short level stays above the no-signal level and the
// beam is not held as silent. Only a flush returns the timing loop to PULL_IN, and none is made
// here, so a lock declared at any time would still read on STATUS at the end.
longint unsigned unheld_cycles;
bit unheld_counting;

always @(posedge clk) begin
  if (unheld_counting && afe_run && !u_afe.exhausted && defect === 1'b0) unheld_cycles++;
end

task automatic test_noise_only(bit mode);
  logic [31:0] status;
  logic [31:0] value;
  logic [19:0] last_freq = '0;
  int unsigned polls = 0;
  int unsigned freq_changes = 0;
  bit lock_seen = 1'b0;
  bit sync_seen = 1'b0;
  int unsigned cycles_per_bit = mode ? 4 : 2;
  unheld_cycles = 0;
  unheld_counting = 1'b1;
  max_cycles = 64'(cycles_per_bit) * 44000 + 20000;
  start_read_traffic(mode ? "noise_only_8x" : "noise_only", mode, 64);

  // poll lock, sync state and frequency while the noise lasts
  while (!u_afe.exhausted) begin
    core_clocks(1000);
    read_beam("STATUS", status);
    read_beam("FREQ", value);
    polls++;
    if ((status[2] || status[3]) && !lock_seen) begin
      lock_seen = 1'b1;
      fail($sformatf("STATUS %h: lock on noise at input line %0d", status, u_afe.lines));
    end
    if (status[5:4] != 2'd0 && !sync_seen) begin
      sync_seen = 1'b1;
      fail($sformatf(
           "STATUS %h: sync state %0d on noise at input line %0d", status, status[5:4], u_afe.lines
           ));
    end
    if (value[19:0] != last_freq) freq_changes++;
    last_freq = value[19:0];
  end
  core_clocks(600);
  unheld_counting = 1'b0;

  // the loop must have run on the noise, not sat in a hold (FREQ can stay at its limit)
  $display(
      "noise_only: %0d input lines, %0d without defect_o, FREQ changed at %0d of %0d polls, last %h",
      u_afe.lines, unheld_cycles, freq_changes, polls, last_freq);
  if (unheld_cycles < cycles_per_bit * 40000)
    fail($sformatf("defect_o low for %0d cycles, under 40,000 bits", unheld_cycles));
  if (freq_changes == 0) fail("FREQ never moved, so the frequency detector did not run");

  // no lock and no sync at the end
  read_beam("STATUS", status);
  if (status[3:2] != 2'b00) fail($sformatf("STATUS %h: lock bits set after the noise", status));
  if (status[5:4] != 2'd0) fail($sformatf("STATUS %h: sync state left search", status));
  read_beam("CNT_SYNC_FOUND", value);
  if (value != 0) fail($sformatf("CNT_SYNC_FOUND reads %0d on noise", value));
  read_beam("EVENT", value);
  if (value[3:1] != 3'b000) fail($sformatf("EVENT %h: sync events on noise", value));
  if (sink.beats.size() != 0)
    fail($sformatf("%0d beats on the stream from noise", sink.beats.size()));
endtask

`include "nrc_tb_reset_tests.svh"
`include "nrc_tb_idle_tests.svh"
`include "nrc_tb_audit.svh"
`include "nrc_tb_quiet.svh"
`include "nrc_tb_qmon_tests.svh"
`include "nrc_tb_fade.svh"
`include "nrc_tb_limits.svh"
`include "nrc_tb_acq20.svh"
`include "nrc_tb_stress.svh"
`include "nrc_tb_fade2.svh"
`include "nrc_tb_lock_loss.svh"
`include "nrc_tb_rules.svh"
`include "nrc_tb_drop.svh"
