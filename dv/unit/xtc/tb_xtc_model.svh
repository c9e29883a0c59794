// stand-in for the reference path, whose interpolator outputs the model takes as input
xtc_neighbour_t neighbour_reg[NB];
nco_strobe_t strobe_delay[2];
osr_mode_e mode_delay[2];
strobe_t ref_interp[NB];
logic ref_flush[NB];

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int j = 0; j < NB; j++) neighbour_reg[j] <= '0;
    strobe_delay <= '{default: '0};
    mode_delay   <= '{default: MODE_4X};
  end else begin
    for (int j = 0; j < NB; j++) neighbour_reg[j] <= neighbour[j];
    // a flush also clears the delayed mode to MODE_4X (reading chosen)
    if (flush) begin
      strobe_delay <= '{default: '0};
      mode_delay   <= '{default: MODE_4X};
    end else begin
      strobe_delay <= '{nco_strobe, strobe_delay[0]};
      mode_delay   <= '{own_lanes.mode, mode_delay[0]};
    end
  end
end

for (genvar j = 0; j < NB; j++) begin : g_ref
  assign ref_flush[j] = flush || !(neighbour_reg[j].run &&
                                     neighbour_reg[j].lanes.mode == mode_delay[1]);

  nrc_interp u_ref_interp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .flush_i (ref_flush[j]),
      .lanes_i (neighbour_reg[j].lanes),
      .strobe_i(strobe_delay[1]),
      .strobe_o(ref_interp[j])
  );
end

typedef struct {
  logic eq_valid;
  logic eq_defect;
  int eq_sample;
  logic tick;
  logic error_valid;
  int error;
  logic [NB-1:0] present;
  logic [NB-1:0] clear;
  int coef[NB][TAPS];
} seen_t;

bit model_run;
bit model_done = 1'b0;
bit tie_off[NB];
int model_fd;
seen_t seen[$];
int waiting_outputs = 0;
int hold_rises = 0;
int unlocked_rises = 0;
int neighbour_leaves[NB];
int neighbour_swaps[NB];
bit hold_before = 1'b0;
bit adapt_before = 1'b1;
bit error_before[2] = '{1'b0, 1'b0};
bit flush_before[2] = '{1'b0, 1'b0};
int writes_meeting = 0;

// one stimulus line and the outputs of the same cycle, sampled between edges
always @(negedge clk) begin
  if (model_run && !model_done && rst_n) begin
    seen_t now;
    $fdisplay(
        model_fd,
        "c %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        flush, cfg.subtract, cfg.adapt, cfg.mu_shift, cfg.leak_shift, cfg.skew[0], cfg.skew[1],
        tap_write.write, tap_write.neighbour, tap_write.index, tap_write.value, hold.defect,
        hold.settle, neighbour[0].run, neighbour[0].phase_lock, neighbour[0].settle,
        neighbour[1].run, neighbour[1].phase_lock, neighbour[1].settle, ref_interp[0].valid,
        ref_interp[0].defect, ref_interp[0].sample, ref_interp[1].valid, ref_interp[1].defect,
        ref_interp[1].sample, eq_in.valid, eq_in.defect, eq_in.sample, tentative.valid,
        tentative.bit_value, own_adapt);
    now.eq_valid = eq_out.valid;
    now.eq_defect = eq_out.defect;
    now.eq_sample = int'($signed(eq_out.sample));
    now.tick = tick;
    now.error_valid = error.valid;
    now.error = int'(error.value);
    now.present = status.present;
    now.clear = status.clear;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) now.coef[j][m] = int'($signed(coef[j][m]));
    end
    seen.push_back(now);

    if (flush) waiting_outputs = 0;
    else if (eq_out.valid) waiting_outputs++;
    if (hold.defect && !hold_before) hold_rises++;
    if (!own_adapt && adapt_before) unlocked_rises++;
    // an error valid two cycles back is at E4 now, so its update lands at this edge
    if (tap_write.write && error_before[1] && !flush && !flush_before[0] && !flush_before[1] &&
        cfg.subtract && cfg.adapt && !hold.defect && !hold.settle && own_adapt) begin
      writes_meeting++;
    end
    error_before = '{error.valid, error_before[0]};
    flush_before = '{flush, flush_before[0]};
    hold_before  = hold.defect;
    adapt_before = own_adapt;
    for (int j = 0; j < NB; j++) begin
      if (neighbour_reg[j].run && !neighbour[j].run) neighbour_leaves[j]++;
      if (neighbour[j].settle && !neighbour_reg[j].settle) neighbour_swaps[j]++;
    end
  end
