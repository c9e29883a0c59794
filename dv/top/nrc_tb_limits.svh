// included in tb_nrc_rdc1

`ifndef NRC_TB_GATE
`define NRC_TB_FE(dut) dut.u_core.g_beam[0].u_beam.u_fe_ctrl
`define NRC_TB_COUNTERS(dut) `NRC_TB_REGBANK(dut).g_beam[0].u_beam.count_q
`endif

// clear levels of the defect flags, including fields whose difference would go below zero
task automatic test_clear_levels();
`ifdef NRC_TB_GATE
  $fatal(1, "clear_levels reads registers of the front end, which the netlist does not keep");
`else
  int cases[6][6] = '{
      '{43, 12, 160, 4, 48, 32},
      '{12, 12, 0, 4, 4, 4},
      '{5, 15, 255, 15, 3, 0},
      '{0, 0, 0, 0, 0, 0},
      '{255, 0, 255, 15, 255, 255},
      '{1, 2, 7, 9, 10, 8}
  };
  int hold_limits[5] = '{0, 1, 2, 32, 255};
  open_traces();
  power_on();
  foreach (cases[n]) begin
    int dropout_thr = cases[n][0];
    int dropout_hyst = cases[n][1];
    int offtrack_thr = cases[n][2];
    int offtrack_hyst = cases[n][3];
    int centre_win = cases[n][4];
    int drift_win = cases[n][5];
    int hold_limit = hold_limits[n%5];
    int expected[5];
    int seen[5];
    string names[5] = '{
        "drop_clear_q",
        "track_clear_q",
        "centre_clear_q",
        "drift_clear_q",
        "hold_limit_q"
    };

    write_reg("FE_DROPOUT", {20'h0, 4'(dropout_hyst), 8'(dropout_thr)} | 32'h0000_1000);
    write_reg("FE_OFFTRACK", {
              8'(drift_win), 8'(centre_win), 4'h0, 4'(offtrack_hyst), 8'(offtrack_thr)});
    write_reg("FE_DEFECT", {8'h00, 8'(hold_limit), 16'h082F});
    core_clocks(8);

    expected[0] = 2 * (dropout_thr > dropout_hyst ? dropout_thr - dropout_hyst : 0);
    expected[1] = 2 * (offtrack_thr + offtrack_hyst);
    expected[2] = centre_win > offtrack_hyst ? centre_win - offtrack_hyst : 0;
    expected[3] = drift_win > offtrack_hyst ? drift_win - offtrack_hyst : 0;
    expected[4] = (hold_limit > 1 ? hold_limit : 1) - 1;
    seen[0] = int'(`NRC_TB_FE(u_dut).drop_clear_q);
    seen[1] = int'(`NRC_TB_FE(u_dut).track_clear_q);
    seen[2] = int'(`NRC_TB_FE(u_dut).centre_clear_q);
    seen[3] = int'(`NRC_TB_FE(u_dut).drift_clear_q);
    seen[4] = int'(`NRC_TB_FE(u_dut).hold_limit_q);
    foreach (expected[k])
    if (seen[k] != expected[k])
      fail($sformatf("case %0d: %s %0d, expected %0d", n, names[k], seen[k], expected[k]));
  end
  $display("clear_levels: %0d field sets checked", $size(cases));
`endif
endtask

// loss limit 0 acts as 1, so sync is lost at the first damaged mark (4) rather than at the
// fourth. Marks 8 on are intact, so sync is regained there and later frames are unflagged.
task automatic test_sync_lost_grid();
  localparam int FirstMark = 700;
  localparam int FrameBits = 1024;
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  int mark3_frame = -1;
  int late_frames = 0;

  open_traces();
  power_on();
  configure_read(0, 64);
  write_held("FRAME_CTRL", 32'h0043_2001);

`ifndef NRC_TB_GATE
  // the missed sync counter starts at its limit, because 2^32 misses cannot be simulated
  `NRC_TB_COUNTERS(u_dut) [1] = 32'hFFFF_FFFF;
`endif

  start_channel("sync_lost_grid");
  wait_channel_end();
  frames = check_stream();
  meter  = measure_ber(frames);
  if (meter.errors != 0) fail($sformatf("%0d bit errors", meter.errors));
  if (frames.overflows != 0) fail($sformatf("%0d overflow frames", frames.overflows));
  if (check_grid(frames, meter) != 0) fail("frames left the sync grid");

  // the flywheel frame at mark 4 may be cut to one beat by the realignment, so it is found by
  // its order after the frame at mark 3
  foreach (meter.frame_position[f]) begin
    int beat = frames.first_beat_of[f];
    int mark = (meter.frame_position[f] - FirstMark) / FrameBits;
    if (meter.frame_position[f] < FirstMark) continue;
    if (mark < 4 && sink.beats[beat].user[3:1] != 0)
      fail($sformatf(
           "frame at mark %0d flagged %b before the damaged marks", mark, sink.beats[beat].user[3:1]
           ));
    if (meter.frame_position[f] == FirstMark + 3 * FrameBits) mark3_frame = f;
    if (mark >= 9) begin
      late_frames++;
      if (sink.beats[beat].user[3:1] != 0)
        fail($sformatf(
             "frame at mark %0d flagged %b after the intact marks return",
             mark,
             sink.beats[beat].user[3:1]
             ));
    end
  end
  if (mark3_frame < 0 || mark3_frame + 1 >= frames.first_beat_of.size())
    fail("no frame at mark 3 followed by another");
  else if (!sink.beats[frames.first_beat_of[mark3_frame+1]].user[2])
    fail("the frame after mark 3 is not flagged unsynchronized, so sync was not lost at mark 4");
  if (late_frames < 2) fail($sformatf("%0d aligned frames from mark 9 on", late_frames));

  read_beam("EVENT", value);
  if (!value[1] || !value[2]) fail($sformatf("EVENT %h, sync_lost and realign expected", value));
  read_beam("CNT_SYNC_MISSED", value);
`ifdef NRC_TB_GATE
  if (value == 0) fail("CNT_SYNC_MISSED 0 after a lost sync");
`else
  if (value != 32'hFFFF_FFFF)
    fail($sformatf("CNT_SYNC_MISSED %h, expected to stay at its limit", value));
`endif
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask
