module tb_detector;

  import nrc_pkg::*;
  import nrc_detect_pkg::*;

  localparam int MAX_SEGMENTS = 2;
  localparam int LATENCY = 64;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  target_cfg_t target;
  sova_cfg_t sova_cfg;
  eq_sample_t eq;
  tentative_t tentative;
  acs_step_t step;
  best_state_t best;
  soft_bit_t soft_bit;

  always #1 clk = ~clk;

  // post-equalizer closed through the tentative decisions
  int loop_mode = 0;
  lms_cfg_t lms_cfg;
  strobe_t strobe;
  eq_sample_t posteq_eq;
  eq_sample_t detector_eq;
  tentative_t posteq_tentative;
  posteq_coef_t posteq_coef[POSTEQ_TAPS];

  assign detector_eq      = (loop_mode != 0) ? posteq_eq : eq;
  assign posteq_tentative = (loop_mode != 0) ? tentative : '0;

  nrc_posteq u_posteq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .cfg_i      (lms_cfg),
      .target_i   (target),
      .hold_i     ('0),
      .adapt_i    (1'b1),
      .strobe_i   (strobe),
      .tentative_i(posteq_tentative),
      .error_i    ('0),
      .eq_o       (posteq_eq),
      .error_o    (),
      .coef_o     (posteq_coef)
  );

  nrc_viterbi u_viterbi (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .target_i   (target),
      .eq_i       (detector_eq),
      .tentative_o(tentative),
      .step_o     (step),
      .best_o     (best)
  );

  nrc_sova u_sova (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .target_i   (target),
      .cfg_i      (sova_cfg),
      .eq_i       (detector_eq),
      .tick_i     (detector_eq.valid),
      .reacquire_i(1'b0),
      .step_i     (step),
      .best_i     (best),
      .bit_o      (soft_bit)
  );

  // settings
  string test_name;
  string root;
  int seed;
  int num_strobes;
  int noise_tenths;
  int gap_mode;
  int num_defects;
  int use_flush;
  int use_reset;
  int uniform;
  int run_min;
  int run_extra;
  int expect_flips;
  int errors = 0;

  // random source
  int unsigned prng_state;

  function automatic int unsigned next_random();
    prng_state ^= prng_state << 13;
    prng_state ^= prng_state >> 17;
    prng_state ^= prng_state << 5;
    return prng_state;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  function automatic real gaussian();
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'(next_random() % 65536) / 65536.0;
    return sum - 6.0;
  endfunction

  // stimulus and expectations per segment
  int sample_q[MAX_SEGMENTS][$];
  bit defect_q[MAX_SEGMENTS][$];
  longint arrival_q[MAX_SEGMENTS][$];
  int exp_bit_q[MAX_SEGMENTS][$];
  int exp_llr_q[MAX_SEGMENTS][$];
  int exp_erasure_q[MAX_SEGMENTS][$];
  int exp_defect_q[MAX_SEGMENTS][$];
  int exp_tent_q[MAX_SEGMENTS][$];
  int exp_flips[MAX_SEGMENTS];
  longint segment_end[MAX_SEGMENTS];
  int num_segments;

  function automatic int level_of(int history[5]);
    int taps[5];
    int sum = 0;
    if (target.five_tap) begin
      taps = '{target.tap_a, target.tap_b, target.tap_c, target.tap_b, target.tap_a};
    end else begin
      taps = '{target.tap_a, target.tap_b, target.tap_b, target.tap_a, 0};
    end
    for (int i = 0; i < 5; i++) sum += taps[i] * (2 * history[i] - 1);
    return 4 * sum;
  endfunction

  task automatic make_segment(int segment);
    int history[5] = '{0, 0, 0, 0, 0};
    int min_run = run_min;
    int current_bit = int'(next_random() & 1);
    int run_left = random_range(min_run, min_run + run_extra);
    int defect_left = 0;
    for (int n = 0; n < num_strobes; n++) begin
      int y;
      for (int i = 4; i > 0; i--) history[i] = history[i-1];
      history[0] = current_bit;
      run_left--;
      if (run_left == 0) begin
        current_bit ^= 1;
        run_left = random_range(min_run, min_run + run_extra);
      end
      if (uniform != 0) begin
        y = random_range(-128, 127);
      end else begin
        y = level_of(history) + int'($rtoi(gaussian() * real'(noise_tenths) / 10.0 + 1000.5)) -
            1000;
      end
      if (y > 127) y = 127;
      if (y < -128) y = -128;
      if (defect_left == 0 && num_defects > 0 && random_range(
              0, num_strobes - 1
          ) < num_defects) begin
        defect_left = random_range(1, 80);
      end
      sample_q[segment].push_back(y);
      defect_q[segment].push_back(defect_left > 0);
      if (defect_left > 0) defect_left--;
    end
  endtask

  task automatic write_stimulus(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "cfg %0d %0d %0d %0d %0d %0d %0d %0d", target.tap_a, target.tap_b, target.tap_c,
              target.five_tap, target.min_run3, sova_cfg.llr_scale, sova_cfg.guard_pre,
              sova_cfg.guard_post);
    for (int s = 0; s < num_segments; s++) begin
      $fdisplay(fd, "seg");
      foreach (sample_q[s][n]) $fdisplay(fd, "s %0d %0d", sample_q[s][n], defect_q[s][n]);
    end
    $fclose(fd);
  endtask

  task automatic read_expected(string path);
    int fd = $fopen(path, "r");
    int segment = -1;
    string kind;
    int k, value, llr, erasure, defect;
    if (fd == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "seg") begin
        segment++;
      end else if (kind == "b") begin
        if ($fscanf(fd, "%d %d %d %d %d", k, value, llr, erasure, defect) != 5) begin
          $fatal(1, "unparsed soft bit line in %s", path);
        end
        if (k != exp_bit_q[segment].size()) $fatal(1, "soft bit %0d out of order", k);
        exp_bit_q[segment].push_back(value);
        exp_llr_q[segment].push_back(llr);
        exp_erasure_q[segment].push_back(erasure);
        exp_defect_q[segment].push_back(defect);
      end else if (kind == "t") begin
        if ($fscanf(fd, "%d %d", k, value) != 2) $fatal(1, "unparsed tentative line in %s", path);
        if (k != exp_tent_q[segment].size()) $fatal(1, "tentative %0d out of order", k);
        exp_tent_q[segment].push_back(value);
      end else if (kind == "flips") begin
        if ($fscanf(fd, "%d", exp_flips[segment]) != 1) $fatal(1, "unparsed flips in %s", path);
      end else begin
        $fatal(1, "unparsed line '%s' in %s", kind, path);
      end
    end
    $fclose(fd);
    if (segment != num_segments - 1) $fatal(1, "expected file has %0d segments", segment + 1);
  endtask

  // monitor
  longint cycle = 0;
  int segment_now = 0;
  int soft_count[MAX_SEGMENTS];
  int tent_count[MAX_SEGMENTS];
  int erased_count = 0;

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_seen) begin
      segment_end[segment_now] = cycle - 1;
      if (segment_now < MAX_SEGMENTS - 1) segment_now++;
      reset_seen = 1'b0;
    end
    if (rst_n) reset_seen = 1'b1;
    if (rst_n && loop_mode == 0) begin
      if (soft_bit.valid) check_soft();
      if (tentative.valid) check_tentative();
      if (flush) begin
        segment_end[segment_now] = cycle;
        if (segment_now < MAX_SEGMENTS - 1) segment_now++;
      end
    end
    cycle++;
  end

  // output run lengths, the first run of a segment may be short
  int run_bit[MAX_SEGMENTS];
  int run_length[MAX_SEGMENTS];
  int run_count[MAX_SEGMENTS];

  task automatic check_run(int s, int value);
    int min_run = target.min_run3 ? 3 : 2;
    if (soft_count[s] == 0) begin
      run_bit[s] = value;
      run_length[s] = 1;
      run_count[s] = 1;
    end else if (value == run_bit[s]) begin
      run_length[s]++;
    end else begin
      if (run_count[s] > 1 && run_length[s] < min_run) begin
        $error("segment %0d: output run of %0d bits before soft bit %0d", s, run_length[s],
               soft_count[s]);
        errors++;
      end
      run_bit[s] = value;
      run_length[s] = 1;
      run_count[s]++;
    end
  endtask

  task automatic check_soft();
    int s = segment_now;
    int k = soft_count[s];
    int llr_value = int'(signed'(soft_bit.llr));
    check_run(s, int'(soft_bit.bit_value));
    if (k >= exp_bit_q[s].size() || k + int'(LATENCY) >= arrival_q[s].size()) begin
      $error("segment %0d: soft_bit bit %0d appears without its strobe", s, k);
      errors++;
    end else begin
      if (cycle != arrival_q[s][k+LATENCY] + 2) begin
        $error("segment %0d: soft_bit bit %0d at cycle %0d, strobe %0d arrived at %0d", s, k,
               cycle, k + LATENCY, arrival_q[s][k+LATENCY]);
        errors++;
      end
      if (int'(soft_bit.bit_value) != exp_bit_q[s][k] || llr_value != exp_llr_q[s][k] ||
          int'(soft_bit.erasure) != exp_erasure_q[s][k] || int'(soft_bit.defect) != exp_defect_q[s][k]) begin
        $error("segment %0d: soft_bit bit %0d is (%0d %0d %0d %0d), expected (%0d %0d %0d %0d)", s,
               k, soft_bit.bit_value, llr_value, soft_bit.erasure, soft_bit.defect,
               exp_bit_q[s][k], exp_llr_q[s][k], exp_erasure_q[s][k], exp_defect_q[s][k]);
        errors++;
      end
      if (soft_bit.erasure) erased_count++;
    end
    soft_count[s]++;
  endtask

  function automatic int tentative_trigger(int k);
    return (k % 2 == 0) ? k + 9 : k + 8;
  endfunction

  function automatic int tentative_delay(int k);
    return (k % 2 == 0) ? 12 : 13;
  endfunction

  task automatic check_tentative();
    int s = segment_now;
    int k = tent_count[s];
    int trigger = tentative_trigger(k);
    if (k >= exp_tent_q[s].size() || trigger >= arrival_q[s].size()) begin
      $error("segment %0d: tentative %0d appears without its strobe", s, k);
      errors++;
    end else begin
      if (cycle != arrival_q[s][trigger] + tentative_delay(k)) begin
        $error("segment %0d: tentative %0d at cycle %0d, strobe %0d arrived at %0d", s, k, cycle,
               trigger, arrival_q[s][trigger]);
        errors++;
      end
      if (int'(tentative.bit_value) != exp_tent_q[s][k]) begin
        $error("segment %0d: tentative %0d is %0d, expected %0d", s, k, tentative.bit_value,
               exp_tent_q[s][k]);
        errors++;
      end
    end
    tent_count[s]++;
  endtask

  // drive
  task automatic idle(int cycles);
    repeat (cycles) begin
      eq.valid  = 1'b0;
      eq.sample = 8'(next_random());
      eq.defect = 1'(next_random());
      @(negedge clk);
    end
  endtask

  int burst_left = 0;

  function automatic int gap_cycles();
    case (gap_mode)
      0: return 0;
      1: return 1;
      2: return 3;
      3: return (random_range(0, 3) == 0) ? random_range(1, 5) : 0;
      default: begin
        // long bursts at one strobe per cycle between long gaps
        if (burst_left == 0) begin
          burst_left = random_range(1, 60);
          return random_range(1, 40);
        end
        burst_left--;
        return 0;
      end
    endcase
  endfunction

  task automatic send_segment(int segment);
    foreach (sample_q[segment][n]) begin
      eq.valid  = 1'b1;
      eq.sample = 8'(sample_q[segment][n]);
      eq.defect = defect_q[segment][n];
      arrival_q[segment].push_back(cycle);
      @(negedge clk);
      idle(gap_cycles());
    end
  endtask

  // every cycle of eq_o and bit_o against the chained models
  task automatic run_loop();
    string stim_path, exp_path, command, kind;
    int fd, t, valid, sample, has_bit, bit_value, llr, count, checked, bits_checked, lines;
    int strobe_valid[$];
    int strobe_sample[$];
    int strobe_defect[$];
    int strobe_flush[$];
    int exp_line[$];
    int exp_valid[$];
    int exp_sample[$];
    int exp_bit[$];
    int exp_llr[$];
    int exp_has_bit[$];

    for (int n = 0; n < num_strobes; n++) begin
      int gap = gap_cycles();
      strobe_valid.push_back(1);
      strobe_sample.push_back(sample_q[0][n]);
      strobe_defect.push_back(int'(defect_q[0][n]));
      strobe_flush.push_back(0);
      repeat (gap) begin
        strobe_valid.push_back(0);
        strobe_sample.push_back(int'(next_random() % 1024) - 512);
        strobe_defect.push_back(int'(next_random() & 1));
        strobe_flush.push_back(0);
      end
    end
    repeat (120) begin
      strobe_valid.push_back(0);
      strobe_sample.push_back(0);
      strobe_defect.push_back(0);
      strobe_flush.push_back(0);
    end

    // one flush under traffic, its strobe dropped
    if (use_flush != 0) strobe_flush[strobe_flush.size()/2] = 1;

    stim_path = $sformatf("%s_%0d.stim", test_name, seed);
    exp_path = $sformatf("%s_%0d.exp", test_name, seed);
    fd = $fopen(stim_path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", stim_path);
    $fdisplay(fd, "cfg %0d %0d %0d %0d %0d %0d %0d %0d", target.tap_a, target.tap_b, target.tap_c,
              target.five_tap, target.min_run3, sova_cfg.llr_scale, sova_cfg.guard_pre,
              sova_cfg.guard_post);
    $fdisplay(fd, "lms %0d %0d %0d", lms_cfg.lms_en, lms_cfg.mu_shift, lms_cfg.leak_shift);
    foreach (strobe_valid[n]) begin
      $fdisplay(fd, "c %0d %0d %0d %0d", strobe_valid[n], strobe_sample[n], strobe_defect[n],
                strobe_flush[n]);
    end
    $fclose(fd);
    command =
        $sformatf("python3 %s/dv/unit/detector/loop_model.py %s %s", root, stim_path, exp_path);
    if ($system(command) != 0) $fatal(1, "reference model failed: %s", command);

    fd = $fopen(exp_path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", exp_path);
    lines = 0;
    while ($fgets(
        kind, fd
    ) != 0) begin
      count = $sscanf(kind, "e %d %d %d %d %d %d", t, valid, sample, has_bit, bit_value, llr);
      if (count != 6) $fatal(1, "unparsed line '%s' in %s", kind, exp_path);
      if (t != lines) $fatal(1, "cycle %0d out of order in %s", t, exp_path);
      exp_valid.push_back(valid);
      exp_sample.push_back(sample);
      exp_has_bit.push_back(has_bit);
      exp_bit.push_back(bit_value);
      exp_llr.push_back(llr);
      lines++;
    end
    $fclose(fd);
    if (lines != strobe_valid.size())
      $fatal(1, "%0d expected cycles, %0d driven", lines, strobe_valid.size());

    // reset, then one stimulus cycle per clock from the first cycle out of reset
    rst_n  = 1'b0;
    flush  = 1'b0;
    strobe = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checked = 0;
    bits_checked = 0;
    foreach (strobe_valid[n]) begin
      strobe.valid = strobe_valid[n] != 0;
      strobe.sample = STB_W'(strobe_sample[n]);
      strobe.defect = strobe_defect[n] != 0;
      flush = strobe_flush[n] != 0;
      @(posedge clk);
      if (int'(posteq_eq.valid) != exp_valid[n] ||
          (exp_valid[n] != 0 && int'(signed'(posteq_eq.sample)) != exp_sample[n])) begin
        $error("cycle %0d: eq_o (%0d %0d), expected (%0d %0d)", n, posteq_eq.valid,
               signed'(posteq_eq.sample), exp_valid[n], exp_sample[n]);
        errors++;
      end
      if (int'(soft_bit.valid) != exp_has_bit[n] || (exp_has_bit[n] != 0 &&
          (int'(soft_bit.bit_value) != exp_bit[n] || int'(signed'(soft_bit.llr)) != exp_llr[n]))) begin
        $error("cycle %0d: bit_o (%0d %0d %0d), expected (%0d %0d %0d)", n, soft_bit.valid,
               soft_bit.bit_value, signed'(soft_bit.llr), exp_has_bit[n], exp_bit[n], exp_llr[n]);
        errors++;
      end
      if (exp_valid[n] != 0) checked++;
      if (exp_has_bit[n] != 0) bits_checked++;
      @(negedge clk);
    end
    if (bits_checked == 0 || checked > num_strobes ||
        checked + (use_flush != 0 ? 64 : 0) < num_strobes) begin
      $error("%0d equalized samples and %0d bits checked for %0d strobes", checked, bits_checked,
             num_strobes);
      errors++;
    end
    $display("loop: %0d equalized samples and %0d soft bits checked", checked, bits_checked);
    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    string stim_path, exp_path, command;
    int value;
    longint limit;

    if (DETECT_LATENCY != LATENCY) $fatal(1, "package latency %0d, specified 64", DETECT_LATENCY);
    if (!$value$plusargs("test=%s", test_name)) test_name = "detector";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("root=%s", root)) root = ".";
    target = '{tap_a: 4'd3, tap_b: 4'd4, tap_c: 4'd0, five_tap: 1'b0, min_run3: 1'b1};
    sova_cfg = '{
        llr_scale: 4'd2,
        guard_pre: 6'd16,
        guard_post: 6'd8,
        fade_rise: 4'd0,
        fade_level: 6'd0
    };
    if ($value$plusargs("tap_a=%d", value)) target.tap_a = 4'(value);
    if ($value$plusargs("tap_b=%d", value)) target.tap_b = 4'(value);
    if ($value$plusargs("tap_c=%d", value)) target.tap_c = 4'(value);
    if ($value$plusargs("five_tap=%d", value)) target.five_tap = 1'(value);
    if ($value$plusargs("min_run3=%d", value)) target.min_run3 = 1'(value);
    if ($value$plusargs("llr_scale=%d", value)) sova_cfg.llr_scale = 4'(value);
    if ($value$plusargs("guard_pre=%d", value)) sova_cfg.guard_pre = 6'(value);
    if ($value$plusargs("guard_post=%d", value)) sova_cfg.guard_post = 6'(value);
    if (!$value$plusargs("strobes=%d", num_strobes)) num_strobes = 3000;
    if (!$value$plusargs("noise=%d", noise_tenths)) noise_tenths = 60;
    if (!$value$plusargs("gap=%d", gap_mode)) gap_mode = 3;
    if (!$value$plusargs("defects=%d", num_defects)) num_defects = 0;
    if (!$value$plusargs("flush=%d", use_flush)) use_flush = 0;
    if (!$value$plusargs("reset=%d", use_reset)) use_reset = 0;
    if (!$value$plusargs("uniform=%d", uniform)) uniform = 0;
    if (!$value$plusargs("run_min=%d", run_min)) run_min = target.min_run3 ? 3 : 2;
    if (!$value$plusargs("run_extra=%d", run_extra)) run_extra = 5;
    if (!$value$plusargs("expect_flips=%d", expect_flips)) expect_flips = 0;
    prng_state = 32'h9E37_79B9 ^ 32'(seed);
    if (prng_state == 0) prng_state = 1;
    strobe = '0;
    lms_cfg = '{lms_en: 1'b1, mu_shift: 5'd4, leak_shift: 5'd20, coef_init: '0};
    lms_cfg.coef_init[5] = 16'h4000;
    if ($value$plusargs("mu_shift=%d", value)) lms_cfg.mu_shift = 5'(value);
    if ($value$plusargs("leak_shift=%d", value)) lms_cfg.leak_shift = 5'(value);
    if (!$value$plusargs("posteq=%d", loop_mode)) loop_mode = 0;

    // stimulus and reference
    num_segments = (use_flush != 0 || use_reset != 0) ? 2 : 1;
    for (int s = 0; s < num_segments; s++) make_segment(s);
    stim_path = $sformatf("%s_%0d.stim", test_name, seed);
    exp_path  = $sformatf("%s_%0d.exp", test_name, seed);
    write_stimulus(stim_path);
    command =
        $sformatf("python3 %s/dv/unit/detector/detector_model.py %s %s", root, stim_path, exp_path);
    if ($system(command) != 0) $fatal(1, "reference model failed: %s", command);
    read_expected(exp_path);

    // watchdog
    limit = longint'(num_strobes) * 6 * num_segments + 2000;
    fork
      begin
        wait (cycle > limit);
        $fatal(1, "watchdog: test ran past %0d cycles", limit);
      end
    join_none
    if (loop_mode != 0) run_loop();

    // reset, traffic, optional flush under traffic
    rst_n = 1'b0;
    flush = 1'b0;
    eq = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(random_range(0, 4));
    send_segment(0);
    if (use_flush != 0) begin
      // a strobe in the flush cycle must be dropped
      flush = 1'b1;
      eq.valid = 1'b1;
      eq.sample = 8'(next_random());
      @(negedge clk);
      flush = 1'b0;
      idle(random_range(0, 2));
      send_segment(1);
    end else if (use_reset != 0) begin
      // reset alone under traffic, then a strobe in the first cycle after it
      rst_n = 1'b0;
      eq.valid = 1'b1;
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      send_segment(1);
    end
    idle(60);
    segment_end[num_segments-1] = cycle;

    // every result that was due must have appeared
    for (int s = 0; s < num_segments; s++) begin
      int due_soft;
      int due_tent;
      due_soft = 0;
      due_tent = 0;
      for (int k = 0; k + LATENCY < arrival_q[s].size(); k++) begin
        if (arrival_q[s][k+LATENCY] + 2 <= segment_end[s]) due_soft++;
      end
      for (int k = 0; tentative_trigger(k) < arrival_q[s].size(); k++) begin
        if (arrival_q[s][tentative_trigger(k)] + tentative_delay(k) <= segment_end[s]) due_tent++;
      end
      if (soft_count[s] != due_soft) begin
        $error("segment %0d: %0d soft_bit bits seen, %0d due", s, soft_count[s], due_soft);
        errors++;
      end
      if (tent_count[s] != due_tent) begin
        $error("segment %0d: %0d tentatives seen, %0d due", s, tent_count[s], due_tent);
        errors++;
      end
      if (due_soft == 0 || due_tent == 0) begin
        $error("segment %0d: nothing was due, the test checks nothing", s);
        errors++;
      end
      $display("segment %0d: %0d strobes, %0d soft bits, %0d tentatives, %0d guard flips", s,
               arrival_q[s].size(), soft_count[s], tent_count[s], exp_flips[s]);
      if (expect_flips != 0 && exp_flips[s] == 0) begin
        $error("segment %0d: no guard flip was exercised", s);
        errors++;
      end
    end
    if (num_defects > 0 && erased_count == 0) begin
      $error("no erased bit was seen");
      errors++;
    end
    $display("erased bits: %0d", erased_count);

    if (errors != 0) $fatal(1, "%0d check(s) failed", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