end

// tentative decisions for outputs already in the store, at most 21 waiting
always @(posedge clk) begin
  if (model_run) begin
    tentative <= '0;
    if (rst_n && waiting_outputs > 0 && (waiting_outputs > 20 || $urandom_range(3) == 0)) begin
      tentative <= '{valid: 1'b1, bit_value: 1'($urandom)};
      waiting_outputs--;
    end
  end
end

function automatic int random_skew();
  return int'($urandom_range(31)) - 16;
endfunction

string stim_path;

// the stimulus file is open from reset, so the model sees the tap writes before the test
task automatic model_open();
  string rundir;
  if (!$value$plusargs("rundir=%s", rundir)) rundir = ".";
  stim_path = $sformatf("%s/xtc_model_%0d.stim", rundir, seed);
  model_fd  = $fopen(stim_path, "w");
  if (model_fd == 0) $fatal(1, "cannot write %s", stim_path);
  if ($test$plusargs("five_tap=1")) begin
    target = '{tap_a: 4'd2, tap_b: 4'd5, tap_c: 4'd7, five_tap: 1'b1, min_run3: 1'b1};
  end
  $fdisplay(model_fd, "xtc_taps %0d", TAPS);
  $fdisplay(model_fd, "target %0d %0d %0d %0d", target.tap_a, target.tap_b, target.tap_c,
            target.five_tap);
endtask

