module tb_preeq;

  import nrc_pkg::*;
  import tb_preeq_pkg::*;

  localparam int MAX_REPORTS = 20;

  logic clk;
  logic rst_n;
  logic flush;
  peq_cfg_t cfg;
  osr_mode_e mode_req;
  peq_coef_write_t coef_write;
  peq_swap_t swap;
  adc_pair_t adc;
  logic defect;
  peq_lanes_t lanes;
  logic [CUTOFF_W-1:0] cutoff_code;
  logic settle;
  logic mode_flush;
  peq_coef_t shadow_coef[PEQ_TAPS];
  peq_coef_t active_coef[PEQ_TAPS];
  peq_status_t status;

  nrc_preeq dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .cfg_i        (cfg),
      .mode_req_i   (mode_req),
      .coef_write_i (coef_write),
      .swap_i       (swap),
      .adc_i        (adc),
      .defect_i     (defect),
      .lanes_o      (lanes),
      .cutoff_code_o(cutoff_code),
      .settle_o     (settle),
      .mode_flush_o (mode_flush),
      .shadow_coef_o(shadow_coef),
      .active_coef_o(active_coef),
      .status_o     (status)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // test knobs, rates in parts per thousand
  string test_name;
  int seed;
  int cycles;
  int rate_swap;
  int rate_cutoff_change;
  int rate_write;
  int rate_flush;
  int flush_burst_max;
  int rate_mode_toggle;
  int rate_reset;
  int rate_defect;
  int rate_cfg;
  int afe_min;
  int afe_max;
  int span_max;
  int coef_kind;
  bit extreme_samples;
  bit start_8x;
  bit busy_after_reset;

  // minimum event counts a test must reach
  int need_valid;
  int need_valid_8x;
  int need_swaps;
  int need_delayed;
  int need_mode_changes;
  int need_writes_ignored;
  int need_requests_ignored;
  int need_flush_pending;
  int need_write_with_request;
  int need_back_to_back;
  int need_saturated;
  int need_resets;
  int need_settle;

  int errors;
  int checked_valid;
  int checked_valid_8x;
  int settle_cycles;
  int resets;

  preeq_ref model;
  int trace_file;

  function automatic bit chance(int rate);
    return $urandom_range(999) < rate;
  endfunction

  function automatic int signed_value(logic [PEQ_W-1:0] value);
    return int'($signed(value));
  endfunction

  function automatic int random_coef();
    case (coef_kind)
      0: return $urandom_range(160) - 80;
      1: return $urandom_range(1023) - 512;
      default: return chance(500) ? 511 - $urandom_range(3) : -512 + $urandom_range(3);
    endcase
  endfunction

  function automatic int random_sample();
    if (extreme_samples && chance(700)) return chance(500) ? 127 : -128;
    return $urandom_range(255) - 128;
  endfunction

  task automatic report(string what, longint t, int seen, int expected);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("cycle %0d: %s is %0d, expected %0d", t, what, seen, expected);
    end
  endtask

  task automatic configure();
    cycles = 4000;
    rate_swap = 10;
    rate_cutoff_change = 0;
    rate_write = 300;
    rate_flush = 0;
    flush_burst_max = 1;
    rate_mode_toggle = 0;
    rate_reset = 0;
    rate_defect = 50;
    rate_cfg = 0;
    afe_min = 0;
    afe_max = 0;
    span_max = 0;
    coef_kind = 0;
    extreme_samples = 0;
    start_8x = 0;
    busy_after_reset = 0;
    need_valid = 3000;
    need_valid_8x = 0;
    need_swaps = 20;
    need_delayed = 0;
    need_mode_changes = 0;
    need_writes_ignored = 0;
    need_requests_ignored = 0;
    need_flush_pending = 0;
    need_write_with_request = 0;
    need_back_to_back = 0;
    need_saturated = 0;
    need_resets = 0;
    need_settle = 0;

    case (test_name)
      "rand_4x": begin
      end
      "rand_8x": begin
        start_8x = 1;
        need_valid_8x = 3000;
        need_mode_changes = 1;
      end
      "saturation": begin
        coef_kind = 2;
        extreme_samples = 1;
        rate_mode_toggle = 5;
        rate_swap = 20;
        need_saturated = 200;
        need_valid_8x = 200;
        need_mode_changes = 4;
      end
      "swap_traffic": begin
        coef_kind = 1;
        rate_swap = 50;
        rate_write = 500;
        span_max = 40;
        rate_cfg = 20;
        need_swaps = 100;
        need_settle = 100;
        need_back_to_back = 3;
      end
      "swap_cutoff": begin
        rate_swap = 20;
        rate_cutoff_change = 800;
        rate_write = 400;
        afe_max = 63;
        span_max = 300;
        rate_cfg = 10;
        cycles = 8000;
        need_valid = 6000;
        need_swaps = 30;
        need_delayed = 30;
        need_settle = 500;
      end
      "mode_change": begin
        rate_swap = 15;
        rate_cutoff_change = 500;
        rate_mode_toggle = 20;
        afe_max = 30;
        span_max = 60;
        rate_cfg = 10;
        cycles = 8000;
        need_valid = 6000;
        need_valid_8x = 1000;
        need_mode_changes = 20;
        need_delayed = 10;
      end
      "collisions": begin
        rate_swap = 150;
        rate_cutoff_change = 900;
        rate_write = 500;
        rate_flush = 20;
        rate_mode_toggle = 50;
        afe_min = 1;
        afe_max = 20;
        span_max = 30;
        rate_cfg = 50;
        need_valid = 2000;
        need_swaps = 100;
        need_delayed = 100;
        need_writes_ignored = 200;
        need_requests_ignored = 100;
        need_flush_pending = 10;
        need_write_with_request = 50;
        need_mode_changes = 20;
      end
      "flush": begin
        rate_flush = 30;
        flush_burst_max = 12;
        rate_swap = 20;
        rate_mode_toggle = 10;
        span_max = 20;
        need_valid = 1500;
        need_mode_changes = 5;
      end
      "reset_traffic": begin
        rate_reset = 4;
        rate_swap = 30;
        rate_cutoff_change = 500;
        rate_mode_toggle = 20;
        afe_max = 10;
        span_max = 20;
        rate_cfg = 20;
        busy_after_reset = 1;
        need_valid = 2500;
        need_resets = 5;
        need_mode_changes = 5;
        need_delayed = 10;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // outputs of the current cycle against the model
  task automatic check_outputs(longint t);
    lanes_entry_t expected;
    expected = model.expected_lanes(t);

    if (lanes.valid !== expected.valid) report("lanes_o.valid", t, lanes.valid, expected.valid);
    if (lanes.defect !== expected.defect)
      report("lanes_o.defect", t, lanes.defect, expected.defect);
    if (lanes.mode !== osr_mode_e'(expected.mode8))
      report("lanes_o.mode", t, lanes.mode, expected.mode8);
    if ($isunknown(lanes.sample) || signed_value(lanes.sample[0]) != expected.sample0) begin
      report("lanes_o.sample[0]", t, signed_value(lanes.sample[0]), expected.sample0);
    end
    if ($isunknown(lanes.sample) || signed_value(lanes.sample[1]) != expected.sample1) begin
      report("lanes_o.sample[1]", t, signed_value(lanes.sample[1]), expected.sample1);
    end
    if (expected.valid) begin
      checked_valid++;
      if (expected.mode8) checked_valid_8x++;
    end

    if (cutoff_code !== CUTOFF_W'(model.cutoff))
      report("cutoff_code_o", t, cutoff_code, model.cutoff);
    if (status.cutoff !== CUTOFF_W'(model.cutoff))
      report("status_o.cutoff", t, status.cutoff, model.cutoff);
    if (status.bank !== model.sel) report("status_o.bank", t, status.bank, model.sel);
    if (status.mode !== osr_mode_e'(model.mode8))
      report("status_o.mode", t, status.mode, model.mode8);
    if (status.swap_pending !== model.pending_at(t)) begin
      report("status_o.swap_pending", t, status.swap_pending, model.pending_at(t));
    end
    if (settle !== model.expected_settle(t))
      report("settle_o", t, settle, model.expected_settle(t));
    if (settle === 1'b1) settle_cycles++;
    if (mode_flush !== model.expected_mode_flush(t)) begin
      report("mode_flush_o", t, mode_flush, model.expected_mode_flush(t));
    end

    for (int k = 0; k < PEQ_TAPS; k++) begin
      if ($signed(active_coef[k]) != model.bank[model.sel][k] || $isunknown(active_coef[k])) begin
        report($sformatf("active_coef_o[%0d]", k), t, $signed(active_coef[k]),
               model.bank[model.sel][k]);
      end
      if ($signed(shadow_coef[k]) != model.bank[!model.sel][k] || $isunknown(shadow_coef[k])) begin
        report($sformatf("shadow_coef_o[%0d]", k), t, $signed(shadow_coef[k]),
               model.bank[!model.sel][k]);
      end
    end
  endtask

  task automatic require(string what, int seen, int needed);
    if (seen < needed) begin
      errors++;
      $error("%s reached %0d, the test needs at least %0d", what, seen, needed);
    end
  endtask

  // stimulus and checking, one step per cycle at the falling edge
  initial begin
    longint t;
    int flush_left;
    int reset_left;
    int afe;
    int span;
    bit releasing;
    string trace_path;

    if (!$value$plusargs("test=%s", test_name)) test_name = "rand_4x";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_file = 0;
    if ($value$plusargs("trace=%s", trace_path)) trace_file = $fopen(trace_path, "w");
    void'($urandom(seed));
    configure();
    model = new();
    errors = 0;
    checked_valid = 0;
    checked_valid_8x = 0;
    settle_cycles = 0;
    resets = 0;

    afe = afe_min;
    span = span_max;
    flush_left = 0;
    reset_left = 3;
    rst_n = 1'b0;
    flush = 1'b0;
    cfg = '0;
    mode_req = start_8x ? MODE_8X : MODE_4X;
    coef_write = '0;
    swap = '0;
    adc = '0;
    defect = 1'b0;

    for (t = 0; t < cycles; t++) begin
      @(negedge clk);
      if (rst_n) check_outputs(t);

      // reset in mid-traffic, held for one to five cycles
      releasing = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left > 0) continue;
        releasing = 1'b1;
      end else if (chance(rate_reset)) begin
        reset_left = 1 + $urandom_range(4);
        resets++;
        rst_n = 1'b0;
        model.reset();
        continue;
      end
      rst_n = 1'b1;

      // inputs of this cycle
      if (flush_left > 0) begin
        flush_left--;
      end else if (chance(rate_flush)) begin
        flush_left = $urandom_range(flush_burst_max - 1);
        flush = 1'b1;
      end else begin
        flush = 1'b0;
      end
      if (flush_left > 0) flush = 1'b1;

      if (chance(rate_cfg)) begin
        afe  = afe_min + $urandom_range(afe_max - afe_min);
        span = $urandom_range(span_max);
      end
      cfg.afe_latency = 6'(afe);
      cfg.settle_span = 10'(span);

      if (chance(rate_mode_toggle)) mode_req = (mode_req == MODE_4X) ? MODE_8X : MODE_4X;

      coef_write = '0;
      if (chance(rate_write) || (releasing && busy_after_reset)) begin
        coef_write.write = 1'b1;
        coef_write.index = PEQ_TAP_IDX_W'($urandom_range(35));
        coef_write.value = PEQ_COEF_W'(random_coef());
      end

      swap = '0;
      if (chance(rate_swap) || (releasing && busy_after_reset) || (start_8x && t == 20)) begin
        swap.request = 1'b1;
        if (chance(rate_cutoff_change)) begin
          swap.cutoff = CUTOFF_W'(model.cutoff + 1 + $urandom_range(14));
        end else begin
          swap.cutoff = CUTOFF_W'(model.cutoff);
        end
      end

      adc[0] = ADC_W'(random_sample());
      adc[1] = ADC_W'(random_sample());
      if (chance(rate_defect)) defect = !defect;

      // one line per cycle, inputs of the cycle followed by the outputs seen in it
      if (trace_file != 0) begin
        int write_value;
        int sample0;
        int sample1;
        write_value = int'($signed(coef_write.value));
        sample0 = int'($signed(adc[0]));
        sample1 = int'($signed(adc[1]));
        $fwrite(trace_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", t,
                releasing, flush, afe, span, mode_req, coef_write.write, coef_write.index,
                write_value, swap.request, swap.cutoff, sample0, sample1, defect);
        $fwrite(trace_file, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", lanes.valid, lanes.defect,
                lanes.mode, signed_value(lanes.sample[0]), signed_value(lanes.sample[1]),
                cutoff_code, settle, mode_flush, status.bank, status.swap_pending);
      end

      model.step(t, flush, afe, span, mode_req == MODE_8X, coef_write.write, int'(coef_write.index),
                 int'($signed(coef_write.value)), swap.request, int'(swap.cutoff), int'($signed(
                 adc[0])), int'($signed(adc[1])), defect);
    end

    require("valid results", checked_valid, need_valid);
    require("valid 8x results", checked_valid_8x, need_valid_8x);
    require("swaps", model.swaps_done, need_swaps);
    require("swaps waiting for the AFE", model.swaps_delayed, need_delayed);
    require("mode changes", model.mode_changes, need_mode_changes);
    require("writes while pending", model.writes_ignored, need_writes_ignored);
    require("requests while pending", model.requests_ignored, need_requests_ignored);
    require("flushes while pending", model.flush_while_pending, need_flush_pending);
    require("writes with an accepted request", model.write_with_request, need_write_with_request);
    require("requests right after a swap", model.back_to_back, need_back_to_back);
    require("saturated high", model.saturated_high, need_saturated);
    require("saturated low", model.saturated_low, need_saturated);
    require("resets", resets, need_resets);
    require("settle cycles", settle_cycles, need_settle);

    $display("%s: %0d valid results (%0d at 8x), %0d swaps, %0d delayed, %0d mode changes",
             test_name, checked_valid, checked_valid_8x, model.swaps_done, model.swaps_delayed,
             model.mode_changes);
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    #1;
    repeat (cycles + 100) @(posedge clk);
    $fatal(1, "watchdog: test ran past %0d cycles", cycles + 100);
  end

endmodule
