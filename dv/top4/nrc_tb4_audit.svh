// included in tb_nrc_rdc4 after nrc_tb4_xtc_rules.svh

localparam logic [31:0] AuditFrozenCtrl = XtcCtrlReset | 32'h1;
localparam logic [31:0] AuditRaceCtrl = 32'h0013_0700;

function automatic logic [31:0] writable_bits(string name);
  reg_desc_t entries[$];
  register_table(entries);
  foreach (entries[i]) if (entries[i].name == name) return entries[i].writable;
  $fatal(1, "register %s is not in the testbench register table", name);
  return '0;
endfunction

localparam int AuditSlots = 2 * XtcTaps;
localparam int AuditTrials = 40;

// restore edges of beam 1 and tap writes that land on them
int unsigned audit_restores;
int unsigned audit_collisions;
int audit_collision_slot;
logic audit_hold_q;

initial begin
  audit_restores = 0;
  audit_collisions = 0;
  audit_collision_slot = -1;
  audit_hold_q = 1'b0;
end

always @(posedge clk) begin
  logic defect_now;
  logic write_now;
  nrc_pkg::xtc_tap_write_t write;
  defect_now = u_dut.u_core.g_beam[1].u_beam.g_xtc.u_xtc.hold_i.defect === 1'b1;
  write = u_dut.u_core.g_beam[1].u_beam.g_xtc.u_xtc.tap_write_i;
  write_now = write.write === 1'b1;
  if (rst_n !== 1'b1) audit_hold_q <= 1'b0;
  else begin
    if (defect_now && !audit_hold_q) begin
      audit_restores++;
      if (write_now) begin
        audit_collisions++;
        audit_collision_slot = XtcTaps * int'(write.neighbour) + int'(write.index);
        $display("audit: tap write of slot %0d at the restore edge of cycle %0d",
                 audit_collision_slot, cycle);
      end
    end
    audit_hold_q <= defect_now;
  end
end

// Consecutive writes to one tap never repeat a value, so a restore that won over a write
// would leave the value of the write before it.
function automatic logic [15:0] audit_value(int unsigned count);
  return 16'(int'((count * 53) % 1024) - 512);
endfunction

logic [15:0] audit_written[AuditSlots];
int unsigned audit_writes;
bit audit_writer_stop;
bit audit_writer_done;