task automatic model_test();
  int cycles, one_side, skew_random, flushes_wanted, writes_wanted;
  int skew0, skew1, subtract, adapt, mu, leak;
  int exp_fd, line_count, mismatches, outputs_seen, errors_seen, tap_moves;
  int unsaturated_seen, writes_done, flushes_done, skew_changes;
  int rail_high, rail_low, taps_at_limit, full_range;
  int holds, toggles, ctrl_toggles, ctrl_changes, own_toggles, own_changes;
  bit mode_flush;
  string exp_path, command, rundir, root;
  bit adapting;
  int start_line;

  if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("one_side=%d", one_side)) one_side = 0;
  if (!$value$plusargs("skew_random=%d", skew_random)) skew_random = 0;
  if (!$value$plusargs("skew0=%d", skew0)) skew0 = 0;
  if (!$value$plusargs("skew1=%d", skew1)) skew1 = 0;
  if (!$value$plusargs("subtract=%d", subtract)) subtract = 1;
  if (!$value$plusargs("adapt=%d", adapt)) adapt = 1;
  if (!$value$plusargs("mu=%d", mu)) mu = 8;
  if (!$value$plusargs("leak=%d", leak)) leak = 8;
  if (!$value$plusargs("holds=%d", holds)) holds = 0;
  if (!$value$plusargs("ctrl_toggles=%d", ctrl_toggles)) ctrl_toggles = 0;
  if (!$value$plusargs("toggles=%d", toggles)) toggles = 0;
  if (!$value$plusargs("flushes=%d", flushes_wanted)) flushes_wanted = 0;
  if (!$value$plusargs("writes=%d", writes_wanted)) writes_wanted = 0;
  if (!$value$plusargs("full_range=%d", full_range)) full_range = 0;
  if (!$value$plusargs("own_toggles=%d", own_toggles)) own_toggles = 0;
  if (!$value$plusargs("rundir=%s", rundir)) rundir = ".";
  if (!$value$plusargs("root=%s", root)) root = ".";
  if (skew_random != 0) begin
    skew0 = random_skew();
    skew1 = random_skew();
  end
  adapting = subtract != 0 && adapt != 0;
  exp_path = $sformatf("%s/xtc_model_%0d.exp", rundir, seed);

  start_line = seen.size();
  defect_holds = holds != 0;
  neighbour_toggles = toggles != 0;
  run_neighbours = 1'b1;
  @(posedge clk);
  cfg <= '{
      subtract: 1'(subtract),
      adapt: 1'(adapt),
      mu_shift: 5'(mu),
      leak_shift: 5'(leak),
      skew: {5'(skew1), 5'(skew0)}
  };

  // traffic, with flushes, tap writes and skew changes at random times
  writes_done  = 0;
  flushes_done = 0;
  skew_changes = 0;
  ctrl_changes = 0;
  own_changes  = 0;
  mode_flush   = 1'b0;
  for (int n = 0; n < cycles; n++) begin
    @(posedge clk);
    flush <= 1'b0;
    tap_write <= '0;

    // a mode change of the beam comes with a datapath flush, and the new mode reaches the
    // lanes in the second flush cycle
    if (mode_flush) begin
      flush <= 1'b1;
      mode_flush = 1'b0;
    end else if (own_toggles != 0 && $urandom_range(cycles / own_toggles) == 0) begin
      flush <= 1'b1;
      own_mode <= (own_mode == MODE_4X) ? MODE_8X : MODE_4X;
      mode_flush = 1'b1;
      own_changes++;
    end else if (flushes_wanted != 0 && $urandom_range(cycles / flushes_wanted) == 0) begin
      flush <= 1'b1;
      flushes_done++;
    end else if (writes_wanted != 0 && $urandom_range(cycles / writes_wanted) == 0) begin
      tap_write <= '{
          write: 1'b1,
          neighbour: 1'($urandom),
          index: 3'($urandom_range(TAPS - 1)),
          value: xtc_coef_t'(int'($urandom_range(2 * tap_range)) - tap_range)
      };
      writes_done++;
    end
    if (ctrl_toggles != 0 && $urandom_range(cycles / ctrl_toggles) == 0) begin
      cfg.subtract <= 1'($urandom);
      cfg.adapt <= 1'($urandom);
      ctrl_changes++;
    end
    if (skew_random != 0 && $urandom_range(cycles / 5) == 0) begin
      cfg.skew <= {5'(random_skew()), 5'(random_skew())};
      skew_changes++;
    end
  end
  @(posedge clk);
  flush <= 1'b0;
  tap_write <= '0;
  stop_strobes = 1'b1;
  repeat (200) @(posedge clk);
  model_done = 1'b1;
  @(negedge clk);
  $fclose(model_fd);

  command = $sformatf("python3 %s/dv/unit/xtc/xtc_model.py %s %s", root, stim_path, exp_path);
  if ($system(command) != 0) $fatal(1, "reference model failed: %s", command);
  exp_fd = $fopen(exp_path, "r");
  if (exp_fd == 0) $fatal(1, "cannot read %s", exp_path);

  // every output of every cycle against the model
  line_count = 0;
  mismatches = 0;
  outputs_seen = 0;
  errors_seen = 0;
  tap_moves = 0;
  unsaturated_seen = 0;
  rail_high = 0;
  rail_low = 0;
  taps_at_limit = 0;
  while (!$feof(
      exp_fd
  )) begin
    seen_t want;
    seen_t got;
    int fields;
    int present0, present1, clear0, clear1, eq_valid, eq_defect, tick_want, error_valid;
    bit differs;
    fields = $fscanf(
        exp_fd,
        "%d %d %d %d %d %d %d %d %d %d",
        eq_valid,
        eq_defect,
        want.eq_sample,
        tick_want,
        error_valid,
        want.error,
        present0,
        present1,
        clear0,
        clear1
    );
    if (fields <= 0) break;
    if (fields != 10) $fatal(1, "unparsed line %0d in %s", line_count + 1, exp_path);
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if ($fscanf(exp_fd, "%d", want.coef[j][m]) != 1)
          $fatal(1, "unparsed taps on line %0d in %s", line_count + 1, exp_path);
      end
    end
    if (line_count >= seen.size()) $fatal(1, "the model gave more cycles than were run");
    got = seen[line_count];
    differs = got.eq_valid !== 1'(eq_valid) || got.eq_defect !== 1'(eq_defect) ||
          got.eq_sample != want.eq_sample || got.tick !== 1'(tick_want) ||
          got.error_valid !== 1'(error_valid) || (error_valid != 0 && got.error != want.error) ||
          got.present !== {1'(present1), 1'(present0)} || got.clear !== {1'(clear1), 1'(clear0)};
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) if (got.coef[j][m] != want.coef[j][m]) differs = 1'b1;
    end
    if (differs) begin
      mismatches++;
      if (mismatches <= 10) begin
        string taps_got, taps_want;
        taps_got  = "";
        taps_want = "";
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            taps_got  = {taps_got, $sformatf(" %0d", got.coef[j][m])};
            taps_want = {taps_want, $sformatf(" %0d", want.coef[j][m])};
          end
        end
        $display(
            "MISMATCH model cycle %0d: seen eq %0b/%0b/%0d tick %0b error %0b/%0d present %b clear %b taps%s, expected eq %0d/%0d/%0d tick %0d error %0d/%0d present %0d%0d clear %0d%0d taps%s",
            line_count, got.eq_valid, got.eq_defect, got.eq_sample, got.tick, got.error_valid,
            got.error, got.present, got.clear, taps_got, eq_valid, eq_defect, want.eq_sample,
            tick_want, error_valid, want.error, present1, present0, clear1, clear0, taps_want);
      end
    end
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (want.coef[j][m] == 32767 || want.coef[j][m] == -32768) taps_at_limit++;
      end
    end
    if (eq_valid != 0) begin
      outputs_seen++;
      if (want.eq_sample != 127 && want.eq_sample != -128) unsaturated_seen++;
      if (want.eq_sample == 127) rail_high++;
      if (want.eq_sample == -128) rail_low++;
    end
    if (error_valid != 0) errors_seen++;
    if (line_count > start_line) begin
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) begin
          if (seen[line_count-1].coef[j][m] != got.coef[j][m]) tap_moves++;
        end
      end
    end
    line_count++;
  end
  $fclose(exp_fd);
  errors += mismatches;

  // the stimulus must have reached what the test is for
  if (line_count != seen.size()) begin
    fail($sformatf("the model gave %0d cycles for %0d run", line_count, seen.size()));
  end
  if (outputs_seen < 1000) fail($sformatf("only %0d outputs", outputs_seen));
  if (errors_seen < 500) fail($sformatf("only %0d errors", errors_seen));
  if (full_range != 0) begin
    if (rail_high < 100 || rail_low < 100 || unsaturated_seen < 100) begin
      fail($sformatf(
           "%0d outputs at 127, %0d at -128 and %0d inside the rails",
           rail_high,
           rail_low,
           unsaturated_seen
           ));
    end
    if (adapting && taps_at_limit == 0) fail("no tap reached the limit of its accumulator");
  end else if (subtract != 0 && unsaturated_seen < outputs_seen / 2) begin
    fail($sformatf("only %0d of %0d outputs inside the rails", unsaturated_seen, outputs_seen));
  end
  if (adapting && !neighbour_toggles && ctrl_toggles == 0 && tap_moves < 1000) begin
    fail($sformatf("the taps moved %0d times", tap_moves));
  end
  if (!adapting && writes_wanted == 0 && !neighbour_toggles && tap_moves != 0) begin
    fail($sformatf("the taps moved %0d times with adaptation off", tap_moves));
  end
  if (flushes_wanted != 0 && flushes_done < flushes_wanted / 2) begin
    fail($sformatf("only %0d flushes", flushes_done));
  end
  if (writes_wanted != 0 && writes_done < writes_wanted / 2) begin
    fail($sformatf("only %0d tap writes", writes_done));
  end
  if (adapting && writes_wanted != 0 && ctrl_toggles == 0 && !defect_holds &&
      writes_meeting < writes_done / 4) begin
    fail($sformatf("only %0d of %0d tap writes met an update", writes_meeting, writes_done));
  end
  if (defect_holds && hold_rises < 3) fail($sformatf("only %0d defect holds", hold_rises));
  if (defect_holds && unlocked_rises < 3) begin
    fail($sformatf("only %0d spans of an unlocked beam", unlocked_rises));
  end
  if (neighbour_toggles) begin
    for (int j = one_side; j < NB; j++) begin
      if (neighbour_leaves[j] < 2 || neighbour_swaps[j] < 2) begin
        fail($sformatf(
             "neighbour %0d left %0d times and swapped %0d times",
             j,
             neighbour_leaves[j],
             neighbour_swaps[j]
             ));
      end
    end
  end
  if (skew_random != 0 && skew_changes == 0) fail("the skew never changed");
  if (own_toggles != 0 && own_changes < own_toggles / 2) begin
    fail($sformatf("the mode of the beam changed only %0d times", own_changes));
  end
  if (ctrl_toggles != 0 && ctrl_changes < ctrl_toggles / 2) begin
    fail($sformatf("subtract and adapt changed only %0d times", ctrl_changes));
  end
  $display(
      "model: %0d taps, %0d cycles, %0d outputs (%0d inside the rails, %0d at 127, %0d at -128), %0d taps at a limit, %0d errors, %0d tap moves, %0d flushes, %0d writes (%0d meeting an update), %0d holds, skews %0d %0d, %0d mismatches",
      TAPS, line_count, outputs_seen, unsaturated_seen, rail_high, rail_low, taps_at_limit,
      errors_seen, tap_moves, flushes_done, writes_done, writes_meeting, hold_rises, skew0, skew1,
      mismatches);
  if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
  $display("TEST PASSED");
  $finish;
endtask
