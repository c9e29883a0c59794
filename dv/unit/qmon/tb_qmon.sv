`timescale 1ns / 1ps
module tb_qmon;
  import nrc_pkg::*;
  import nrc_shared_pkg::*;

  localparam int NB = 2;
  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;

  logic start = 0;
  logic [2:0] select = 0;
  logic [3:0] shift = 4'd10;
  logic pattern_en = 1;
  logic [5:0] sync_len = 6'd32;
  logic min_run3 = 1;
  phase_error_t [NB-1:0] pe = '0;
  eq_sample_t [NB-1:0] eq = '0;
  beat_t [NB-1:0] beat = '0;
  logic [NB-1:0] defect = '0;
  logic [5:0] hist_bin = 0;
  qm_status_t status;
  logic [15:0] jitter;
  logic [23:0] hist_count;
  logic [31:0] bits, errors, events;

  nrc_qmon #(
      .NUM_BEAMS(NB)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .select_i(select),
      .window_shift_i(shift),
      .pattern_en_i(pattern_en),
      .sync_len_i(sync_len),
      .min_run3_i(min_run3),
      .phase_error_i(pe),
      .eq_sample_i(eq),
      .beat_i(beat),
      .defect_i(defect),
      .hist_bin_i(hist_bin),
      .status_o(status),
      .jitter_o(jitter),
      .hist_count_o(hist_count),
      .bits_o(bits),
      .bit_errors_o(errors),
      .error_events_o(events)
  );

  int failures = 0;
  task automatic check(string what, longint got, longint exp);
    if (got != exp) begin
      $error("%s: got %0d expected %0d", what, got, exp);
      failures++;
    end

  endtask

  // reference: integer square root by bisection
  function automatic longint isqrt(longint q);
    longint lo = 0, hi = 1 << 21, mid;
    while (lo < hi) begin
      mid = (lo + hi + 1) / 2;
      if (mid * mid <= q) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function automatic int ref_jitter(longint sum, int n);
    longint q, r;
    q = sum * (longint'(1) << (16 - n));
    r = isqrt(q);
    return int'((25 * r + 256) / 512);
  endfunction

  // reference prbs7 list
  int prbs[$];
  initial begin
    int s = 'h7E;
    for (int m = 0; m < 1000; m++) begin
      prbs.push_back(s & 1);
      s = ((s << 1) & 'h7F) | (((s >> 6) ^ (s >> 5)) & 1);
    end
  end

  int seed;
  int end_cycle, done_cycle, cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  logic done_prev = 0;
  int   rose_cycle;
  always @(negedge clk) begin
    if (status.done && !done_prev) rose_cycle = cycle;
    done_prev <= status.done;
  end

  task automatic pulse_start();
    @(negedge clk) start = 1;
    @(negedge clk) start = 0;
  endtask

  // jitter: gaussian errors, one crossing every 3 cycles
  task automatic run_jitter(int sigma, int n, int beam, bit plant_defect);
    longint sum = 0;
    int e, count = 0, exp_j;
    shift  = 4'(n);
    select = 3'(beam);
    @(negedge clk);
    pulse_start();
    while (count < (1 << n) + 20) begin
      @(negedge clk);
      pe = '0;
      defect = '0;
      if (plant_defect && count == 100) defect[beam] = 1;
      if (cycle % 3 == 0) begin
        e = $dist_normal(seed, 0, sigma);
        if (e > 2047) e = 2047;
        if (e < -2048) e = -2048;
        pe[beam] = '{valid: 1'b1, error: 12'(e)};
        if (count < (1 << n)) sum += longint'(e) * e;
        if (count == (1 << n) - 1) end_cycle = cycle + 1;
        count++;
      end
    end
    pe = '0;
    defect = '0;
    wait (status.done);
    done_cycle = rose_cycle;
    exp_j = ref_jitter(sum, n);
    check($sformatf("jitter sigma=%0d n=%0d (%.3f%%)", sigma, n, real'(jitter) / 256.0), jitter,
          exp_j);
    check("done latency", done_cycle - end_cycle, 26);
    check("invalid", status.invalid, plant_defect);
  endtask

  // histogram: every sample value, known counts
  task automatic run_hist();
    int counts[64];
    int v;
    foreach (counts[i]) counts[i] = 0;
    shift  = 4'd6;
    select = 0;
    @(negedge clk);
    pulse_start();
    for (int k = 0; k < 3000; k++) begin
      @(negedge clk);
      v = $urandom_range(0, 255);
      if (k % 5 == 0) v = 77;  // runs of one bin
      eq[0] = '{valid: (k % 7 != 3), defect: 1'b0, sample : 8'(v)};
      if (k % 7 != 3) counts[(v^128)>>2]++;
    end
    @(negedge clk);
    eq = '0;
    for (int k = 0; k < 64; k++) begin
      @(negedge clk);
      pe[0] = '{valid: 1'b1, error: 12'd5};
    end
    @(negedge clk) pe = '0;
    wait (status.done);
    for (int b = 0; b < 64; b++) begin
      hist_bin = 6'(b);
      #0.1;
      if (hist_count != counts[b]) begin
        $error("bin %0d: got %0d expected %0d", b, hist_count, counts[b]);
        failures++;
      end
    end
    $display("ok   histogram 64 bins compared");
  endtask

  // pattern: frames of n bits, sync, prbs repeated r times, planted errors
  task automatic run_pattern(int r, int frame_bits, int frames, int L,
                             longint unsigned start_bits = 0, longint unsigned start_errors = 0,
                             longint unsigned start_events = 0);
    int expb, d, x, q;
    longint unsigned exp_bits = start_bits, exp_errors = start_errors, exp_events = start_events;
    int since;
    int frame_bit[$], frame_era[$];
    min_run3 = (r == 3);
    sync_len = 6'(L);
    shift = 4'd15;
    select = 1;
    @(negedge clk);
    pulse_start();

    // counts preloaded after the clear, since 2^32 bits would take hours to simulate
    if (start_bits != 0) begin
      dut.u_pattern.compared_q = 32'(start_bits);
      dut.u_pattern.errors_q   = 32'(start_errors);
      dut.u_pattern.events_q   = 32'(start_events);
    end
    // junk beat before the first frame start is ignored
    @(negedge clk);
    beat[1] = '0;
    beat[1].valid = 1;
    beat[1].data[15:0] = 16'hA5A5;
    @(negedge clk) beat[1] = '0;
    repeat (9) @(negedge clk);
    for (int f = 0; f < frames; f++) begin
      frame_bit.delete();
      frame_era.delete();
      since = 1000;
      for (q = 0; q < frame_bits; q++) begin
        x = ($urandom_range(0, 99) < 3);
        if (q < L) begin
          d = $urandom_range(0, 1);
        end else begin
          expb = prbs[(q-L)/r];
          d = expb;
          if ($urandom_range(0, 999) < 15) d = 1 - expb;  // planted error
          if (f == 1 && q >= L + 40 && q < L + 44) d = 1 - expb;  // burst
          if (!x) begin
            exp_bits++;
            if (d != expb) begin
              exp_errors++;
              if (since >= 8) exp_events++;
              since = 0;
            end else since++;
          end
        end
        frame_bit.push_back(d);
        frame_era.push_back(x);
      end
      for (int bt = 0; bt < frame_bits / 16; bt++) begin
        @(negedge clk);
        beat[1] = '0;
        beat[1].valid = 1;
        beat[1].user[0] = (bt == 0);
        for (int i = 0; i < 16; i++) begin
          beat[1].data[i] = frame_bit[bt*16+i][0];
          beat[1].data[112+i] = frame_era[bt*16+i][0];
          beat[1].data[16+6*i+:6] = 6'($urandom);
        end
        @(negedge clk) beat[1] = '0;
        repeat ($urandom_range(6, 20)) @(negedge clk);
      end
    end
    repeat (20) @(negedge clk);
    if (exp_bits > 32'hFFFF_FFFF) exp_bits = 32'hFFFF_FFFF;
    if (exp_errors > 32'hFFFF_FFFF) exp_errors = 32'hFFFF_FFFF;
    if (exp_events > 32'hFFFF_FFFF) exp_events = 32'hFFFF_FFFF;
    check($sformatf("bits r=%0d N=%0d", r, frame_bits), bits, exp_bits);
    check("bit errors", errors, exp_errors);
    check("error events", events, exp_events);
  endtask

  // histogram bins preloaded near the top, then samples into and next to them
  task automatic run_hist_saturate();
    localparam int Full = 24'hFF_FFFF;
    int near_bin = (77 ^ 128) >> 2;
    int counts[64];
    shift  = 4'd6;
    select = 0;
    @(negedge clk);
    pulse_start();
    @(negedge clk);
    foreach (counts[b]) counts[b] = 0;
    counts[near_bin] = Full - 5;
    counts[near_bin+1] = Full - 1;
    dut.u_hist.bins_q[near_bin] = 24'(counts[near_bin]);
    dut.u_hist.bins_q[near_bin+1] = 24'(counts[near_bin+1]);
    for (int k = 0; k < 40; k++) begin
      int v = (k % 4 == 3) ? 81 : 77;
      @(negedge clk);
      eq[0] = '{valid: (k % 9 != 4), defect: 1'b0, sample : 8'(v)};
      if (k % 9 != 4 && counts[(v^128)>>2] < Full) counts[(v^128)>>2]++;
    end
    @(negedge clk);
    eq = '0;
    repeat (3) @(negedge clk);
    for (int b = 0; b < 64; b++) begin
      hist_bin = 6'(b);
      #0.1;
      check($sformatf("bin %0d", b), hist_count, counts[b]);
    end
    check("bins at the limit", counts[near_bin] == Full && counts[near_bin+1] == Full, 1);
  endtask

  // constant error of a full half period
  task automatic run_extreme(int value, int n);
    longint sum = 0;
    shift  = 4'(n);
    select = 0;
    @(negedge clk);
    pulse_start();
    for (int k = 0; k < (1 << n); k++) begin
      @(negedge clk);
      pe[0] = '{valid: 1'b1, error: 12'(value)};
      sum += longint'(value) * value;
    end
    @(negedge clk) pe = '0;
    wait (status.done);
    check($sformatf("jitter of constant %0d over 2^%0d", value, n), jitter, ref_jitter(sum, n));
  endtask

  // a select change restarts and clears the window
  task automatic run_restart();
    shift  = 4'd3;
    select = 0;
    pulse_start();
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      pe[0] = '{valid: 1'b1, error: 12'd100};
    end
    @(negedge clk) pe = '0;
    select = 1;
    @(negedge clk);
    @(negedge clk);
    check("busy after select change", status.busy, 1);
    check("jitter cleared", jitter, 0);
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      pe[1] = '{valid: 1'b1, error: 12'd50};
    end
    @(negedge clk) pe = '0;
    wait (status.done);
    check("jitter of the new beam only", jitter, ref_jitter(8 * 50 * 50, 3));
  endtask

  // reset in the middle of a window
  task automatic run_reset();
    shift = 4'd10;
    pulse_start();
    repeat (50) begin
      @(negedge clk);
      pe[0] = '{valid: 1'b1, error: 12'd300};
      eq[0] = '{valid: 1'b1, defect: 1'b0, sample : 8'd9};
    end
    rst_n = 0;
    @(negedge clk);
    check("busy in reset", status.busy, 0);
    rst_n = 1;
    pe = '0;
    eq = '0;
    @(negedge clk);
    check("idle after reset", {status.busy, status.done, status.invalid}, 0);
    hist_bin = 6'((9 ^ 128) >> 2);
    #0.1;
    check("histogram cleared by reset", hist_count, 0);
    run_jitter(100, 5, 0, 0);
  endtask

  string test;
  int watchdog_limit = 400000;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "jitter";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (3) @(negedge clk);
    case (test)
      "jitter": begin
        run_jitter(40, 10, 0, 0);
        run_jitter(300, 8, 1, 0);
        run_jitter(2000, 4, 0, 0);
        run_jitter(0, 0, 0, 0);
      end
      "jitter_extreme": begin
        run_extreme(-2048, 15);
        run_extreme(2047, 1);
        run_extreme(-1, 7);
      end
      "defect": run_jitter(10, 12, 1, 1);
      "histogram": run_hist();
      "pattern": begin
        run_pattern(3, 1024, 4, 32);
        run_pattern(2, 512, 3, 20);
        run_pattern(3, 2048, 2, 0);
      end
      "saturate": begin
        run_hist_saturate();
        run_pattern(3, 1024, 3, 32, 64'hFFFF_FFF9, 64'hFFFF_FFF8, 64'hFFFF_FFF0);
      end
      "restart": run_restart();
      "reset_traffic": run_reset();
      default: $fatal(1, "unknown test %s", test);
    endcase
    if (failures != 0) $fatal(1, "TEST FAILED with %0d errors", failures);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test ran past %0d cycles", watchdog_limit);
  end
endmodule
