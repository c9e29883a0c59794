// included in tb_top4 after nrc_tb4_reset_tests.svh

function automatic logic beam_strobe(int beam);
  case (beam)
    0: return u_dut.u_core.g_beam[0].u_beam.nco_strobe.valid;
    1: return u_dut.u_core.g_beam[1].u_beam.nco_strobe.valid;
    2: return u_dut.u_core.g_beam[2].u_beam.nco_strobe.valid;
    default: return u_dut.u_core.g_beam[3].u_beam.nco_strobe.valid;
  endcase
endfunction

function automatic bit beam_outputs_idle(int beam);
  return beam_strobe(beam) === 1'b0 && tvalid[beam] === 1'b0 && gain_code[beam] === GainInit &&
      offset_code[beam] === OffsetInit && cutoff_code[beam] === 4'd8 && defect[beam] === 1'b0;
endfunction

function automatic string beam_outputs_text(int beam);
  return $sformatf(
      "strobe %b tvalid %b codes %0d %0d %0d defect %b",
      beam_strobe(
          beam
      ),
      tvalid[beam],
      gain_code[beam],
      $signed(
          offset_code[beam]
      ),
      cutoff_code[beam],
      defect[beam]
  );
endfunction

function automatic int unsigned beat_count(int beam);
  return sink[beam].beats.size();
endfunction

`include "nrc_tb_idle.svh"

// The beams idle after each reset kind while their channels are on adc_i, two of them also
// beside two running beams, and the first access after each reset, a write of a held setting,
// ends OKAY. A bus reset alone keeps CTRL, so running beams stream on and the write is refused.
task automatic test_idle_after_reset4();
  logic [15:0] traffic_addr = beam_addr(1, "EVENT_EN");
  apb_status_e status;
  logic [31:0] value;
  frame_beats = 32;

  // both resets at power-up
  afe_run = '0;
  start_beams("top4_reset_values", '0);
  power_on();
  bus.write(global_addr("SYNC_PATTERN"), SyncPattern, status);
  check_held_write("power-up", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("power-up", 8'h0F, 1'b1);
  write_reg("FRAME_LEN", frame_beats);
  run_beams("beams 0 and 2 after power-up", 8'h05);
  check_idle_beams("beams 1 and 3 beside running beams", 8'h0A, 1'b0, 2000);
  run_beams("every beam after power-up", 8'h0F);

  // core reset alone
  idle_reset(1'b1, 1'b0, traffic_addr);
  idle_release(1'b1, 1'b0, "SYNC_PATTERN", SyncPattern, status);
  check_held_write("core reset", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("core reset", 8'h0F, 1'b1);
  write_reg("FRAME_LEN", frame_beats);
  run_beams("after the core reset", 8'h0F);

  // bus reset alone with the beams running
  idle_reset(1'b0, 1'b1, traffic_addr);
  idle_release(1'b0, 1'b1, "SYNC_MASK", 32'h7FFF_FFFF, status);
  check_held_write("bus reset, beams running", "SYNC_MASK", 32'h7FFF_FFFF, status, APB_SLVERR,
                   32'hFFFF_FFFF);
  read_reg("CTRL", value);
  if (value !== 32'h0000_0F00) fail($sformatf("CTRL %h after a bus reset alone", value));
  wait_all_beats(8, 4000, "after the bus reset with the beams running");

  // bus reset alone with the beams idle, once the closing beats have left
  write_reg("CTRL", 32'h0);
  core_clocks(1000);
  idle_reset(1'b0, 1'b1, traffic_addr);
  idle_release(1'b0, 1'b1, "SYNC_MASK", 32'h7FFF_FFFF, status);
  check_held_write("bus reset, beams idle", "SYNC_MASK", 32'h7FFF_FFFF, status, APB_OKAY,
                   32'hFFFF_FFFF);
  check_idle_beams("bus reset, beams idle", 8'h0F, 1'b0);
  write_reg("SYNC_MASK", 32'hFFFF_FFFF);
  run_beams("after the bus reset", 8'h0F);

  // both resets
  idle_reset(1'b1, 1'b1, traffic_addr);
  idle_release(1'b1, 1'b1, "SYNC_PATTERN", SyncPattern, status);
  check_held_write("both resets", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("both resets", 8'h0F, 1'b1);
endtask

// Acquisition started with every beam disabled in CTRL. The sequencer runs the masked beams
// for the length of the run, the others stay idle, and the masked beams return to flush when
// busy falls because their enables are clear.
task automatic test_cal_idle_start();
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned start;
  longint unsigned strobes[Beams];
  logic [Beams-1:0] no_stream = 4'b1010;
  frame_beats = 128;

  afe_run = '0;
  open_traces();
  power_on();
  write_reg("SYNC_PATTERN", SyncPattern);
  write_reg("FRAME_LEN", frame_beats);
  for (int b = 0; b < Beams; b++) begin
    make_channel({plusarg_string("cal_cases", "top4_cal"), b < 2 ? "_plus2" : "_minus2"}, b);
    afe_open(b, $sformatf("%s/beam%0d.wave", run_dir, b));
  end
  afe_run = '1;
  for (int b = 0; b < Beams; b++) strobes[b] = strobe_count[b];

  idle_mask   = 8'h0A;
  idle_faults = 0;
  idle_watch  = 1'b1;
  bus.write_ok(CalCtrlAddr, cal_ctrl(8'h05, 1'b1, 1'b0));
  start = cycle;
  do bus.read_ok(CalStatusAddr, status); while (status[0] && cycle - start < 12800);
  idle_watch = 1'b0;
  $display("cal_idle_start: CAL_STATUS %h at cycle %0d, %0d cycles after the start", status, cycle,
           cycle - start);
  if (status[2:0] !== 3'b010 || status[15:4] !== '0)
    fail($sformatf("CAL_STATUS %h after the run, expected done without fail", status));
  if (idle_faults != 0) fail($sformatf("%0d cycles of unmasked beams not idle", idle_faults));
  for (int b = 0; b < Beams; b++) begin
    expect_result(b, 32'h0);
    if ((b == 0 || b == 2) && strobe_count[b] == strobes[b])
      fail($sformatf("masked beam %0d made no strobe in the run", b));
    $display("beam %0d: %0d beats in the run", b, sink[b].beats.size());
  end
  read_reg("CTRL", value);
  if (value !== '0) fail($sformatf("CTRL %h after the run", value));

  // The run ends when the last beam locks to a mark, and the flush that follows can discard
  // that beam's first frame before a beat of it is packed. A beam without beats is therefore
  // compared as one without a stream.
  core_clocks(1000);
  check_idle_beams("after the run", 8'h0F, 1'b0);
  for (int b = 0; b < Beams; b++) if (sink[b].beats.size() == 0) no_stream[b] = 1'b1;
  bittrue_compare(no_stream);
endtask
