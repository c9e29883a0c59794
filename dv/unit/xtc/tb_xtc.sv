module tb_xtc #(
    parameter int unsigned TAPS = nrc_pkg::XTC_TAPS
);
  import nrc_pkg::*;
  import nrc_timing_pkg::*;

  localparam int unsigned NB = XTC_NEIGHBOURS;
  localparam int unsigned S = XTC_SKEW_MAX + (TAPS - 1) / 2;
  localparam int unsigned PIPE = XTC_PIPE_DEPTH;
  localparam int unsigned POSTEQ_DEPTH = 8;
  localparam int MAX_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  xtc_cfg_t cfg;
  xtc_tap_write_t tap_write;
  target_cfg_t target;
  hold_t hold;
  logic own_adapt = 1'b1;
  peq_lanes_t own_lanes;
  nco_strobe_t nco_strobe;
  xtc_neighbour_t neighbour[NB];
  eq_sample_t eq_in;
  tentative_t tentative;
  eq_sample_t eq_out;
  logic tick;
  lms_error_t error;
  xtc_coef_t coef[NB][TAPS];
  xtc_status_t status;
  strobe_t own_strobe;

  always #5 clk = ~clk;

  nrc_xtc #(
      .TAPS(TAPS)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .cfg_i       (cfg),
      .tap_write_i (tap_write),
      .target_i    (target),
      .hold_i      (hold),
      .adapt_i     (own_adapt),
      .mode_i      (own_lanes.mode),
      .nco_strobe_i(nco_strobe),
      .neighbour_i (neighbour),
      .eq_i        (eq_in),
      .tentative_i (tentative),
      .eq_o        (eq_out),
      .tick_o      (tick),
      .error_o     (error),
      .coef_o      (coef),
      .status_o    (status)
  );

  // stands in for the beam's own interpolator, so that eq_i arrives with the post-equalizer's
  // latency after the same strobes that drive the reference interpolators
  nrc_interp u_own_interp (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .flush_i (flush),
      .lanes_i (own_lanes),
      .strobe_i(nco_strobe),
      .strobe_o(own_strobe)
  );

  logic [POSTEQ_DEPTH-1:0] posteq_valid_q;
  logic signed [EQ_W-1:0] posteq_sample_q[POSTEQ_DEPTH];
  logic posteq_defect_q[POSTEQ_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posteq_valid_q <= '0;
    end else if (flush) begin
      posteq_valid_q <= '0;
    end else begin
      posteq_valid_q <= {posteq_valid_q[POSTEQ_DEPTH-2:0], own_strobe.valid};
    end
  end

  always @(posedge clk) begin
    posteq_sample_q[0] <= EQ_W'($urandom);
    posteq_defect_q[0] <= ($urandom_range(63) == 0);
    for (int i = 1; i < POSTEQ_DEPTH; i++) begin
      posteq_sample_q[i] <= posteq_sample_q[i-1];
      posteq_defect_q[i] <= posteq_defect_q[i-1];
    end
  end

  assign eq_in = '{
          valid: posteq_valid_q[POSTEQ_DEPTH-1],
          defect: posteq_defect_q[POSTEQ_DEPTH-1],
          sample : posteq_sample_q[POSTEQ_DEPTH-1]
      };

  // expected outputs, each with the cycle it is due in
  typedef struct {
    int cycle;
    logic signed [EQ_W-1:0] sample;
    bit defect;
    int selected[NB];
    bit good[NB];
  } expect_t;

  // an output whose z waits one cycle for the taps that stage X2 reads
  typedef struct {
    int cycle;
    logic signed [EQ_W-1:0] y;
    bit defect;
    int window[NB][TAPS];
    bit good[NB];
  } pending_t;

  typedef struct {
    int cycle;
    longint term[NB][TAPS];
    bit frozen[NB];
  } update_t;

  typedef struct {
    int cycle;
    int value;
  } error_expect_t;

  string test;
  int seed;
  int gaps;
  int errors = 0;
  int cycle = 0;
  int strobes = 0;
  int outputs = 0;
  int ticks = 0;
  int decisions = 0;
  int tap_range;
  int unsaturated = 0;
  int tap_changes = 0;
  int error_checks = 0;
  bit run_neighbours;
  bit model_filter;
  typedef struct {
    int cycle;
    int sample;
    bit good;
  } interp_sample_t;
  interp_sample_t interp_samples[NB][$];
  int model_line[NB][XTC_REF_DEPTH];
  bit model_line_good[NB][XTC_REF_DEPTH];
  int model_window[NB][TAPS];
  bit model_good[NB][TAPS];
  bit stop_strobes;
  bit settle[NB];
  bit check_frozen;
  logic signed [EQ_W-1:0] history[$];
  bit defects[$];
  expect_t expected[$];
  expect_t waiting[$];
  pending_t pending[$];
  update_t updates[$];
  bit model_taps;
  longint tap_acc[NB][TAPS];
  longint tap_leak[NB][TAPS];
  longint snap_new[NB][TAPS];
  longint snap_old[NB][TAPS];
  bit model_hold_q;
  int snap_count = 0;
  int flushes = 0;
  int tap_writes = 0;
  int total_strobes = 0;
  bit flush_pulses;
  bit lock_seen[NB];
  bit settle_seen[NB];
  bit active_seen[NB];
  bit active_before[NB];
  bit neighbour_toggles;
  bit drive_run[NB];
  bit drive_lock[NB];
  osr_mode_e drive_mode[NB];
  osr_mode_e own_mode = MODE_4X;
  osr_mode_e neighbour_mode = MODE_4X;
  bit defect_holds;
  int restores = 0;
  int decision_window[NB][TAPS];
  bit decision_good[NB][TAPS];
  error_expect_t error_expected[$];
  bit decision_bits[$];
  xtc_coef_t written[NB][TAPS];

  function automatic void fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  `include "tb_xtc_model.svh"

  // target level of the bit alignment convention, 4-tap and 5-tap
  function automatic int level_of(input bit b0, input bit b1, input bit b2, input bit b3,
                                  input bit b4);
    int s0, s1, s2, s3, s4;
    s0 = b0 ? 1 : -1;
    s1 = b1 ? 1 : -1;
    s2 = b2 ? 1 : -1;
    s3 = b3 ? 1 : -1;
    s4 = b4 ? 1 : -1;
    if (target.five_tap) begin
      return 4 * (int'(target.tap_a) * (s0 + s4) + int'(target.tap_b) * (s1 + s3) +
                  int'(target.tap_c) * s2);
    end
    return 4 * (int'(target.tap_a) * (s0 + s3) + int'(target.tap_b) * (s1 + s2));
  endfunction

  // reference delay line and window of the unit document, one step per input strobe
  function automatic void model_strobe(input int now);
    for (int j = 0; j < NB; j++) begin
      bit present;
      int sample;
      int offset;
      int delta;
      int selected;
      while (interp_samples[j].size() != 0 && interp_samples[j][0].cycle < now - 6) begin
        fail($sformatf(
             "reference of neighbour %0d from cycle %0d was never used",
             j,
             interp_samples[j][0].cycle
             ));
        void'(interp_samples[j].pop_front());
      end
      present = interp_samples[j].size() != 0 && interp_samples[j][0].cycle == now - 6;
      if (present) begin
        interp_sample_t arriving;
        arriving = interp_samples[j].pop_front();
        sample = arriving.sample;
        delta = int'($signed(cfg.skew[j]));
        if (delta > 8) delta = 8;
        if (delta < -8) delta = -8;
        offset   = 13 - delta;
        selected = model_line[j][offset-1];
        for (int i = XTC_REF_DEPTH - 1; i > 0; i--) model_line[j][i] = model_line[j][i-1];
        model_line[j][0] = sample;
        for (int m = TAPS - 1; m > 0; m--) begin
          model_window[j][m] = model_window[j][m-1];
          model_good[j][m]   = model_good[j][m-1];
        end
        model_window[j][0] = selected;
        model_good[j][0]   = model_line_good[j][offset-1];
        for (int i = XTC_REF_DEPTH - 1; i > 0; i--) model_line_good[j][i] = model_line_good[j][i-1];
        model_line_good[j][0] = arriving.good;
      end else begin
        for (int i = 0; i < XTC_REF_DEPTH; i++) begin
          model_line[j][i] = 0;
          model_line_good[j][i] = 1'b0;
        end
        for (int m = 0; m < TAPS; m++) begin
          model_window[j][m] = 0;
          model_good[j][m]   = 1'b0;
        end
      end
    end
  endfunction

  // z of the output released by input strobe n, with the taps as written
  function automatic logic signed [EQ_W-1:0] filter_model(input int n);
    return filter_of(history[n-S], model_window);
  endfunction

  function automatic logic signed [EQ_W-1:0] filter_of(input logic signed [EQ_W-1:0] y,
                                                       input int window[NB][TAPS]);
    longint sum;
    longint z;
    sum = longint'(y) <<< 14;
    if (cfg.subtract) begin
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) begin
          longint tap;
          tap = model_taps ? (tap_acc[j][m] >>> 16) : longint'($signed(written[j][m]));
          sum -= tap * longint'(window[j][m]);
        end
      end
    end
    z = (sum + 8192) >>> 14;
    if (z > 127) z = 127;
    if (z < -128) z = -128;
    return EQ_W'(z);
  endfunction

  // strobes and lanes
  always @(posedge clk) begin
    bit strobe_now;
    strobe_now = !stop_strobes && ((gaps != 0) ? ($urandom_range(3) != 0) : 1'b1);
    nco_strobe <= '{valid: strobe_now, base: 1'($urandom), mu: MU_W'($urandom)};
    own_lanes.valid <= 1'b1;
    own_lanes.defect <= 1'b0;
    own_lanes.mode <= own_mode;
    own_lanes.sample <= {PEQ_W'($urandom), PEQ_W'($urandom)};
    for (int j = 0; j < NB; j++) begin
      neighbour[j].lanes.valid  <= 1'b1;
      neighbour[j].lanes.defect <= neighbour_toggles && ($urandom_range(49) == 0);
      neighbour[j].lanes.mode   <= drive_mode[j];
      neighbour[j].lanes.sample <= {PEQ_W'($urandom), PEQ_W'($urandom)};
      if (neighbour_toggles) begin
        if ($urandom_range(999) == 0) drive_run[j] = !drive_run[j];
        if ($urandom_range(499) == 0) drive_lock[j] = !drive_lock[j];
        if ($urandom_range(1499) == 0) drive_mode[j] = osr_mode_e'(!drive_mode[j]);
        if ($urandom_range(2999) == 0) settle[j] = 1'b1;
        else if ($urandom_range(99) == 0) settle[j] = 1'b0;
      end else begin
        drive_run[j]  = run_neighbours;
        drive_lock[j] = 1'b1;
        drive_mode[j] = neighbour_mode;
      end
      neighbour[j].run <= drive_run[j];
      neighbour[j].phase_lock <= drive_lock[j];
      neighbour[j].settle <= settle[j];
      if (tie_off[j]) neighbour[j] <= '0;
    end
  end

  // defect holds and spans of an unlocked beam, of random length, a new one rarely
  int hold_left = 0;

  int settle_left = 0;

  int unlocked_left = 0;

  always @(posedge clk) begin
    if (hold_left > 0) begin
      hold_left--;
    end else if (defect_holds && $urandom_range(1999) == 0) begin
      hold_left = $urandom_range(300, 20);
    end
    if (settle_left > 0) begin
      settle_left--;
    end else if (defect_holds && $urandom_range(2999) == 0) begin
      settle_left = $urandom_range(200, 10);
    end
    if (unlocked_left > 0) begin
      unlocked_left--;
    end else if (defect_holds && $urandom_range(2499) == 0) begin
      unlocked_left = $urandom_range(400, 20);
    end
    hold.defect <= (hold_left > 0);
    hold.settle <= (settle_left > 0);
    own_adapt   <= (unlocked_left == 0);
  end

  // scoreboard, sampled just before each edge
  always @(negedge clk) begin
    if (rst_n && flush && !model_run) begin
      cycle++;
      flush_cycle();
    end
    if (rst_n && !flush && !model_run) begin
      cycle++;

      if (eq_in.valid) begin
        history.push_back(eq_in.sample);
        defects.push_back(eq_in.defect);
        if (model_filter) model_strobe(cycle);
        if (strobes >= S) begin
          if (model_taps) begin
            pending_t entry;
            entry.cycle = cycle + 1;
            entry.y = history[strobes-S];
            entry.defect = defects[strobes-S];
            entry.window = model_window;
            for (int j = 0; j < NB; j++) entry.good[j] = model_good[j][0];
            pending.push_back(entry);
          end else begin
            expect_t entry;
            entry.cycle  = cycle + PIPE;
            entry.sample = model_filter ? filter_model(strobes) : history[strobes-S];
            entry.defect = defects[strobes-S];
            for (int j = 0; j < NB; j++) begin
              entry.selected[j] = model_window[j][0];
              entry.good[j] = model_good[j][0];
            end
            expected.push_back(entry);
          end
        end
        strobes++;
        total_strobes++;
      end

      if (tick) ticks++;
      if (model_taps) step_taps();
      for (int j = 0; j < NB; j++) begin
        // the interpolator's output register still shows its last result in the first cycle
        // of its flush
        if (model_filter && u_dut.interp_out[j].valid && !active_seen[j] && !active_before[j]) begin
          fail($sformatf("reference of neighbour %0d while it is not running in the same mode", j));
        end
        if (model_filter && u_dut.interp_out[j].valid) begin
          interp_samples[j].push_back('{cycle: cycle,
                                      sample : int'($signed(u_dut.interp_out[j].sample)),
                                      good: !u_dut.interp_out[j].defect && lock_seen[j]});
        end
      end

      if (eq_out.valid) begin
        expect_t want;
        outputs++;
        if (expected.size() == 0) begin
          fail("output with none expected");
        end else begin
          want = expected.pop_front();
          if (want.cycle != cycle)
            fail($sformatf("output in cycle %0d, due in %0d", cycle, want.cycle));
          if (eq_out.sample !== want.sample || eq_out.defect !== want.defect) begin
            fail($sformatf(
                 "output %0d is %0d/%0b, expected %0d/%0b",
                 outputs - 1,
                 eq_out.sample,
                 eq_out.defect,
                 want.sample,
                 want.defect
                 ));
          end
          waiting.push_back(want);
          if (want.sample != 127 && want.sample != -128) unsaturated++;
        end
      end
      if (expected.size() != 0 && expected[0].cycle < cycle) begin
        fail($sformatf("output due in cycle %0d is missing", expected[0].cycle));
        void'(expected.pop_front());
      end

      if (error.valid) begin
        if (error_expected.size() == 0) begin
          fail("error with none expected");
        end else begin
          error_expect_t want;
          want = error_expected.pop_front();
          error_checks++;
          if (want.cycle != cycle || int'(error.value) != want.value) begin
            fail($sformatf(
                 "error %0d in cycle %0d, expected %0d in cycle %0d",
                 error.value,
                 cycle,
                 want.value,
                 want.cycle
                 ));
          end
        end
      end

      snap_count = (snap_count + 1) % 128;

      // what the canceller's neighbour registers hold in the next cycle
      for (int j = 0; j < NB; j++) begin
        lock_seen[j] = neighbour[j].phase_lock;
        active_before[j] = active_seen[j];
        active_seen[j] = neighbour[j].run && (neighbour[j].lanes.mode == own_lanes.mode);
        settle_seen[j] = neighbour[j].settle;
      end

      if (check_frozen) begin
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            if (coef[j][m] !== written[j][m]) begin
              fail($sformatf(
                   "tap %0d of neighbour %0d moved to %h from %h", m, j, coef[j][m], written[j][m]
                   ));
              written[j][m] = coef[j][m];
            end
          end
        end
      end
    end
  end

  // tentative decisions for the outputs, within the store's depth
  always @(posedge clk) begin
    if (!model_run) tentative <= '0;
    if (!model_run && rst_n && !flush && waiting.size() != 0 && (waiting.size() > 20 || $urandom_range(
            3
        ) == 0)) begin
      bit decision;
      int count;
      logic signed [EQ_W-1:0] z;
      expect_t entry;
      decision = 1'($urandom);
      entry = waiting.pop_front();
      z = entry.sample;
      decision_bits.push_back(decision);
      count = decision_bits.size();
      error_expected.push_back('{cycle: cycle + 3,
                               value:
                               level_of
                               (
                                   decision,
                                   count
                                   > 1 ?
                                   decision_bits[count-2]
                                   : 1'b0,
                                   count
                                   > 2 ?
                                   decision_bits[count-3]
                                   : 1'b0,
                                   count
                                   > 3 ?
                                   decision_bits[count-4]
                                   : 1'b0,
                                   count
                                   > 4 ?
                                   decision_bits[count-5]
                                   : 1'b0
                               ) - int'(
                               z
                               )
                               });
      tentative <= '{valid: 1'b1, bit_value: decision};
      if (model_taps) schedule_update(entry, error_expected[$].value);
      decisions++;
    end
  end

  // the update lands at the edge that closes cycle d + 4, d being the cycle of the read
  function automatic void schedule_update(input expect_t entry, input int shared_error);
    update_t update;
    longint  e;
    e = -shared_error;
    update.cycle = cycle + 5;
    for (int j = 0; j < NB; j++) begin
      for (int m = TAPS - 1; m > 0; m--) begin
        decision_window[j][m] = decision_window[j][m-1];
        decision_good[j][m]   = decision_good[j][m-1];
      end
      decision_window[j][0] = entry.selected[j];
      decision_good[j][0] = entry.good[j];
      update.frozen[j] = !cfg.adapt || !cfg.subtract || entry.defect;
      for (int m = 0; m < TAPS; m++) begin
        update.term[j][m] = ((e * longint'(decision_window[j][m])) <<< 14) >>> cfg.mu_shift;
        if (!decision_good[j][m]) update.frozen[j] = 1'b1;
      end
    end
    updates.push_back(update);
  endfunction

  // taps of the cycle just ended, then the values they take at its closing edge
  function automatic void step_taps();
    bit restore;
    bit snap_take;
    bit apply;
    update_t update;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (longint'($signed(coef[j][m])) != (tap_acc[j][m] >>> 16)) begin
          fail($sformatf(
               "tap %0d of neighbour %0d is %0d, expected %0d",
               m,
               j,
               $signed(
                   coef[j][m]
               ),
               tap_acc[j][m] >>> 16
               ));
          tap_acc[j][m] = longint'($signed(coef[j][m])) <<< 16;
        end
      end
    end
    while (pending.size() != 0 && pending[0].cycle == cycle) begin
      pending_t entry;
      expect_t  want;
      entry = pending.pop_front();
      want.cycle = entry.cycle - 1 + PIPE;
      want.sample = filter_of(entry.y, entry.window);
      want.defect = entry.defect;
      for (int j = 0; j < NB; j++) begin
        want.selected[j] = entry.window[j][0];
        want.good[j] = entry.good[j];
      end
      expected.push_back(want);
    end
    apply = updates.size() != 0 && updates[0].cycle == cycle;
    if (apply) update = updates.pop_front();
    restore   = hold.defect && !model_hold_q;
    snap_take = (snap_count == 127) && !hold.defect && !model_hold_q && !flush;
    if (flush) begin
      restore = 1'b0;
      apply   = 1'b0;
    end
    if (restore) restores++;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        longint next;
        bit written_now;
        written_now = tap_write.write && (tap_write.neighbour == 1'(j)) &&
            (tap_write.index == 3'(m));
        next = tap_acc[j][m];
        if (settle_seen[j]) begin
          next = 0;
        end else if (written_now) begin
          next = longint'($signed(tap_write.value)) <<< 16;
          tap_writes++;
        end else if (restore) begin
          next = snap_old[j][m] <<< 16;
        end else if (apply && !update.frozen[j] && !hold.defect && !hold.settle && own_adapt) begin
          next = tap_acc[j][m] + update.term[j][m] - tap_leak[j][m];
          if (next > 64'sd2147483647) next = 64'sd2147483647;
          if (next < -64'sd2147483648) next = -64'sd2147483648;
          if ((next >>> 16) != (tap_acc[j][m] >>> 16)) tap_changes++;
        end
        if (settle_seen[j]) begin
          snap_old[j][m] = 0;
          snap_new[j][m] = 0;
        end else if (written_now) begin
          snap_old[j][m] = longint'($signed(tap_write.value));
          snap_new[j][m] = snap_old[j][m];
        end else if (snap_take) begin
          snap_old[j][m] = snap_new[j][m];
          snap_new[j][m] = tap_acc[j][m] >>> 16;
        end
        tap_leak[j][m] = (cfg.leak_shift == 0) ? 0 : (tap_acc[j][m] >>> cfg.leak_shift);
        tap_acc[j][m]  = next;
      end
    end
    model_hold_q = flush ? 1'b0 : hold.defect;
  endfunction

  // results still in the output registers are visible in the flush cycle, then the pipelines,
  // the store and the decision history start again while the taps stay
  function automatic void flush_cycle();
    if (eq_out.valid) begin
      if (expected.size() == 0 || expected[0].cycle != cycle) begin
        fail("output in a flush cycle with none due");
      end else begin
        expect_t want;
        want = expected.pop_front();
        outputs++;
        if (eq_out.sample !== want.sample) fail("output in the flush cycle differs");
      end
    end
    if (error.valid) begin
      if (error_expected.size() == 0 || error_expected[0].cycle != cycle) begin
        fail("error in a flush cycle with none due");
      end else begin
        error_expect_t want;
        want = error_expected.pop_front();
        error_checks++;
        if (int'(error.value) != want.value) fail("error in the flush cycle differs");
      end
    end
    if (tick) ticks++;
    if (model_taps) step_taps();
    snap_count = 0;
    flushes++;
    history.delete();
    defects.delete();
    strobes = 0;
    expected.delete();
    waiting.delete();
    pending.delete();
    updates.delete();
    error_expected.delete();
    decision_bits.delete();
    for (int j = 0; j < NB; j++) begin
      interp_samples[j].delete();
      for (int i = 0; i < XTC_REF_DEPTH; i++) begin
        model_line[j][i] = 0;
        model_line_good[j][i] = 1'b0;
      end
      for (int m = 0; m < TAPS; m++) begin
        model_window[j][m] = 0;
        model_good[j][m] = 1'b0;
        decision_window[j][m] = 0;
        decision_good[j][m] = 1'b0;
      end
      lock_seen[j] = neighbour[j].phase_lock;
      settle_seen[j] = neighbour[j].settle;
      active_before[j] = active_seen[j];
      active_seen[j] = neighbour[j].run && (neighbour[j].lanes.mode == own_lanes.mode);
    end
  endfunction

  task automatic write_tap(input int j, input int m, input xtc_coef_t value);
    @(posedge clk);
    tap_write <= '{write: 1'b1, neighbour: 1'(j), index: 3'(m), value: value};
    @(posedge clk);
    tap_write <= '0;
    @(posedge clk);
    if (coef[j][m] !== value)
      fail($sformatf("tap %0d/%0d reads %h after writing %h", j, m, coef[j][m], value));
    written[j][m] = value;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "absent";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 0;
    if ($test$plusargs("own_mode=1")) own_mode = MODE_8X;
    neighbour_mode = own_mode;
    tap_range = (test == "model" || test == "filter" || test == "adapt" || test == "restore" || test == "neighbours" ||
                 test == "flush" || test == "collide") ?
        32'h0800 : 32'h3000;
    if (test == "model" && $test$plusargs("full_range=1")) tap_range = 32'h8000;
    void'($urandom(seed));

    cfg = '{subtract: 1'b1, adapt: 1'b1, mu_shift: 5'd4, leak_shift: 5'd20, skew: '0};
    tap_write = '0;
    target = '{tap_a: 4'd3, tap_b: 4'd4, tap_c: 4'd0, five_tap: 1'b0, min_run3: 1'b1};
    defect_holds = 1'b0;
    neighbour_toggles = 1'b0;
    run_neighbours = 1'b0;
    model_filter = 1'b0;
    model_taps = 1'b0;
    for (int j = 0; j < NB; j++) begin
      for (int i = 0; i < XTC_REF_DEPTH; i++) model_line[j][i] = 0;
      for (int m = 0; m < TAPS; m++) model_window[j][m] = 0;
    end
    check_frozen = 1'b0;
    stop_strobes = 1'b0;
    for (int j = 0; j < NB; j++) begin
      settle[j] = 1'b0;
      for (int m = 0; m < TAPS; m++) written[j][m] = '0;
    end
    model_run  = test == "model";
    tie_off[0] = model_run && $test$plusargs("one_side=1");
    tie_off[1] = 1'b0;
    if (model_run) model_open();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        write_tap(j, m, xtc_coef_t'(int'($urandom_range(2 * tap_range)) - tap_range));
      end
    end

    case (test)
      // absent references clear the windows, so the written taps subtract nothing
      "absent": begin
        cfg.skew = {5'sd8, -5'sd8};
        check_frozen = 1'b1;
        run_cycles(20000);
      end
      // present references with subtraction off: z = y and the taps never move
      "subtract_off": begin
        cfg.subtract = 1'b0;
        cfg.skew = {-5'sd3, 5'sd7};
        run_neighbours = 1'b1;
        check_frozen = 1'b1;
        run_cycles(20000);
      end
      // a neighbour swap clears its taps, and a write during it leaves them at zero
      "clear_write": begin
        cfg.subtract   = 1'b0;
        run_neighbours = 1'b1;
        run_cycles(500);
        settle[1] = 1'b1;
        run_cycles(4);
        for (int m = 0; m < TAPS; m++) begin
          if (coef[1][m] !== '0) fail($sformatf("tap %0d of neighbour 1 not cleared", m));
          if (coef[0][m] !== written[0][m]) fail($sformatf("tap %0d of neighbour 0 moved", m));
        end
        @(posedge clk);
        tap_write <= '{write: 1'b1, neighbour: 1'b1, index: 3'd2, value: 16'h1234};
        @(posedge clk);
        tap_write <= '0;
        run_cycles(2);
        if (coef[1][2] !== '0) fail("a write during the clear changed the tap");
        settle[1] = 1'b0;
        run_cycles(2000);
      end
      // present references with fixed taps: z against the filter of the unit document
      "filter": begin
        int skew_lower;
        int skew_upper;
        if (!$value$plusargs("skew_lower=%d", skew_lower)) skew_lower = 0;
        if (!$value$plusargs("skew_upper=%d", skew_upper)) skew_upper = 0;
        cfg.adapt = 1'b0;
        cfg.skew = {5'(skew_upper), 5'(skew_lower)};
        model_filter = 1'b1;
        run_neighbours = 1'b1;
        check_frozen = 1'b1;
        run_cycles(20000);
      end
      // taps adapting from the written values: z and every tap in every cycle
      "adapt", "restore", "neighbours", "flush", "collide": begin
        cfg.mu_shift = 5'd8;
        cfg.leak_shift = 5'd8;
        cfg.skew = {5'sd2, -5'sd5};
        for (int j = 0; j < NB; j++) begin
          for (int m = 0; m < TAPS; m++) begin
            tap_acc[j][m] = longint'($signed(written[j][m])) <<< 16;
            tap_leak[j][m] = (cfg.leak_shift == 0) ? 0 : (tap_acc[j][m] >>> cfg.leak_shift);
            snap_new[j][m] = longint'($signed(written[j][m]));
            snap_old[j][m] = snap_new[j][m];
            decision_window[j][m] = 0;
            decision_good[j][m] = 1'b0;
          end
        end
        model_hold_q = hold.defect;
        defect_holds = (test == "restore");
        neighbour_toggles = (test == "neighbours");
        model_taps = 1'b1;
        model_filter = 1'b1;
        run_neighbours = 1'b1;
        if (test == "collide") begin
          repeat (300) begin
            run_cycles($urandom_range(80, 20));
            tap_write <= '{
                write: 1'b1,
                neighbour: 1'($urandom),
                index: 3'($urandom_range(TAPS - 1)),
                value: xtc_coef_t'(int'($urandom_range(2 * tap_range)) - tap_range)
            };
            @(posedge clk);
            tap_write <= '0;
          end
        end else if (test == "flush") begin
          repeat (10) begin
            run_cycles($urandom_range(2500, 500));
            flush <= 1'b1;
            run_cycles($urandom_range(3, 1));
            flush <= 1'b0;
          end
        end else begin
          run_cycles((test == "restore") ? 40000 : 20000);
        end
        defect_holds = 1'b0;
      end
      "model": model_test();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // drain the pipeline and the decisions
    stop_strobes = 1'b1;
    repeat (200) @(posedge clk);

    if (total_strobes < 1000) fail($sformatf("only %0d strobes", total_strobes));
    if (flushes == 0 && outputs != strobes - S) begin
      fail($sformatf("%0d outputs for %0d strobes", outputs, strobes));
    end
    if (ticks != total_strobes) fail($sformatf("%0d ticks for %0d strobes", ticks, total_strobes));
    if (test == "flush" && flushes < 5) fail($sformatf("only %0d flush cycles", flushes));
    if (test == "collide" && tap_writes < 250) fail($sformatf("only %0d tap writes", tap_writes));
    if (error_checks == 0) fail("no error was checked");
    if (model_taps && tap_changes < 1000)
      fail($sformatf("the taps changed %0d times", tap_changes));
    if (test == "restore" && restores < 5) fail($sformatf("only %0d restores", restores));
    if (model_filter && unsaturated < outputs / 2) begin
      fail($sformatf("only %0d of %0d outputs inside the rails", unsaturated, outputs));
    end
    $display(
        "%s: %0d cycles, %0d strobes, %0d outputs (%0d inside the rails), %0d errors checked, %0d tap changes",
        test, cycle, total_strobes, outputs, unsaturated, error_checks, tap_changes);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(10 * MAX_CYCLES);
    $fatal(1, "TEST FAILED: time limit");
  end

endmodule