// writes round the ten taps of beam 1, back to back, until told to stop
task automatic audit_writer();
  apb_status_e status;
  audit_writer_done = 1'b0;
  while (!audit_writer_stop) begin
    int slot = int'(audit_writes % AuditSlots);
    logic [15:0] value = audit_value(audit_writes);
    bus.write(xtc_tap_addr(1, slot / XtcTaps, slot % XtcTaps), 32'(value), status);
    if (status != APB_OKAY) fail($sformatf("tap write of slot %0d ended %s", slot, status.name()));
    else audit_written[slot] = value;
    audit_writes++;
  end
  audit_writer_done = 1'b1;
endtask

task automatic audit_expect_written(string when);
  for (int slot = 0; slot < AuditSlots; slot++) begin
    logic [15:0] tap;
    xtc_read_tap(1, slot / XtcTaps, slot % XtcTaps, tap);
    if (tap !== audit_written[slot])
      fail($sformatf(
           "%s: beam 1 XTC_TAP[%0d][%0d] reads %0d, last written %0d",
           when,
           slot / XtcTaps,
           slot % XtcTaps,
           $signed(
               tap
           ),
           $signed(
               audit_written[slot]
           )
           ));
  end
endtask

// audit_tap_restore. With adapt off a tap only moves on writes and restores, and a write
// loads both snapshots, so every tap of beam 1 must read its last written value, also when a
// write lands on the edge of a restore. Writes are at least 8 core cycles apart, so about one
// dropout in ten gives such a write, and the taps are read after each of those.
task automatic test_audit_tap_restore();
  bit reached;
  longint unsigned seen;
  int trial = 0;
  xtc_rules_start("top4_audit_restore", 1'b0, AuditFrozenCtrl);
  audit_writes = 0;
  for (int slot = 0; slot < AuditSlots; slot++) begin
    audit_written[slot] = audit_value(audit_writes);
    bus.write_ok(xtc_tap_addr(1, slot / XtcTaps, slot % XtcTaps), 32'(audit_written[slot]));
    audit_writes++;
  end
  xtc_wait_bits(1000);
  audit_expect_written("before the dropouts");

  while (trial < AuditTrials && audit_collisions == 0) begin
    int unsigned restores_before = audit_restores;
    int unsigned collisions_before = audit_collisions;
    longint unsigned start;
    longint unsigned restored;

    // writes running across the rise of the defect hold
    audit_writer_stop = 1'b0;
    fork
      audit_writer();
    join_none
    core_clocks(20 + trial % 11);
    afe_scale(1, XtcRulesDepth);
    start = cycle;
    while (audit_restores == restores_before && cycle - start < 800) core_clocks(1);
    restored = cycle;
    core_clocks(30);
    audit_writer_stop = 1'b1;
    wait (audit_writer_done);
    if (audit_restores == restores_before)
      fail($sformatf("trial %0d: no restore within 800 cycles of the dropout", trial));
    if (audit_collisions != collisions_before)
      audit_expect_written($sformatf("trial %0d in the dropout", trial));

    afe_scale(1, 1.0);
    xtc_wait_defect(1, 1'b0, 4000, reached, seen);
    if (!reached)
      fail($sformatf("trial %0d: defect still set 4,000 cycles after the dropout", trial));
    $display("audit trial %0d: restore %0d cycles after the dropout, defect low %0d cycles later",
             trial, restored - start, seen - restored);
    xtc_wait_bits(40);
    trial++;
  end
  $display("audit_tap_restore: %0d trials, %0d restores, %0d writes at a restore edge, %0d writes",
           trial, audit_restores, audit_collisions, audit_writes);
  if (audit_collisions == 0) fail("no tap write landed on a restore edge");
  audit_expect_written("after the dropouts");
  xtc_finish(4'b1101);
endtask

// audit_swap_write. Tap writes while the swap of beam 2 clears the taps held for it, with
// adaptation off so that every tap outside the clear keeps its value.
task automatic test_audit_swap_write();
  xtc_bank_t first;
  xtc_bank_t later;
  xtc_bank_t lower;
  xtc_bank_t lower_later;
  logic [31:0] value;
  logic [15:0] tap;
  logic [15:0] lower_value;
  logic [15:0] own_value = 16'hFDCC;
  apb_status_e status;
  int polls = 0;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  xtc_rules_configure("top4_audit_swap", 1'b0, XtcRulesCtrl);
  write_reg("PEQ_CFG", 32'h03FF_0018);
  xtc_start_tracks("top4_audit_swap");
  xtc_wait_bits(4000);
  xtc_expect_learned("before the freeze");
  for (int b = 1; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), AuditFrozenCtrl);

  // skew writes under traffic keep the taps
  xtc_read_bank(1, 0, first);
  bus.write_ok(xtc_addr(1, XtcSkew), xtc_skew_word(3, -15));
  core_clocks(200);
  bus.read_ok(xtc_addr(1, XtcSkew), value);
  if (value !== xtc_skew_word(3, -15)) fail($sformatf("beam 1 XTC_SKEW reads %h", value));
  bus.write_ok(xtc_addr(1, XtcSkew), 32'h0);
  xtc_read_bank(1, 0, later);
  xtc_expect_frozen("beam 1 taps of beam 0 across skew writes", first, later);

  // same bank, so only the clear and the settling hold follow from the swap
  for (int k = 0; k < 33; k++) begin
    read_beam(2, "PEQ_ACTIVE", value, k);
    write_beam(2, "PEQ_SHADOW", value, k);
  end
  xtc_read_bank(1, 0, lower);
  lower_value = 16'(lower[XtcCentre] + 16'sh0200);
  write_beam(2, "PEQ_SWAP", 32'h0000_0801);
  do begin
    bus.read_ok(xtc_addr(1, XtcStatus), value);
    polls++;
  end while (!value[XtcClearUpper] && polls < 20);
  if (!value[XtcClearUpper]) fail("beam 1: clear_upper never set after the swap of beam 2");

  // writes inside the clear
  for (int m = 0; m < XtcTaps; m++) begin
    bus.write(xtc_tap_addr(1, 1, m), 32'(16'h0400 + 16'(m)), status);
    if (status != APB_OKAY) fail($sformatf("beam 1 tap [1][%0d] write ended %s", m, status.name()));
  end
  bus.write(xtc_tap_addr(3, 0, XtcCentre), 32'h0000_0555, status);
  if (status != APB_OKAY)
    fail($sformatf("beam 3 tap [0][%0d] write ended %s", XtcCentre, status.name()));
  bus.write(xtc_tap_addr(1, 0, XtcCentre), 32'(lower_value), status);
  if (status != APB_OKAY)
    fail($sformatf("beam 1 tap [0][%0d] write ended %s", XtcCentre, status.name()));
  bus.write(xtc_tap_addr(2, 0, 1), 32'(own_value), status);
  if (status != APB_OKAY) fail($sformatf("beam 2 tap [0][1] write ended %s", status.name()));
  xtc_read_bank(1, 1, first);
  if (!xtc_zero(first))
    fail($sformatf("beam 1 taps of beam 2 after writes in its swap: %s", xtc_text(first)));
  xtc_read_tap(3, 0, XtcCentre, tap);
  if (tap !== 16'h0)
    fail($sformatf("beam 3 tap [0][%0d] reads %h in the swap of beam 2", XtcCentre, tap));
  lower[XtcCentre] = lower_value;
  xtc_read_bank(1, 0, lower_later);
  xtc_expect_frozen("beam 1 taps of beam 0 with one written in the swap of beam 2", lower,
                    lower_later);
  xtc_read_tap(2, 0, 1, tap);
  if (tap !== own_value)
    fail($sformatf(
         "beam 2 tap [0][1] reads %h after a write in its own settling hold, written %h",
         tap,
         own_value
         ));
  xtc_expect_status(1, XtcClearUpper, 1'b1, "clear_upper after the writes");
  xtc_expect_status(3, XtcClearLower, 1'b1, "clear_lower after the writes");

  // the writes are gone after the clear, and the frozen taps stay at zero
  polls = 0;
  do begin
    bus.read_ok(xtc_addr(1, XtcStatus), value);
    polls++;
  end while (value[XtcClearUpper] && polls < 200);
  if (value[XtcClearUpper]) fail("beam 1: clear_upper still set after the settling hold");
  xtc_wait_bits(1000);
  xtc_read_bank(1, 1, first);
  if (!xtc_zero(first))
    fail($sformatf("frozen beam 1 taps of beam 2 after its swap: %s", xtc_text(first)));
  xtc_read_bank(3, 0, first);
  if (!xtc_zero(first))
    fail($sformatf("frozen beam 3 taps of beam 2 after its swap: %s", xtc_text(first)));
  xtc_read_bank(1, 0, lower_later);
  xtc_expect_frozen("beam 1 taps of beam 0 after the swap of beam 2", lower, lower_later);

  // learning again from zero
  for (int b = 1; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), XtcRulesCtrl);
  xtc_wait_bits(3000);
  xtc_read_bank(1, 1, first);
  if (xtc_zero(first)) fail("beam 1 taps of beam 2 still zero 3,000 bits after adaptation resumed");
  xtc_read_bank(3, 0, first);
  if (xtc_zero(first)) fail("beam 3 taps of beam 2 still zero 3,000 bits after adaptation resumed");
  xtc_finish('1);
endtask

// writes of beam 1's taps for beam 2 against the clear of those taps, which follows
// neighbour_i[1].settle of its canceller one cycle later
int unsigned audit_clear_starts;
int unsigned audit_clear_ends;
int unsigned audit_clear_writes;
int unsigned audit_first_writes;
int unsigned audit_last_writes;
int unsigned audit_after_writes;
int unsigned audit_tap_checks;
logic [15:0] audit_clear_expected[XtcTaps];
logic audit_settle_q;
logic audit_clear_q;
logic audit_clear_write_q;
bit audit_clear_check;
logic audit_check_q;
int audit_check_index;
logic [15:0] audit_check_value;

initial begin
  audit_clear_starts = 0;
  audit_clear_ends = 0;
  audit_clear_writes = 0;
  audit_first_writes = 0;
  audit_last_writes = 0;
  audit_after_writes = 0;
  audit_tap_checks = 0;
  audit_settle_q = 1'b0;
  audit_clear_q = 1'b0;
  audit_clear_write_q = 1'b0;
  audit_clear_check = 1'b0;
  audit_check_q = 1'b0;
  audit_check_index = 0;
  audit_check_value = '0;
end

always @(posedge clk) begin
  logic clear_now;
  logic write_now;
  nrc_pkg::xtc_tap_write_t write;
  clear_now = audit_settle_q;
  write = u_dut.u_core.g_beam[1].u_beam.g_xtc.u_xtc.tap_write_i;
  write_now = write.write === 1'b1 && write.neighbour === 1'b1;
  if (rst_n !== 1'b1) begin
    audit_settle_q <= 1'b0;
    audit_clear_q <= 1'b0;
    audit_clear_write_q <= 1'b0;
    audit_check_q <= 1'b0;
  end else begin
    // the written tap one cycle after its write, so a write on an edge of the clear is seen
    // before a later cycle of the clear or a later write can hide it
    if (audit_clear_check && audit_check_q) begin
      logic [15:0] tap;
      for (int m = 0; m < XtcTaps; m++)
      if (m == audit_check_index) tap = u_dut.u_core.g_beam[1].u_beam.g_xtc.u_xtc.coef_o[1][m];
      audit_tap_checks++;
      if (tap !== audit_check_value)
        fail($sformatf(
             "beam 1 tap [1][%0d] is %0d in cycle %0d, the cycle after its write, expected %0d",
             audit_check_index,
             $signed(
                 tap
             ),
             cycle,
             $signed(
                 audit_check_value
             )
             ));
    end
    audit_check_q <= write_now;
    audit_check_index <= int'(write.index);
    audit_check_value <= clear_now ? 16'h0 : write.value;

    if (clear_now) begin
      for (int m = 0; m < XtcTaps; m++) audit_clear_expected[m] = '0;
      if (!audit_clear_q) audit_clear_starts++;
      if (write_now) begin
        audit_clear_writes++;
        if (!audit_clear_q) audit_first_writes++;
      end
    end else begin
      if (write_now) audit_clear_expected[int'(write.index)] = write.value;
      if (audit_clear_q) begin
        audit_clear_ends++;
        if (audit_clear_write_q) audit_last_writes++;
        if (write_now) audit_after_writes++;
      end
    end
    audit_settle_q <= u_dut.u_core.g_beam[1].u_beam.g_xtc.u_xtc.neighbour_i[1].settle === 1'b1;
    audit_clear_q <= clear_now;
    audit_clear_write_q <= clear_now && write_now;
  end
end

// never zero, so a write that is taken is told apart from a clear
function automatic logic [15:0] audit_clear_value(int unsigned count);
  int value = int'((count * 53) % 1000) - 500;
  return 16'(value < 0 ? value - 12 : value + 12);
endfunction

task automatic audit_clear_write(ref int unsigned count);
  apb_status_e status;
  int m = int'(count % XtcTaps);
  bus.write(xtc_tap_addr(1, 1, m), 32'(audit_clear_value(count)), status);
  if (status != APB_OKAY) fail($sformatf("beam 1 tap [1][%0d] write ended %s", m, status.name()));
  count++;
endtask

// audit_clear_edges. Beam 2 swaps to the bank it runs again and again while beam 1's taps for
// it are written back to back with adaptation off, so that the writes land at random phases
// of the clear. A write in the clear, also in its first or last cycle, leaves the tap at
// zero, and one after the clear is taken. Each tap is checked in the cycle after its write and
// again when the trial reads it. The trials go on until writes have landed in the first and
// last cycle of a clear and in the cycle after one, at most 120.
//
// Every swap changes the cutoff code between 8 and 9 and waits a random AFE latency of 8 to
// 40 cycles, and the settling span is drawn from 40 to 72 cycles. Without the wait the clear
// starts about 8 cycles after the swap write, before the next write can reach the core, and
// with a fixed span its end keeps one phase to the bus clock.
task automatic test_audit_clear_edges();
  xtc_bank_t lower_first;
  xtc_bank_t lower_later;
  logic [31:0] status;
  logic [31:0] code;
  int unsigned count = 0;
  int trial = 0;
  xtc_rules_start("top4_xtc_rules_long");
  xtc_wait_bits(2000);
  bus.write_ok(xtc_addr(1, XtcCtrl), AuditFrozenCtrl);
  for (int k = 0; k < 33; k++) begin
    read_beam(2, "PEQ_ACTIVE", code, k);
    write_beam(2, "PEQ_SHADOW", code, k);
  end
  xtc_read_bank(1, 0, lower_first);

  // every tap written and taken before the first clear
  for (int m = 0; m < XtcTaps; m++) audit_clear_write(count);
  core_clocks(20);
  for (int m = 0; m < XtcTaps; m++) begin
    logic [15:0] tap;
    xtc_read_tap(1, 1, m, tap);
    if (tap !== audit_clear_expected[m] || tap === 16'h0)
      fail($sformatf(
           "beam 1 tap [1][%0d] reads %h before the swaps, written %h",
           m,
           tap,
           audit_clear_expected[m]
           ));
  end

  audit_clear_check = 1'b1;
  while (trial < 120 && (audit_first_writes == 0 || audit_last_writes == 0 ||
                        audit_after_writes == 0)) begin
    int unsigned ends_before = audit_clear_ends;
    int unsigned writes_before = audit_clear_writes;
    int unsigned idle = $urandom_range(15);
    int after = 0;
    do read_beam(2, "STATUS", status); while (status[14]);
    write_reg("PEQ_CFG", {6'h0, 10'($urandom_range(40, 72)), 10'h0, 6'($urandom_range(8, 40))});
    audit_clear_write(count);
    write_beam(2, "PEQ_SWAP", trial % 2 == 0 ? 32'h0000_0901 : 32'h0000_0801);
    core_clocks($urandom_range(3));

    // back to back across the clear, with one gap that moves the phase at its end
    for (int i = 0; after < 2 && i < 100; i++) begin
      if (i == 6) core_clocks(idle);
      audit_clear_write(count);
      if (audit_clear_ends != ends_before) after++;
    end
    if (audit_clear_ends == ends_before) fail($sformatf("trial %0d: the clear did not end", trial));
    if (audit_clear_writes == writes_before)
      fail($sformatf("trial %0d: no tap write landed in the clear", trial));
    core_clocks(10);
    for (int m = 0; m < XtcTaps; m++) begin
      logic [15:0] tap;
      xtc_read_tap(1, 1, m, tap);
      if (tap !== audit_clear_expected[m])
        fail($sformatf(
             "trial %0d: beam 1 tap [1][%0d] reads %0d, expected %0d",
             trial,
             m,
             $signed(
                 tap
             ),
             $signed(
                 audit_clear_expected[m]
             )
             ));
    end
    trial++;
  end
  audit_clear_check = 1'b0;
  $display("audit_clear_edges: %0d trials, %0d clears, %0d writes in a clear, %0d in its first %s",
           trial, audit_clear_ends, audit_clear_writes, audit_first_writes,
           $sformatf("cycle, %0d in its last cycle, %0d in the cycle after, %0d taps checked",
                     audit_last_writes, audit_after_writes, audit_tap_checks));
  if (audit_first_writes == 0) fail("no tap write landed in the first cycle of a clear");
  if (audit_last_writes == 0) fail("no tap write landed in the last cycle of a clear");
  if (audit_after_writes == 0) fail("no tap write landed in the cycle after a clear");
  xtc_read_bank(1, 0, lower_later);
  xtc_expect_frozen("beam 1 taps of beam 0 across the clears of beam 2", lower_first, lower_later);
  xtc_finish('1);
endtask

// audit_cal_writes. While the sequencer runs, registers it does not own take writes, and
// XTC_CTRL refuses them up to the end of the run, where the set comes before the first write
// that is taken.
task automatic test_audit_cal_writes();
  logic [31:0] value;
  logic [31:0] status;
  logic [15:0] tap;
  logic [15:0] taps[2] = '{16'h0321, 16'hFC10};
  apb_status_e result;
  int refused = 0;
  longint unsigned start;
  afe_run = '0;
  open_traces();
  xtc_open_taps();
  power_on();
  for (int b = 0; b < Beams; b++) bus.write_ok(xtc_addr(b, XtcCtrl), XtcCtrlReset);
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h0F, 1'b1, 1'b0));
  bus.read_ok(CalStatusAddr, status);
  if (!status[0]) fail($sformatf("CAL_STATUS %h right after the start", status));

  // not owned: lock fields, skews and taps
  bus.write(global_addr("TIM_TRACK"), 32'hFFFF_FFFF, result);
  if (result != APB_OKAY) fail($sformatf("TIM_TRACK write while busy ended %s", result.name()));
  read_reg("TIM_TRACK", value);
  if (value !== writable_bits("TIM_TRACK")) begin
    fail($sformatf("TIM_TRACK reads %h after writing ones", value));
  end
  bus.write(global_addr("TIM_TRACK"), 32'h2090_07A0, result);
  if (result != APB_OKAY) fail($sformatf("TIM_TRACK write while busy ended %s", result.name()));
  read_reg("TIM_TRACK", value);
  if (value !== 32'h2090_07A0) fail($sformatf("TIM_TRACK reads %h while busy", value));
  bus.write(global_addr("TIM_LOCK"), 32'h0DA0_A007, result);
  if (result != APB_OKAY) fail($sformatf("TIM_LOCK write while busy ended %s", result.name()));
  read_reg("TIM_LOCK", value);
  if (value !== 32'h0DA0_A007) fail($sformatf("TIM_LOCK reads %h while busy", value));
  bus.write(xtc_addr(1, XtcSkew), xtc_skew_word(-2, 5), result);
  if (result != APB_OKAY) fail($sformatf("XTC_SKEW write while busy ended %s", result.name()));
  for (int j = 0; j < 2; j++) begin
    bus.write(xtc_tap_addr(1, j, j + 1), 32'(taps[j]), result);
    if (result != APB_OKAY) fail($sformatf("tap write while busy ended %s", result.name()));
  end
  for (int j = 0; j < 2; j++) begin
    xtc_read_tap(1, j, j + 1, tap);
    if (tap !== taps[j])
      fail($sformatf("beam 1 tap [%0d][%0d] reads %h while busy, written %h", j, j + 1, tap, taps[j]
           ));
  end

  // owned: refused and unchanged
  expect_slverr_write(xtc_addr(2, XtcCtrl), AuditRaceCtrl);
  bus.read_ok(xtc_addr(2, XtcCtrl), value);
  if (value !== XtcCtrlReset)
    fail($sformatf("beam 2 XTC_CTRL reads %h after a refused write", value));
  bus.read_ok(CalStatusAddr, status);
  if (!status[0]) fail($sformatf("CAL_STATUS %h, the run ended before the checks", status));

  // writes across the end of the run
  start = cycle;
  do begin
    bus.write(xtc_addr(2, XtcCtrl), AuditRaceCtrl, result);
    if (result == APB_SLVERR) refused++;
  end while (result != APB_OKAY && cycle - start < 20000);
  bus.read_ok(CalStatusAddr, status);
  $display("audit_cal_writes: %0d XTC_CTRL writes refused, CAL_STATUS %h", refused, status);
  if (result != APB_OKAY) fail("XTC_CTRL still refused 20,000 cycles after the start");
  if (status[1:0] !== 2'b10)
    fail($sformatf("CAL_STATUS %h after the first XTC_CTRL write taken", status));
  for (int b = 0; b < Beams; b++) begin
    logic [31:0] expected = b == 2 ? AuditRaceCtrl : XtcCtrlReset | 32'h3;
    bus.read_ok(xtc_addr(b, XtcCtrl), value);
    if (value !== expected)
      fail($sformatf("beam %0d XTC_CTRL reads %h after the run, expected %h", b, value, expected));
  end

  // the flush that ends the run keeps the taps
  for (int j = 0; j < 2; j++) begin
    xtc_read_tap(1, j, j + 1, tap);
    if (tap !== taps[j])
      fail($sformatf(
           "beam 1 tap [%0d][%0d] reads %h after the run, written %h", j, j + 1, tap, taps[j]));
  end
  read_reg("TIM_TRACK", value);
  if (value !== 32'h2090_07A0) fail($sformatf("TIM_TRACK reads %h after the run", value));
  bittrue_compare('1);
  xtc_compare_taps();
endtask

task automatic test_audit(string name);
  case (name)
    "audit_tap_restore": test_audit_tap_restore();
    "audit_swap_write": test_audit_swap_write();
    "audit_clear_edges": test_audit_clear_edges();
    default: test_audit_cal_writes();
  endcase
endtask
