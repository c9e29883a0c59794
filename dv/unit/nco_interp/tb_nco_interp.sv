module tb_nco_interp;
  import nrc_pkg::*;
  import nrc_timing_pkg::*;

  localparam longint ONE = 64'sd1 << 21;
  localparam longint NOMINAL = 4 * ONE;
  localparam longint CLAMP_HI = (64'sd1 << 20) - 1;
  localparam longint CLAMP_LO = -(64'sd1 << 20);
  localparam int MAX_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  peq_lanes_t lanes;
  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  nco_strobe_t nco_strobe;
  logic [NCO_W-1:0] remainder;
  strobe_t strobe;

  always #5 clk = ~clk;

  nrc_nco u_nco (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .lanes_i    (lanes),
      .freq_i     (freq),
      .corr_i     (corr),
      .strobe_o   (nco_strobe),
      .remainder_o(remainder)
  );

  nrc_interp u_interp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .flush_i (flush),
      .lanes_i (lanes),
      .strobe_i(nco_strobe),
      .strobe_o(strobe)
  );

  // reference nco state
  longint ref_rem, ref_carry, ref_period;
  bit mode8;
  int errors = 0;
  int cycle = 0;

  // reference sample stream, words strobes_before the last flush read as zero
  typedef struct {
    int s0;
    int s1;
    bit defect;
  } word_t;
  word_t words[$];
  int flush_index = 0;

  typedef struct {
    int word;
    int base;
    int mu;
    bit mode8;
    bit defect;
    int cycle;
  } pending_t;
  pending_t pending[$];

  typedef struct {
    int sample;
    bit defect;
    int cycle;
  } expect_t;
  expect_t expected[$];

  int strobes = 0;
  int out_strobes = 0;
  int back_to_back = 0;
  int zero_strobes = 0;
  int carries = 0;
  int boundary_hits = 0;
  bit last_strobe = 0;
  bit gaps = 0;

  function automatic int sample_at(longint n, bit m8);
    longint w;
    int lane;
    if (m8) begin
      w = n;
      lane = 0;
    end else begin
      w = n >>> 1;
      lane = int'(n & 1);
    end
    if (w < flush_index || w >= words.size()) return 0;
    return lane == 0 ? words[w].s0 : words[w].s1;
  endfunction

  function automatic longint clampl(longint v, longint lo, longint hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  // cubic lagrange in farrow form, integer steps as in the unit specification
  function automatic int farrow(int xm, int x0, int x1, int x2, int mu);
    longint v3, v2, v1, g2, g1, t, y;
    v3 = -xm + 3 * x0 - 3 * x1 + x2;
    v2 = 3 * xm - 6 * x0 + 3 * x1;
    v1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
    g2 = 4 * v2 + ((mu * v3 + 32) >>> 6);
    g1 = 4 * v1 + ((mu * g2 + 128) >>> 8);
    t  = (mu * g1 + 128) >>> 8;
    y  = x0 + ((t * 10923 + 131072) >>> 18);
    return int'(clampl(y, -512, 511));
  endfunction

  function automatic real lagrange(int xm, int x0, int x1, int x2, real d);
    return xm * (-d * (d - 1) * (d - 2) / 6.0) + x0 * ((d + 1) * (d - 1) * (d - 2) / 2.0)
         + x1 * (-(d + 1) * d * (d - 2) / 2.0) + x2 * ((d + 1) * d * (d - 1) / 6.0);
  endfunction

  // strobes whose window is complete
  task automatic resolve();
    while (pending.size() > 0 && words.size() >= pending[0].word + 3) begin
      pending_t p;
      longint   n;
      int xm, x0, x1, x2, y;
      real ideal;
      p = pending.pop_front();
      n = p.mode8 ? p.word : 2 * p.word + p.base;
      xm = sample_at(n - 1, p.mode8);
      x0 = sample_at(n, p.mode8);
      x1 = sample_at(n + 1, p.mode8);
      x2 = sample_at(n + 2, p.mode8);
      y = farrow(xm, x0, x1, x2, p.mu);
      ideal = lagrange(xm, x0, x1, x2, real'(p.mu) / 256.0);
      if (ideal > -511.0 && ideal < 510.0 && (real'(y) - ideal > 1.0 || ideal - real'(y) > 1.0)) begin
        $error("interpolated %0d is far from the cubic value %f (mu %0d)", y, ideal, p.mu);
        errors++;
      end
      expected.push_back('{sample : y, defect: p.defect, cycle: p.cycle + int'(INTERP_LATENCY)});
    end
  endtask

  // one cycle: drive, check the nco against the reference, advance the reference
  task automatic step(bit valid, int s0, int s1, bit defect, longint f, longint c,
                      bit do_flush = 0);
    longint lane_len, s, cc;
    bit stb;
    int base, mu;
    lanes.valid = valid;
    lanes.defect = defect;
    lanes.mode = mode8 ? MODE_8X : MODE_4X;
    lanes.sample[0] = PEQ_W'(s0);
    lanes.sample[1] = mode8 ? '0 : PEQ_W'(s1);
    freq = FREQ_W'(f);
    corr = NCO_W'(c);
    flush = do_flush;
    #1;

    lane_len = valid ? (mode8 ? ONE : 2 * ONE) : 0;
    stb = valid && ref_rem < lane_len;
    base = (!mode8 && ref_rem >= ONE) ? 1 : 0;
    mu = int'((ref_rem >> 13) & 255);
    if (remainder !== NCO_W'(ref_rem)) begin
      $error("cycle %0d: remainder %0d, expected %0d", cycle, remainder, ref_rem);
      errors++;
    end
    if (nco_strobe.valid !== stb || (stb && (nco_strobe.mu !== MU_W'(mu) || nco_strobe.base !== base[0]))) begin
      $error("cycle %0d: strobe %b base %0d mu %0d, expected %b %0d %0d", cycle, nco_strobe.valid,
             nco_strobe.base, nco_strobe.mu, stb, base, mu);
      errors++;
    end
    if (ref_rem >= 8 * ONE) begin
      $error("cycle %0d: reference remainder left the 3.21 range", cycle);
      errors++;
    end

    if (ref_rem == lane_len && valid) boundary_hits++;
    if (stb) begin
      strobes++;
      if (last_strobe) back_to_back++;
      if (ref_rem == 0) zero_strobes++;
    end
    last_strobe = stb;

    if (do_flush) begin
      flush_index = words.size() + (valid ? 1 : 0);
      pending.delete();
      expected.delete();
    end else if (stb) begin
      pending.push_back('{word: words.size(), base: base, mu: mu, mode8: mode8, defect: defect,
                        cycle: cycle});
    end
    if (valid) words.push_back('{s0: s0, s1: mode8 ? 0 : s1, defect: defect});
    if (do_flush) flush_index = words.size();
    if (!gaps) resolve();
    else begin
      resolve();
      foreach (expected[i]) expected[i].cycle = -1;
    end

    cc = clampl(c, CLAMP_LO, CLAMP_HI);
    s  = ref_rem - lane_len + (stb ? ref_period : 0) + cc + ref_carry;
    if (stb && s < 0 && ref_carry >= CLAMP_LO) begin
      $error("cycle %0d: two strobes would fall in one word", cycle);
      errors++;
    end
    if (do_flush) begin
      ref_rem    = 0;
      ref_carry  = 0;
      ref_period = NOMINAL;
    end else begin
      ref_rem    = s < 0 ? 0 : s;
      ref_carry  = s < 0 ? s : 0;
      ref_period = NOMINAL + f;
      if (s < 0) carries++;
    end

    @(posedge clk);
    #1;
    cycle++;
    check_output();
  endtask

  task automatic check_output();
    if (strobe.valid === 1'b1) begin
      expect_t e;
      out_strobes++;
      if (expected.size() == 0) begin
        $error("cycle %0d: unexpected strobe from the interpolator", cycle);
        errors++;
      end else begin
        e = expected.pop_front();
        if (strobe.sample !== STB_W'(e.sample) || strobe.defect !== e.defect) begin
          $error("cycle %0d: sample %0d defect %b, expected %0d %b", cycle, $signed(strobe.sample),
                 strobe.defect, e.sample, e.defect);
          errors++;
        end
        if (e.cycle >= 0 && e.cycle != cycle) begin
          $error("cycle %0d: strobe left after %0d cycles, expected %0d", cycle,
                 cycle - (e.cycle - int'(INTERP_LATENCY)), INTERP_LATENCY);
          errors++;
        end
      end
    end else if (strobe.valid !== 1'b0) begin
      $error("cycle %0d: strobe valid unknown", cycle);
      errors++;
    end
  endtask

  function automatic int rand_sample(int amp);
    return int'($urandom_range(2 * amp)) - amp;
  endfunction

  // smooth band-limited stream
  real phase = 0.0;
  function automatic int smooth(real step_size);
    phase += step_size;
    return $rtoi(300.0 * $sin(phase) + 150.0 * $sin(2.3 * phase + 1.0));
  endfunction

  task automatic idle_words(int n, longint f = 0);
    repeat (n) step(1, smooth(0.3), smooth(0.3), 0, f, 0);
  endtask

  // tests
  task automatic test_wrap_boundary();
    longint half;
    half = mode8 ? ONE / 2 : ONE;
    idle_words(8);
    // land exactly on the lane count, then exactly on zero
    repeat (40) begin
      longint need;
      need = (mode8 ? ONE : 2 * ONE) - ref_rem;
      if (ref_rem >= (mode8 ? ONE : 2 * ONE) && need >= CLAMP_LO && need <= CLAMP_HI) begin
        step(1, smooth(0.3), smooth(0.3), 0, 0, need);
      end else begin
        step(1, smooth(0.3), smooth(0.3), 0, 0, 0);
      end
      repeat (3) step(1, smooth(0.3), smooth(0.3), $urandom_range(1) == 1, 0, 0);
    end
    repeat (40) begin
      if (ref_rem >= (mode8 ? ONE : 2 * ONE) && ref_rem - (mode8 ? ONE : 2 * ONE) <= -CLAMP_LO) begin
        step(1, smooth(0.3), smooth(0.3), 0, 0, -(ref_rem - (mode8 ? ONE : 2 * ONE)));
      end else begin
        step(1, smooth(0.3), smooth(0.3), 0, 0, 0);
      end
      repeat (2) step(1, smooth(0.3), smooth(0.3), 0, 0, 0);
    end
    idle_words(20);
    if (boundary_hits < 10 || zero_strobes < 10) begin
      $error("boundary cases not reached: %0d at the lane count, %0d strobes at zero",
             boundary_hits, zero_strobes);
      errors++;
    end
    if (half == 0) errors++;
  endtask

  task automatic test_consecutive();
    longint f;
    f = -(64'sd1 << 19);
    idle_words(4, f);
    repeat (3000)
      step(1, smooth(0.4), smooth(0.4), 0, f, ($urandom_range(7) == 0) ? longint'($urandom_range(
           CLAMP_HI)) : 0);
    idle_words(20, f);
    if (back_to_back < 100) begin
      $error("only %0d strobes on consecutive cycles", back_to_back);
      errors++;
    end
  endtask

  // remainder of 2.05 (4x) or 1.05 (8x) in a word without a strobe, then -0.10
  task automatic test_neg_corr();
    longint lane, nudge, pull;
    int strobes_before;
    lane  = mode8 ? ONE : 2 * ONE;
    nudge = ONE / 20;
    pull  = ONE / 10;
    repeat (5) begin
      idle_words(7);
      // steer the next remainder to exactly lane + 0.05 with an in-range correction
      forever begin
        longint next, need;
        next = ref_rem - lane + ((ref_rem < lane) ? ref_period : 0);
        need = lane + nudge - next;
        if (need >= CLAMP_LO && need <= CLAMP_HI) begin
          step(1, smooth(0.3), smooth(0.3), 0, 0, need);
          break;
        end
        step(1, smooth(0.3), smooth(0.3), 0, 0, 0);
      end
      if (ref_rem != lane + nudge) begin
        $error("setup failed: remainder %0d", ref_rem);
        errors++;
      end
      strobes_before = strobes;
      step(1, smooth(0.3), smooth(0.3), 0, 0, -pull);
      if (strobes != strobes_before || ref_rem != 0 || ref_carry != nudge - pull) begin
        $error("correction was not held at zero: remainder %0d carry %0d", ref_rem, ref_carry);
        errors++;
      end
      step(1, smooth(0.3), smooth(0.3), 0, 0, 0);
      if (strobes != strobes_before + 1 || ref_rem != NOMINAL - lane + nudge - pull) begin
        $error("late strobe missing or period not added: remainder %0d", ref_rem);
        errors++;
      end
      idle_words(5);
    end
    if (carries < 5) begin
      $error("negative carry seen only %0d times", carries);
      errors++;
    end
  endtask

  task automatic test_large_corr();
    longint pull[6] = '{
        CLAMP_HI,
        CLAMP_LO,
        CLAMP_HI + 1,
        CLAMP_LO - 1,
        64'sd1 << 22,
        -(64'sd1 << 22)
    };
    idle_words(6);
    repeat (4000) begin
      longint c;
      c = ($urandom_range(3) == 0) ? pull[$urandom_range(5)] : 0;
      step(1, rand_sample(400), rand_sample(400), $urandom_range(15) == 0, ($urandom_range(1
           ) == 1) ? longint'(64'sd1 << 19) - 1 : -(64'sd1 << 19), c);
    end
    idle_words(20);
    if (carries < 20) begin
      $error("negative carry seen only %0d times", carries);
      errors++;
    end
  endtask

  task automatic test_random(bit with_gaps);
    longint f;
    gaps = with_gaps;
    idle_words(6);
    for (int i = 0; i < 20000; i++) begin
      longint c;
      bit v;
      if (i % 64 == 0) f = longint'($urandom_range(1 << 20)) - (64'sd1 << 19);
      if (f > (64'sd1 << 19) - 1) f = (64'sd1 << 19) - 1;
      c = ($urandom_range(3) == 0) ? longint'($urandom_range(1 << 21)) - (64'sd1 << 20) : 0;
      v = with_gaps ? ($urandom_range(9) != 0) : 1'b1;
      step(v, ($urandom_range(1) == 1) ? smooth(0.5) : rand_sample(511), smooth(0.5),
           $urandom_range(7) == 0, f, c, i == 9000);
    end
    idle_words(20, f);
    if (strobes < 3000 || out_strobes < 3000) begin
      $error("too few strobes: %0d from the nco, %0d out", strobes, out_strobes);
      errors++;
    end
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode8)) mode8 = 0;
    void'($urandom(seed));
    lanes = '0;
    freq = '0;
    corr = '0;
    ref_rem = 0;
    ref_carry = 0;
    ref_period = NOMINAL;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(negedge clk);

    case (test)
      "wrap_boundary": test_wrap_boundary();
      "consecutive": test_consecutive();
      "neg_corr": test_neg_corr();
      "large_corr": test_large_corr();
      "random": test_random(0);
      "random_gaps": test_random(1);
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    // strobes of the last words are still in flight
    foreach (expected[i]) begin
      if (!gaps && expected[i].cycle < cycle) begin
        $error("strobe due in cycle %0d never left the interpolator", expected[i].cycle);
        errors++;
      end
    end
    if (out_strobes == 0) begin
      $error("no strobe was checked");
      errors++;
    end
    $display("%s mode %0d: %0d cycles, %0d strobes, %0d out, %0d back to back, %0d carries", test,
             mode8 ? 8 : 4, cycle, strobes, out_strobes, back_to_back, carries);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * MAX_CYCLES);
    $fatal(1, "watchdog: test ran past %0d cycles", MAX_CYCLES);
  end

endmodule
