// included in tb_nrc_rdc1 after nrc_tb_reset_tests.svh

function automatic logic beam_strobe(int beam);
  return nrc_tb_probe_pkg::strobe_valid[0];
endfunction

function automatic bit beam_outputs_idle(int beam);
  return beam_strobe(beam) === 1'b0 && axis.tvalid === 1'b0 && gain_code === 8'd128 &&
      offset_code === 8'd0 && cutoff_code === 4'd8 && defect === 1'b0;
endfunction

function automatic string beam_outputs_text(int beam);
  return $sformatf(
      "strobe %b tvalid %b codes %0d %0d %0d defect %b",
      beam_strobe(
          beam
      ),
      axis.tvalid,
      gain_code,
      $signed(
          offset_code
      ),
      cutoff_code,
      defect
  );
endfunction

function automatic int unsigned beat_count(int beam);
  return sink.beats.size();
endfunction

`include "nrc_tb_idle.svh"

// The beam idles after each reset kind while the channel is on adc_i, and the first access
// after each reset, a write of a held setting, ends OKAY. A bus reset alone keeps CTRL, so a
// running beam streams on and the same write is refused.
task automatic test_idle_after_reset();
  logic [15:0] traffic_addr = beam_addr("EVENT_EN");
  apb_status_e status;
  logic [31:0] value;
  frame_beats = 32;

  // both resets at power-up
  start_channel("reset_values");
  power_on();
  bus.write(global_addr("SYNC_PATTERN"), SyncPattern, status);
  check_held_write("power-up", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("power-up", 8'h01, 1'b1);
  write_reg("FRAME_LEN", frame_beats);
  run_beams("after power-up", 8'h01);

  // core reset alone
  idle_reset(1'b1, 1'b0, traffic_addr);
  idle_release(1'b1, 1'b0, "SYNC_PATTERN", SyncPattern, status);
  check_held_write("core reset", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("core reset", 8'h01, 1'b1);
  write_reg("FRAME_LEN", frame_beats);
  run_beams("after the core reset", 8'h01);

  // bus reset alone with the beam running
  idle_reset(1'b0, 1'b1, traffic_addr);
  idle_release(1'b0, 1'b1, "SYNC_MASK", 32'h7FFF_FFFF, status);
  check_held_write("bus reset, beam running", "SYNC_MASK", 32'h7FFF_FFFF, status, APB_SLVERR,
                   32'hFFFF_FFFF);
  read_reg("CTRL", value);
  if (value !== 32'h0000_0100) fail($sformatf("CTRL %h after a bus reset alone", value));
  wait_beats(8, 4000, "after the bus reset with the beam running");

  // bus reset alone with the beam idle, once the closing beat has left
  write_reg("CTRL", 32'h0);
  core_clocks(1000);
  idle_reset(1'b0, 1'b1, traffic_addr);
  idle_release(1'b0, 1'b1, "SYNC_MASK", 32'h7FFF_FFFF, status);
  check_held_write("bus reset, beam idle", "SYNC_MASK", 32'h7FFF_FFFF, status, APB_OKAY,
                   32'hFFFF_FFFF);
  check_idle_beams("bus reset, beam idle", 8'h01, 1'b0);
  write_reg("SYNC_MASK", 32'hFFFF_FFFF);
  run_beams("after the bus reset", 8'h01);

  // both resets
  idle_reset(1'b1, 1'b1, traffic_addr);
  idle_release(1'b1, 1'b1, "SYNC_PATTERN", SyncPattern, status);
  check_held_write("both resets", "SYNC_PATTERN", SyncPattern, status, APB_OKAY, 32'hFF1C_7C3C);
  check_idle_beams("both resets", 8'h01, 1'b1);
endtask
