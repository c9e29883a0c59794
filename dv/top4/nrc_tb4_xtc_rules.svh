// included in tb_nrc_rdc4 after nrc_tb4_xtc.svh

localparam logic [31:0] XtcRulesCtrl = XtcCtrlReset | 32'h3;
localparam logic [31:0] XtcRulesCtrlSlow = 32'h0012_0503;
localparam real XtcRulesDepth = 0.1;

// bits of XTC_STATUS
localparam int XtcPresentLower = 0;
localparam int XtcPresentUpper = 1;
localparam int XtcClearLower = 4;
localparam int XtcClearUpper = 5;

typedef logic signed [15:0] xtc_bank_t[XtcTaps];

// cycle of the last executed write
longint unsigned xtc_write_cycle;

always @(posedge clk) begin
  if (rst_n === 1'b1 && u_dut.u_core.u_regbank.access_i === 1'b1 &&
      u_dut.u_core.u_regbank.write_i === 1'b1)
    xtc_write_cycle = cycle;
end

task automatic xtc_read_bank(int beam, int neighbour, output xtc_bank_t taps);
  for (int m = 0; m < XtcTaps; m++) begin
    logic [15:0] tap;
    xtc_read_tap(beam, neighbour, m, tap);
    taps[m] = tap;
  end
endtask

function automatic bit xtc_same(xtc_bank_t a, xtc_bank_t b);
  for (int m = 0; m < XtcTaps; m++) if (a[m] !== b[m]) return 1'b0;
  return 1'b1;
endfunction

function automatic bit xtc_zero(xtc_bank_t a);
  for (int m = 0; m < XtcTaps; m++) if (a[m] !== 16'sd0) return 1'b0;
  return 1'b1;
endfunction

function automatic string xtc_text(xtc_bank_t a);
  return $sformatf("%0d %0d %0d %0d %0d", a[0], a[1], a[2], a[3], a[4]);
endfunction

task automatic xtc_expect_frozen(string what, xtc_bank_t first, xtc_bank_t later);
  $display("%s: %s, then %s", what, xtc_text(first), xtc_text(later));
  if (!xtc_same(first, later))
    fail($sformatf("%s: taps moved from %s to %s", what, xtc_text(first), xtc_text(later)));
endtask

task automatic xtc_expect_moving(string what, xtc_bank_t first, xtc_bank_t later);
  $display("%s: %s, then %s", what, xtc_text(first), xtc_text(later));
  if (xtc_same(first, later)) fail($sformatf("%s: taps stayed at %s", what, xtc_text(first)));
endtask

task automatic xtc_expect_status(int beam, int bit_index, bit level, string what);
  logic [31:0] status;
  bus.read_ok(xtc_addr(beam, XtcStatus), status);
  if (status[bit_index] !== level)
    fail($sformatf("beam %0d XTC_STATUS %h, %s should be %0d", beam, status, what, level));
endtask

// first cycle at the level, sampled at the clock edge as the traces are
task automatic xtc_wait_defect(int beam, bit level, int unsigned limit, output bit reached,
                               output longint unsigned seen);
  longint unsigned start = cycle;
  reached = 1'b0;
  while (!reached && cycle - start < limit) begin
    @(posedge clk);
    seen = cycle;
    reached = (defect[beam] === 1'b1) == level;
  end
endtask

task automatic xtc_wait_phase_lock(int beam, int unsigned limit);
  bit reached;
  wait_status(beam, 3, 1'b1, limit, reached);
  if (!reached) fail($sformatf("beam %0d: no phase lock within %0d cycles", beam, limit));
endtask

// every beam at 4x or 8x with the designed bank, aligned skews and the given canceller control
task automatic xtc_rules_configure(string case_name, bit mode, logic [31:0] ctrl);
  logic [31:0] status;
  logic [31:0] build;
  frame_beats = 32;
  write_reg("CTRL", 32'(mode));
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  xtc_load_bank(case_name);
  for (int b = 0; b < Beams; b++) begin
    write_beam(b, "EVENT_EN", 32'h3F);
    write_beam(b, "PEQ_SWAP", 32'h0000_0801);
    bus.write_ok(xtc_addr(b, XtcSkew), 32'h0);
    bus.write_ok(xtc_addr(b, XtcCtrl), ctrl);
  end
  for (int b = 0; b < Beams; b++) do read_beam(b, "STATUS", status); while (status[14]);
  read_reg("BUILD", build);
  if (build[15:8] != 8'(XtcDetectLatency))
    fail($sformatf("BUILD.detect_latency %0d, expected %0d", build[15:8], XtcDetectLatency));
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
endtask

task automatic xtc_rules_start(string case_name, bit mode = 1'b0, logic [31:0] ctrl = XtcRulesCtrl);
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_rules_configure(case_name, mode, ctrl);
  xtc_start_tracks(case_name);
endtask

// xtc_neighbour_dropout
task automatic test_xtc_neighbour_dropout();
  xtc_bank_t upper_first;
  xtc_bank_t upper_later;
  xtc_bank_t lower_first;
  xtc_bank_t lower_later;
  xtc_bank_t other_first;
  xtc_bank_t other_later;
  bit reached;
  longint unsigned seen;
  xtc_rules_start("top4_xtc_rules");
  xtc_wait_bits(6000);

  afe_scale(2, XtcRulesDepth);
  xtc_wait_defect(2, 1'b1, 400, reached, seen);
  if (!reached) fail("beam 2: no defect within 400 cycles of the dropout");
  for (int b = 0; b < Beams; b++)
    if (b != 2 && defect[b] !== 1'b0) fail($sformatf("beam %0d flags a defect of beam 2", b));

  // frozen taps, references still present
  core_clocks(300);
  xtc_expect_status(1, XtcPresentUpper, 1'b1, "present_upper");
  xtc_expect_status(3, XtcPresentLower, 1'b1, "present_lower");
  xtc_read_bank(1, 1, upper_first);
  xtc_read_bank(3, 0, lower_first);
  xtc_read_bank(1, 0, other_first);
  core_clocks(1200);
  xtc_read_bank(1, 1, upper_later);
  xtc_read_bank(3, 0, lower_later);
  xtc_read_bank(1, 0, other_later);
  if (defect[2] !== 1'b1) fail("beam 2: the defect ended before the last read");
  xtc_expect_frozen("beam 1 taps of beam 2 in its dropout", upper_first, upper_later);
  xtc_expect_frozen("beam 3 taps of beam 2 in its dropout", lower_first, lower_later);
  xtc_expect_moving("beam 1 taps of beam 0 in the dropout of beam 2", other_first, other_later);
  if (xtc_zero(upper_later) || xtc_zero(lower_later))
    fail("the taps held for beam 2 were cleared by its dropout");

  // learning again after the signal returns
  afe_scale(2, 1.0);
  xtc_wait_defect(2, 1'b0, 4000, reached, seen);
  if (!reached) fail("beam 2: defect still set 4,000 cycles after the signal returned");
  xtc_wait_bits(1500);
  xtc_read_bank(1, 1, upper_first);
  xtc_read_bank(3, 0, lower_first);
  xtc_expect_moving("beam 1 taps of beam 2 after its dropout", upper_later, upper_first);
  xtc_expect_moving("beam 3 taps of beam 2 after its dropout", lower_later, lower_first);
  xtc_finish(4'b1011);
endtask

// xtc_own_dropout. A tap write loads both snapshots, so a defect that rises within 128 cycles
// of the writes must restore exactly the written values.
task automatic test_xtc_own_dropout();
  xtc_bank_t start_taps[2];
  xtc_bank_t held_first[2];
  xtc_bank_t held_later[2];
  xtc_bank_t after[2];
  logic [15:0] written[2];
  longint unsigned first_write;
  longint unsigned rise;
  longint unsigned seen;
  bit reached;
  xtc_rules_start("top4_xtc_rules");
  xtc_wait_bits(6000);
  for (int j = 0; j < 2; j++) xtc_read_bank(1, j, start_taps[j]);

  written[0] = 16'(start_taps[0][XtcCentre] + 16'sh0300);
  written[1] = 16'(start_taps[1][XtcCentre] - 16'sh0300);
  bus.write_ok(xtc_tap_addr(1, 0, XtcCentre), 32'(written[0]));
  first_write = xtc_write_cycle;
  bus.write_ok(xtc_tap_addr(1, 1, XtcCentre), 32'(written[1]));
  afe_scale(1, XtcRulesDepth);
  xtc_wait_defect(1, 1'b1, 400, reached, rise);
  if (!reached) fail("beam 1: no defect within 400 cycles of the dropout");
  $display("beam 1: taps %0d and %0d written from cycle %0d, defect from cycle %0d",
           $signed(written[0]), $signed(written[1]), first_write, rise);

  core_clocks(100);
  for (int j = 0; j < 2; j++) xtc_read_bank(1, j, held_first[j]);
  core_clocks(800);
  for (int j = 0; j < 2; j++) xtc_read_bank(1, j, held_later[j]);
  if (defect[1] !== 1'b1) fail("beam 1: the defect ended before the last read");
  for (int j = 0; j < 2; j++) begin
    xtc_expect_frozen($sformatf("beam 1 taps of neighbour %0d in its dropout", j), held_first[j],
                      held_later[j]);
    if (rise - first_write > 128)
      fail($sformatf("beam 1: defect rose %0d cycles after the write", rise - first_write));
    else if (held_first[j][XtcCentre] !== written[j])
      fail($sformatf(
           "beam 1 XTC_TAP[%0d][%0d] holds %0d in the dropout, the written snapshot is %0d",
           j,
           XtcCentre,
           held_first[j][XtcCentre],
           $signed(
               written[j]
           )
           ));
  end

  // adapting again after the hold
  afe_scale(1, 1.0);
  xtc_wait_defect(1, 1'b0, 4000, reached, seen);
  if (!reached) fail("beam 1: defect still set 4,000 cycles after the signal returned");
  xtc_wait_bits(1500);
  for (int j = 0; j < 2; j++) begin
    xtc_read_bank(1, j, after[j]);
    xtc_expect_moving($sformatf("beam 1 taps of neighbour %0d after its dropout", j), held_later[j],
                      after[j]);
  end
  xtc_finish(4'b1101);
endtask

// xtc_neighbour_enable
task automatic test_xtc_neighbour_enable();
  xtc_bank_t upper_first;
  xtc_bank_t upper_later;
  xtc_bank_t lower_first;
  xtc_bank_t lower_later;
  xtc_bank_t other_first;
  xtc_bank_t other_later;
  xtc_bank_t kept_first  [2];
  xtc_bank_t kept_later  [2];
  xtc_rules_start("top4_xtc_rules");
  xtc_wait_bits(6000);

  write_reg("CTRL", 32'h0000_0B00);
  core_clocks(200);
  xtc_expect_status(1, XtcPresentUpper, 1'b0, "present_upper");
  xtc_expect_status(1, XtcPresentLower, 1'b1, "present_lower");
  xtc_expect_status(3, XtcPresentLower, 1'b0, "present_lower");
  xtc_read_bank(1, 1, upper_first);
  xtc_read_bank(3, 0, lower_first);
  xtc_read_bank(1, 0, other_first);
  for (int j = 0; j < 2; j++) xtc_read_bank(2, j, kept_first[j]);
  core_clocks(1500);
  xtc_read_bank(1, 1, upper_later);
  xtc_read_bank(3, 0, lower_later);
  xtc_read_bank(1, 0, other_later);
  for (int j = 0; j < 2; j++) xtc_read_bank(2, j, kept_later[j]);
  xtc_expect_frozen("beam 1 taps of disabled beam 2", upper_first, upper_later);
  xtc_expect_frozen("beam 3 taps of disabled beam 2", lower_first, lower_later);
  xtc_expect_moving("beam 1 taps of beam 0 while beam 2 is disabled", other_first, other_later);
  for (int j = 0; j < 2; j++) begin
    xtc_expect_frozen($sformatf("disabled beam 2 taps of neighbour %0d", j), kept_first[j],
                      kept_later[j]);
    if (xtc_zero(kept_later[j]))
      fail($sformatf("disabled beam 2 lost its taps of neighbour %0d", j));
  end
  xtc_expect_status(1, XtcPresentUpper, 1'b0, "present_upper");

  // rejoined
  write_reg("CTRL", 32'h0000_0F00);
  xtc_wait_phase_lock(2, 8000);
  xtc_expect_status(1, XtcPresentUpper, 1'b1, "present_upper");
  xtc_expect_status(3, XtcPresentLower, 1'b1, "present_lower");
  xtc_wait_bits(2000);
  xtc_read_bank(1, 1, upper_first);
  xtc_read_bank(3, 0, lower_first);
  xtc_expect_moving("beam 1 taps of beam 2 after its enable", upper_later, upper_first);
  xtc_expect_moving("beam 3 taps of beam 2 after its enable", lower_later, lower_first);
  xtc_finish(4'b1011);
endtask

// swap of beam 2 with the bank it runs, in the requested mode
task automatic xtc_swap_beam2(bit mode);
  logic [31:0] status;
  xtc_bank_t taps;
  int polls = 0;
  write_reg("CTRL", 32'h0000_0F00 | 32'(mode));
  write_beam(2, "PEQ_SWAP", 32'h0000_0801);

  // cleared while the settling hold of beam 2 lasts
  do begin
    bus.read_ok(xtc_addr(1, XtcStatus), status);
    polls++;
  end while (!status[XtcClearUpper] && polls < 20);
  if (!status[XtcClearUpper]) fail("beam 1: clear_upper never set after the swap of beam 2");
  xtc_expect_status(3, XtcClearLower, 1'b1, "clear_lower");
  xtc_read_bank(1, 1, taps);
  if (!xtc_zero(taps)) fail($sformatf("beam 1 taps of beam 2 in its swap: %s", xtc_text(taps)));
  xtc_read_bank(3, 0, taps);
  if (!xtc_zero(taps)) fail($sformatf("beam 3 taps of beam 2 in its swap: %s", xtc_text(taps)));
  do read_beam(2, "STATUS", status); while (status[14]);
  if (status[12] !== mode) fail($sformatf("beam 2 STATUS %h after the swap", status));

  // the settling hold ends
  polls = 0;
  do begin
    bus.read_ok(xtc_addr(1, XtcStatus), status);
    polls++;
  end while (status[XtcClearUpper] && polls < 200);
  if (status[XtcClearUpper]) fail("beam 1: clear_upper still set after the settling hold");
endtask

// xtc_neighbour_mode
task automatic test_xtc_neighbour_mode();
  xtc_bank_t taps;
  xtc_bank_t other_first;
  xtc_bank_t other_later;
  xtc_bank_t kept_first[2];
  xtc_bank_t kept_later[2];
  logic [31:0] code;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_rules_configure("top4_xtc_rules_long", 1'b0, XtcRulesCtrl);

  // a settling hold long enough to be seen over the bus
  write_reg("PEQ_CFG", 32'h03FF_0018);
  xtc_start_tracks("top4_xtc_rules_long");
  xtc_wait_bits(6000);
  for (int k = 0; k < 33; k++) begin
    read_beam(2, "PEQ_ACTIVE", code, k);
    write_beam(2, "PEQ_SHADOW", code, k);
  end

  xtc_swap_beam2(1'b1);
  write_reg("CTRL", 32'h0000_0F00);
  xtc_wait_bits(300);
  xtc_expect_status(1, XtcPresentUpper, 1'b0, "present_upper");
  xtc_expect_status(3, XtcPresentLower, 1'b0, "present_lower");
  xtc_expect_status(2, XtcPresentLower, 1'b0, "present_lower");
  xtc_expect_status(2, XtcPresentUpper, 1'b0, "present_upper");
  xtc_read_bank(1, 0, other_first);
  for (int j = 0; j < 2; j++) xtc_read_bank(2, j, kept_first[j]);
  xtc_wait_bits(1500);
  xtc_read_bank(1, 1, taps);
  if (!xtc_zero(taps)) fail($sformatf("beam 1 taps of beam 2 at 8x: %s", xtc_text(taps)));
  xtc_read_bank(3, 0, taps);
  if (!xtc_zero(taps)) fail($sformatf("beam 3 taps of beam 2 at 8x: %s", xtc_text(taps)));
  xtc_read_bank(1, 0, other_later);
  xtc_expect_moving("beam 1 taps of beam 0 while beam 2 runs at 8x", other_first, other_later);
  for (int j = 0; j < 2; j++) begin
    xtc_read_bank(2, j, kept_later[j]);
    xtc_expect_frozen($sformatf("beam 2 at 8x, taps of neighbour %0d", j), kept_first[j],
                      kept_later[j]);
    if (xtc_zero(kept_later[j])) fail($sformatf("beam 2 lost its taps of neighbour %0d", j));
  end

  // back to 4x, the taps learn again from zero
  xtc_swap_beam2(1'b0);
  xtc_wait_phase_lock(2, 8000);
  xtc_expect_status(1, XtcPresentUpper, 1'b1, "present_upper");
  xtc_expect_status(3, XtcPresentLower, 1'b1, "present_lower");
  xtc_wait_bits(4000);
  xtc_read_bank(1, 1, taps);
  if (xtc_zero(taps)) fail("beam 1 taps of beam 2 still zero 4,000 bits after its return to 4x");
  xtc_read_bank(3, 0, taps);
  if (xtc_zero(taps)) fail("beam 3 taps of beam 2 still zero 4,000 bits after its return to 4x");
  xtc_finish(4'b1011);
endtask

// the canceller registers of every beam at their reset values
task automatic xtc_expect_reset_values();
  logic [31:0] value;
  xtc_taps_t taps;
  for (int b = 0; b < Beams; b++) begin
    bus.read_ok(xtc_addr(b, XtcCtrl), value);
    if (value !== XtcCtrlReset) fail($sformatf("beam %0d XTC_CTRL %h after core reset", b, value));
    bus.read_ok(xtc_addr(b, XtcSkew), value);
    if (value !== 32'h0) fail($sformatf("beam %0d XTC_SKEW %h after core reset", b, value));
    bus.read_ok(xtc_addr(b, XtcStatus), value);
    if (value !== 32'h0) fail($sformatf("beam %0d XTC_STATUS %h after core reset", b, value));
  end
  xtc_read_all(taps);
  for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++)
      for (int m = 0; m < XtcTaps; m++)
        if (taps[b][j][m] !== 16'sd0)
          fail($sformatf("beam %0d XTC_TAP[%0d][%0d] %0d after core reset", b, j, m, taps[b][j][m]
               ));
endtask

task automatic xtc_expect_learned(string when);
  xtc_taps_t taps;
  xtc_read_all(taps);
  for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++) begin
      bit moved = 1'b0;
      if (!xtc_has_neighbour(b, j)) continue;
      for (int m = 0; m < XtcTaps; m++) if (taps[b][j][m] !== 16'sd0) moved = 1'b1;
      if (!moved) fail($sformatf("%s: beam %0d taps of neighbour %0d all zero", when, b, j));
    end
endtask

// xtc_reset_core. The replay cannot run through a core reset, so the traces up to it are
// compared while the core is held and new ones start from the reset state.
task automatic test_xtc_reset_core();
  int first_after[Beams];
  logic [31:0] value;
  apb_status_e status;
  xtc_rules_start("top4_xtc_rules_long", 1'b0, XtcRulesCtrlSlow);
  xtc_wait_bits(5000);
  xtc_expect_learned("before the core reset");

  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b0;
  core_clocks(20);
  bus.read(xtc_addr(1, XtcCtrl), value, status);
  if (status != APB_SLVERR || value !== '0)
    fail($sformatf("XTC_CTRL read in core reset ended %s with %h", status.name(), value));
  bittrue_compare();
  xtc_compare_taps();
  open_traces();
  xtc_open_taps();
  for (int b = 0; b < Beams; b++) first_after[b] = sink[b].beats.size();

  // the read meets the release and is either executed or refused
  @(posedge pclk);
  fork
    #($urandom_range(ClkPeriod - 1)) rst_n = 1'b1;
    bus.read(xtc_addr(1, XtcCtrl), value, status);
  join
  $display("xtc_reset_core: XTC_CTRL read at core reset release ended %s with %h", status.name(),
           value);
  if (!(status == APB_OKAY && value === XtcCtrlReset) && !(status == APB_SLVERR && value === '0))
    fail($sformatf("XTC_CTRL read at core reset release ended %s with %h", status.name(), value));
  #(8 * ClkPeriod + 4 * pclk_period);
  xtc_expect_reset_values();

  // every canceller learns again from zero taps
  xtc_rules_configure("top4_xtc_rules_long", 1'b0, XtcRulesCtrlSlow);
  xtc_wait_bits(6000);
  xtc_expect_learned("6,000 bits after the core reset");
  wait_beams_end('0);
  for (int b = 0; b < Beams; b++) begin
    nrc_stream_checker frames = new(frame_beats);
    nrc_ber_meter meter;
    frames.check(sink[b].beats, first_after[b]);
    if (frames.failures != 0) fail($sformatf("beam %0d: frame format failures", b));
    if (frames.truncated != 0 || frames.overflows != 0)
      fail($sformatf("beam %0d: truncation or overflow after the reset", b));
    meter = measure_against(b, b, frames);
    $display("beam %0d after the reset: %0d full frames, %0d match its source, %0d do not", b,
             frames.full_frames, meter.frames_aligned, meter.frames_unaligned);
    if (meter.frames_aligned < 4 || meter.frames_unaligned > 1)
      fail($sformatf("beam %0d: frames after the reset do not match its source", b));
    if (grid_breaks(b, frames, meter) != 0)
      fail($sformatf("beam %0d: frames left the sync grid after the reset", b));
  end
  bittrue_compare();
  xtc_compare_taps();
endtask

// writes of two XTC_CTRL values to beam 3 until the bus reset stops them
task automatic xtc_ctrl_traffic(logic [31:0] first, logic [31:0] second);
  apb_status_e status;
  bit toggle = 1'b0;
  traffic_done = 1'b0;
  while (!traffic_stop) begin
    if (!presetn) begin
      wait (presetn || traffic_stop);
      continue;
    end
    bus.write(xtc_addr(3, XtcCtrl), toggle ? second : first, status);
    toggle = !toggle;
  end
  traffic_done = 1'b1;
endtask

// xtc_reset_bus
task automatic test_xtc_reset_bus();
  xtc_taps_t first;
  xtc_taps_t later;
  logic [31:0] value;
  logic [15:0] tap;
  apb_status_e status;
  xtc_rules_start("top4_xtc_rules");
  xtc_wait_bits(5000);

  traffic_stop = 1'b0;
  fork
    xtc_ctrl_traffic(XtcRulesCtrl, XtcRulesCtrlSlow);
  join_none
  bus_clocks($urandom_range(6));
  xtc_read_cycles.delete();
  bus_reset_read(xtc_tap_addr(1, 1, XtcCentre), value, status);
  tap = value[15:0];
  $display("xtc_reset_bus: tap read at bus reset release ended %s with %h", status.name(), value);
  if (status != APB_OKAY || value[31:16] !== 16'h0)
    fail($sformatf("tap read at bus reset release ended %s with %h", status.name(), value));
  else if (xtc_read_cycles.size() != 1)
    fail($sformatf("tap read at bus reset release: %0d executed reads", xtc_read_cycles.size()));
  else $fdisplay(xtc_taps_trace, "%0d 1 1 %0d %04h", xtc_read_cycles[0], XtcCentre, tap);
  if (tap === 16'h0) fail("beam 1 tap read at bus reset release is zero");

  // settings kept, a write in flight on beam 3 taken whole or not at all
  for (int b = 0; b < Beams; b++) begin
    bus.read_ok(xtc_addr(b, XtcCtrl), value);
    if (value !== XtcRulesCtrl && !(b == 3 && value === XtcRulesCtrlSlow))
      fail($sformatf("beam %0d XTC_CTRL %h after a bus reset alone", b, value));
    bus.read_ok(xtc_addr(b, XtcSkew), value);
    if (value !== 32'h0) fail($sformatf("beam %0d XTC_SKEW %h after a bus reset alone", b, value));
    bus.read_ok(xtc_addr(b, XtcStatus), value);
    if (value !== {30'h0, xtc_has_neighbour(b, 1), xtc_has_neighbour(b, 0)})
      fail($sformatf("beam %0d XTC_STATUS %h after a bus reset alone", b, value));
  end

  xtc_read_all(first);
  xtc_wait_bits(1500);
  xtc_read_all(later);
  for (int b = 0; b < Beams; b++)
    for (int j = 0; j < 2; j++) begin
      xtc_bank_t a;
      xtc_bank_t c;
      if (!xtc_has_neighbour(b, j)) continue;
      a = first[b][j];
      c = later[b][j];
      xtc_expect_moving($sformatf("beam %0d taps of neighbour %0d after the bus reset", b, j), a,
                        c);
    end
  xtc_finish('1);
endtask

// xtc_detect_latency_4x and _8x
task automatic test_xtc_detect_latency(bit mode);
  logic [31:0] build;
  nrc_tb4_probe_pkg::clear_latency();
  xtc_rules_start(mode ? "top4_xtc_rules_8x" : "top4_xtc_rules", mode);
  read_reg("BUILD", build);
  xtc_wait_bits(mode ? 3000 : 6000);
  xtc_expect_learned("with the latency probes");
  xtc_finish('1);
  for (int b = 0; b < Beams; b++) begin
    int low = nrc_tb4_probe_pkg::detect_latency_min[b];
    int high = nrc_tb4_probe_pkg::detect_latency_max[b];
    $display(
        "beam %0d detect_latency: mode %0dx, %0d bits, L from %0d to %0d strobes, BUILD says %0d",
        b, mode ? 8 : 4, nrc_tb4_probe_pkg::detect_bits[b], low, high, build[15:8]);
    if (nrc_tb4_probe_pkg::detect_bits[b] < 1000)
      fail($sformatf("beam %0d: %0d detected bits observed", b, nrc_tb4_probe_pkg::detect_bits[b]));
    if (nrc_tb4_probe_pkg::detect_orphans[b] != 0)
      fail($sformatf(
           "beam %0d: %0d bits left with no post-equalized strobe 3 cycles before them",
           b,
           nrc_tb4_probe_pkg::detect_orphans[b]
           ));
    if (low != high) fail($sformatf("beam %0d: detection latency is not constant", b));
    if (high != int'(build[15:8]))
      fail($sformatf("beam %0d: detection latency differs from BUILD.detect_latency", b));
    if (high > 96) fail($sformatf("beam %0d: detection latency above 96 strobes", b));
  end
endtask
