module tb_timing;
  import nrc_pkg::*;
  import nrc_timing_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  timing_cfg_t cfg;
  hold_t hold;
  peq_lanes_t lanes;
  logic [NCO_W-1:0] remainder;
  nco_strobe_t nco_strobe;
  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  timing_status_t status;
  phase_error_t phase_error;
  hf_aid_t hf_aid;
  hf_beam_t hf_beam;

  always #5 clk = ~clk;

  nrc_timing u_timing (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .cfg_i        (cfg),
      .hold_i       (hold),
      .lanes_i      (lanes),
      .remainder_i  (remainder),
      .strobe_i     (nco_strobe),
      .hf_i         (hf_aid),
      .freq_o       (freq),
      .corr_o       (corr),
      .status_o     (status),
      .phase_error_o(phase_error),
      .hf_o         (hf_beam)
  );

  int errors = 0;
  int max_errors = 20;
  int cycles = 0;
  int phase_errors = 0;
  int corrections = 0;
  int tracking = 0;
  int coasting = 0;
  int resets = 0;
  int first_words = 0;
  int long_counts = 0;
  int long_exits = 0;
  int ceiling_drops = 0;
  int high_entries = 0;
  int deep_falls = 0;
  int hf_results = 0;
  int hf_edges = 0;

  function automatic void mismatch(int cycle, string name, longint seen, longint expected);
    errors++;
    if (errors <= max_errors)
      $display("ERROR: cycle %0d: %s is %0d, expected %0d", cycle, name, seen, expected);
  endfunction

  function automatic int track_ceiling(int shift);
    int m = shift < 5 ? 5 : (shift > 10 ? 10 : shift);
    return (1 << m) - 1;
  endfunction

  function automatic longint wrap(longint value, int width);
    longint mask = (64'sd1 << width) - 1;
    return value & mask;
  endfunction

  // stimulus and expected outputs come from the bit-true timing model, one line per cycle
  task automatic run_test(string root, string run_dir, string test_name, int seed);
    string stim_path, exp_path, command, offset_arg, line;
    int stim_fd, exp_fd;
    int mode;
    bit was_reset = 1'b1;
    int last_ceiling = -1;
    int last_phase_lock = 0;
    int track_peak = 0;

    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("offset=%s", offset_arg)) offset_arg = "0";
    stim_path = $sformatf("%s/timing.stim", run_dir);
    exp_path = $sformatf("%s/timing.exp", run_dir);
    command = $sformatf(
        "python3 %s/dv/unit/timing/timing_model.py %s %s %s --mode %0d --seed %0d --offset %s",
        root,
        test_name,
        stim_path,
        exp_path,
        mode,
        seed,
        offset_arg
    );
    $display("model: %s", command);
    if ($system(command) != 0) $fatal(1, "reference model failed: %s", command);
    stim_fd = $fopen(stim_path, "r");
    exp_fd  = $fopen(exp_path, "r");
    if (stim_fd == 0 || exp_fd == 0) $fatal(1, "cannot read %s or %s", stim_path, exp_path);

    // reset from random state
    rst_n = 1'b0;
    flush = 1'b0;
    cfg = '0;
    hold = '0;
    lanes = '0;
    remainder = '0;
    nco_strobe = '0;
    hf_aid = '0;
    repeat (3) @(negedge clk);

    while ($fgets(
        line, stim_fd
    ) != 0) begin
      int n, rst_value, flush_value, valid, lane_mode, sample0, sample1, defect;
      int hold_defect, hold_settle, strobe, base, mu;
      longint remainder_value;
      int timing_en, fd_en, exp_phase, pd_amp_thr, kp_acq, kp_trk, ki_acq, ki_trk;
      int fd_win, fd_lock_thr, ph_lock_thr, favg_shift;
      int ph_exit_thr, ph_exit_shift, fd_grid_thr, reacq_level;
      int settle_en, settle_shift, settle_thr, aid, aid_valid, member, restart;
      longint hf_freq, hf_low, hf_high, hf_shared;
      int e_pull_in, e_held, e_at_edge, e_state, e_result, e_result_good;
      longint e_step, e_acc;
      int e_n, e_freq_lock, e_phase_lock, e_coasting, e_error_valid, e_lock_count;
      int ceiling;
      longint e_corr, e_freq, e_freq_avg, e_error;
      string expected_line;

      if ($sscanf(
              line,
              "c %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              n,
              rst_value,
              flush_value,
              valid,
              lane_mode,
              sample0,
              sample1,
              defect,
              hold_defect,
              hold_settle,
              remainder_value,
              strobe,
              base,
              mu,
              timing_en,
              fd_en,
              exp_phase,
              pd_amp_thr,
              kp_acq,
              kp_trk,
              ki_acq,
              ki_trk,
              fd_win,
              fd_lock_thr,
              ph_lock_thr,
              favg_shift,
              ph_exit_thr,
              ph_exit_shift,
              fd_grid_thr,
              reacq_level,
              settle_en,
              settle_shift,
              settle_thr,
              aid,
              aid_valid,
              member,
              restart,
              hf_freq,
              hf_low,
              hf_high,
              hf_shared
          ) != 41)
        $fatal(1, "unparsed stimulus line '%s'", line);
      if ($fgets(expected_line, exp_fd) == 0) $fatal(1, "expected outputs end before cycle %0d", n);
      if ($sscanf(
              expected_line,
              "e %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              e_n,
              e_corr,
              e_freq,
              e_freq_avg,
              e_freq_lock,
              e_phase_lock,
              e_coasting,
              e_error_valid,
              e_error,
              e_lock_count,
              e_pull_in,
              e_held,
              e_at_edge,
              e_state,
              e_result,
              e_result_good,
              e_step,
              e_acc
          ) != 18 || e_n != n)
        $fatal(1, "unparsed or misplaced expected line '%s' at cycle %0d", expected_line, n);

      // drive in the middle of the cycle, check just before the edge that takes it
      rst_n = rst_value[0];
      flush = flush_value[0];
      lanes.valid = valid[0];
      lanes.defect = defect[0];
      lanes.mode = lane_mode[0] ? MODE_8X : MODE_4X;
      lanes.sample[0] = PEQ_W'(sample0);
      lanes.sample[1] = PEQ_W'(sample1);
      hold.defect = hold_defect[0];
      hold.settle = hold_settle[0];
      remainder = NCO_W'(remainder_value);
      nco_strobe.valid = strobe[0];
      nco_strobe.base = base[0];
      nco_strobe.mu = MU_W'(mu);
      cfg.timing_en = timing_en[0];
      cfg.fd_en = fd_en[0];
      cfg.exp_phase = 8'(exp_phase);
      cfg.pd_amp_thr = 8'(pd_amp_thr);
      cfg.kp_acq_shift = 5'(kp_acq);
      cfg.kp_trk_shift = 5'(kp_trk);
      cfg.ki_acq_shift = 5'(ki_acq);
      cfg.ki_trk_shift = 5'(ki_trk);
      cfg.fd_win_shift = 4'(fd_win);
      cfg.fd_lock_thr = 8'(fd_lock_thr);
      cfg.ph_lock_thr = 8'(ph_lock_thr);
      cfg.favg_shift = 4'(favg_shift);
      cfg.ph_exit_thr = 8'(ph_exit_thr);
      cfg.ph_exit_shift = 4'(ph_exit_shift);
      cfg.fd_grid_thr = 8'(fd_grid_thr);
      cfg.reacq_level = 6'(reacq_level);
      cfg.reacq_confirm = 1'b0;
      cfg.settle_en = settle_en[0];
      cfg.settle_shift = 4'(settle_shift);
      cfg.settle_thr = 8'(settle_thr);
      hf_aid.aid = aid[0];
      hf_aid.valid = aid_valid[0];
      hf_aid.member = member[0];
      hf_aid.restart = restart[0];
      hf_aid.freq = ACC_W'(hf_freq);
      hf_aid.low = ACC_W'(hf_low);
      hf_aid.high = ACC_W'(hf_high);
      hf_aid.shared = ACC_W'(hf_shared);
      #3;

      if (!rst_value[0]) resets++;
      if (was_reset && rst_value[0] && valid != 0) first_words++;
      was_reset = !rst_value[0];

      if ($isunknown({freq, corr, status, phase_error, hf_beam}))
        mismatch(n, "an unknown output bit", 0, 0);
      if (corr !== NCO_W'(e_corr)) mismatch(n, "corr_o", longint'(corr), e_corr);
      if (freq !== FREQ_W'(e_freq)) mismatch(n, "freq_o", longint'(freq), e_freq);
      if (status.freq !== FREQ_W'(e_freq)) mismatch(n, "status_o.freq", status.freq, e_freq);
      if (status.freq_avg !== FREQ_W'(wrap(e_freq_avg, FREQ_W)))
        mismatch(n, "status_o.freq_avg", status.freq_avg, wrap(e_freq_avg, FREQ_W));
      if (status.freq_lock !== e_freq_lock[0])
        mismatch(n, "status_o.freq_lock", status.freq_lock, e_freq_lock);
      if (status.phase_lock !== e_phase_lock[0])
        mismatch(n, "status_o.phase_lock", status.phase_lock, e_phase_lock);
      if (status.coasting !== e_coasting[0])
        mismatch(n, "status_o.coasting", status.coasting, e_coasting);
      if (phase_error.valid !== e_error_valid[0])
        mismatch(n, "phase_error_o.valid", phase_error.valid, e_error_valid);
      else if (e_error_valid != 0 && phase_error.error !== 12'(e_error))
        mismatch(n, "phase_error_o.error", longint'($signed(phase_error.error)), e_error);

      if (hf_beam.pull_in !== e_pull_in[0]) mismatch(n, "hf_o.pull_in", hf_beam.pull_in, e_pull_in);
      if (hf_beam.held !== e_held[0]) mismatch(n, "hf_o.held", hf_beam.held, e_held);
      if (hf_beam.at_edge !== e_at_edge[0]) mismatch(n, "hf_o.at_edge", hf_beam.at_edge, e_at_edge);
      if (hf_beam.state !== loop_state_e'(e_state))
        mismatch(n, "hf_o.state", longint'(hf_beam.state), e_state);
      if (hf_beam.result !== e_result[0]) mismatch(n, "hf_o.result", hf_beam.result, e_result);
      if (hf_beam.result_good !== e_result_good[0])
        mismatch(n, "hf_o.result_good", hf_beam.result_good, e_result_good);
      if (hf_beam.step !== FD_STEP_W'(e_step))
        mismatch(n, "hf_o.step", longint'(hf_beam.step), e_step);
      if (hf_beam.acc !== ACC_W'(e_acc)) mismatch(n, "hf_o.acc", longint'(hf_beam.acc), e_acc);

      cycles++;
      if (e_result != 0) hf_results++;
      if (e_at_edge != 0) hf_edges++;
      if (e_error_valid != 0) phase_errors++;
      if (e_corr != 0) corrections++;
      if (e_phase_lock != 0) tracking++;
      if (e_coasting != 0) coasting++;

      // stimulus coverage from the model's lock counter
      ceiling = track_ceiling(ph_exit_shift);
      if (e_lock_count > 31) long_counts++;
      if (e_phase_lock != 0 && ceiling < last_ceiling && e_lock_count > ceiling) ceiling_drops++;
      if (last_phase_lock == 0 && e_phase_lock != 0 && ceiling > 31 && e_lock_count == ceiling)
        high_entries++;
      if (e_phase_lock != 0) track_peak = e_lock_count > track_peak ? e_lock_count : track_peak;
      if (e_phase_lock != 0 && track_peak - e_lock_count > 31) deep_falls++;
      if (last_phase_lock != 0 && e_phase_lock == 0) begin
        if (e_lock_count == 0 && track_peak > 31 && rst_value != 0 && flush_value == 0)
          long_exits++;
        track_peak = 0;
      end
      last_ceiling = ceiling;
      last_phase_lock = e_phase_lock;
      @(negedge clk);
    end
    if ($fgets(line, exp_fd) != 0) $fatal(1, "expected outputs run past the stimulus");
    $fclose(stim_fd);
    $fclose(exp_fd);

    $display(
        "timing: %0d cycles, %0d phase errors, %0d corrections, %0d cycles in TRACK, %0d coasting, %0d reset cycles, %0d valid words right after a reset",
        cycles, phase_errors, corrections, tracking, coasting, resets, first_words);
    $display(
        "timing: %0d cycles with the lock counter above 31, %0d exits from TRACK after it, %0d ceilings lowered below the counter",
        long_counts, long_exits, ceiling_drops);
    $display(
        "timing: %0d entries to TRACK at a ceiling above 31, %0d cycles 32 or more below the peak",
        high_entries, deep_falls);
    $display("timing: %0d window results on hf_o, %0d cycles at the window edge", hf_results,
             hf_edges);
    if (cycles == 0 || phase_errors == 0 || corrections == 0) begin
      $error("the stimulus gave no phase error or no correction");
      errors++;
    end
    if (test_name == "track" && (tracking == 0 || coasting == 0)) begin
      $error("the loop never reached TRACK or never coasted");
      errors++;
    end
    if (test_name == "track_exit" && long_exits == 0) begin
      $error("the lock counter never climbed above 31 and fell to 0 in TRACK");
      errors++;
    end
    if (test_name == "track_entry" && (high_entries == 0 || deep_falls == 0)) begin
      $error("the loop never entered TRACK at a ceiling above 31 and stayed through a fall of 32");
      errors++;
    end
    if (test_name == "random" && (long_exits == 0 || ceiling_drops == 0)) begin
      $error("the ceiling was never lowered below the counter, or no long exit from TRACK");
      errors++;
    end
    if (test_name == "first_word" && (resets < 100 || first_words < 100)) begin
      $error("no valid word in the first cycle after a reset");
      errors++;
    end
  endtask

  initial begin
    string test_name, root, run_dir;
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("rundir=%s", run_dir)) run_dir = ".";
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    run_test(root, run_dir, test_name, seed);
    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    #(10 * 200_000);
    $fatal(1, "watchdog: the test ran past 200,000 cycles");
  end
endmodule
