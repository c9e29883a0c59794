// The post-equalizer, the canceller, the detector and the soft-output unit are connected as in
// a beam of nrc_rdc4. Strobes, holds, flushes, neighbours and the canceller settings are free.
// The target and the SOVA settings change only together with a flush.
module nrc_detect_xtc_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
  import nrc_timing_pkg::nco_strobe_t;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input lms_cfg_t       lms_cfg_i,
    input xtc_cfg_t       xtc_cfg_i,
    input xtc_tap_write_t tap_write_i,
    input target_cfg_t    target_i,
    input sova_cfg_t      sova_cfg_i,
    input hold_t          hold_i,
    input logic           adapt_i,
    input osr_mode_e      mode_i,
    input nco_strobe_t    nco_strobe_i,
    input xtc_neighbour_t neighbour_i [XTC_NEIGHBOURS],
    input strobe_t        strobe_i,
    input logic           reacquire_i
);

  localparam int unsigned LATENCY = DETECT_LATENCY + XTC_LATENCY;
  localparam int unsigned COUNT_W = 8;

  eq_sample_t  equalized;
  eq_sample_t  detect_sample;
  logic        tick;
  lms_error_t  xtc_error;
  tentative_t  tentative;
  acs_step_t   step;
  best_state_t best;
  soft_bit_t   bit_out;

  nrc_posteq #(
      .EXTERNAL_ERROR(1'b1)
  ) u_posteq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .cfg_i      (lms_cfg_i),
      .target_i   (target_i),
      .hold_i     (hold_i),
      .adapt_i    (adapt_i),
      .strobe_i   (strobe_i),
      .tentative_i(tentative),
      .error_i    (xtc_error),
      .eq_o       (equalized),
      .error_o    (),
      .coef_o     ()
  );

  nrc_xtc u_xtc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cfg_i       (xtc_cfg_i),
      .tap_write_i (tap_write_i),
      .target_i    (target_i),
      .hold_i      (hold_i),
      .adapt_i     (adapt_i),
      .mode_i      (mode_i),
      .nco_strobe_i(nco_strobe_i),
      .neighbour_i (neighbour_i),
      .eq_i        (equalized),
      .tentative_i (tentative),
      .eq_o        (detect_sample),
      .tick_o      (tick),
      .error_o     (xtc_error),
      .coef_o      (),
      .status_o    ()
  );

  nrc_viterbi u_viterbi (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .target_i   (target_i),
      .eq_i       (detect_sample),
      .tentative_o(tentative),
      .step_o     (step),
      .best_o     (best)
  );

  nrc_sova #(
      .LATENCY(LATENCY),
      .TICKED (1'b1)
  ) u_sova (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .target_i   (target_i),
      .cfg_i      (sova_cfg_i),
      .eq_i       (detect_sample),
      .tick_i     (tick),
      .reacquire_i(reacquire_i),
      .step_i     (step),
      .best_i     (best),
      .bit_o      (bit_out)
  );

  // input rules
  logic        started_q = 1'b0;
  target_cfg_t target_q;
  sova_cfg_t   sova_cfg_q;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    target_q   <= target_i;
    sova_cfg_q <= sova_cfg_i;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (started_q && !flush_i) assume (target_i == target_q && sova_cfg_i == sova_cfg_q);
  end

  // expected output cycle of every tick
  logic accept;
  logic [COUNT_W-1:0] ticks_q;
  logic [1:0] due_q;

  assign accept = tick && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q <= '0;
      due_q   <= '0;
    end else if (flush_i) begin
      ticks_q <= '0;
      due_q   <= '0;
    end else begin
      due_q <= {due_q[0], accept && ticks_q == COUNT_W'(LATENCY)};
      if (accept && ticks_q != COUNT_W'(LATENCY)) ticks_q <= ticks_q + 1'b1;
    end
  end

  // ticks owed a bit
  logic [COUNT_W-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else if (flush_i) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + COUNT_W'(accept) - COUNT_W'(bit_out.valid);
    end
  end

  // contracts of the pairing stores and the re-serializer
  logic posteq_read_ok, posteq_write_ok, xtc_read_ok, xtc_write_ok, bit_ready, bit_room;
  logic decision_ready, decision_room;

  assign posteq_read_ok = !(xtc_error.valid && u_posteq.count_q == '0);
  assign posteq_write_ok = !(u_posteq.push && !u_posteq.write);
  assign xtc_read_ok = !(tentative.valid && u_xtc.count_q == '0);
  assign xtc_write_ok = !(u_xtc.push && !u_xtc.write);
  assign bit_ready = !u_sova.u_output.pop_q || !u_sova.u_output.fifo_empty;
  assign bit_room = !u_sova.u_output.scale_valid_q || !u_sova.u_output.fifo_full ||
      u_sova.u_output.pop_q;
  assign decision_ready = !u_sova.u_output.pop_q ||
      u_sova.u_output.g_ticks.decision_write_q != u_sova.u_output.g_ticks.decision_read_q;
  assign decision_room = !u_sova.u_output.g_ticks.decide_q ||
      u_sova.u_output.g_ticks.decision_write_q != {
    ~u_sova.u_output.g_ticks.decision_read_q[4], u_sova.u_output.g_ticks.decision_read_q[3:0]
  } || u_sova.u_output.pop_q;

  // strobes between the canceller input and the detector: the main delay, the filter
  // pipeline and the canceller output
  logic [COUNT_W-1:0] main_fill;
  logic [COUNT_W-1:0] filter_count;
  logic [COUNT_W-1:0] in_canceller;
  logic main_ordered;

  always_comb begin
    main_ordered = 1'b1;
    for (int i = 1; i < XTC_MAIN_DELAY; i++) begin
      if (u_xtc.main_q[i].valid && !u_xtc.main_q[i-1].valid) main_ordered = 1'b0;
    end
    main_fill = '0;
    for (int i = 0; i < XTC_MAIN_DELAY; i++) main_fill += COUNT_W'(u_xtc.main_q[i].valid);
    filter_count = COUNT_W'($countones(u_xtc.filter_valid_q));
    in_canceller = main_fill + filter_count + COUNT_W'(detect_sample.valid);
  end

  // strobes in the detector up to the best state pick, as in detect_latency
  logic pair_open;
  logic [COUNT_W-1:0] to_best;
  logic [COUNT_W-1:0] in_detector;

  assign pair_open = u_viterbi.u_bm.parity_q ^ u_viterbi.u_bm.in_valid_q ^
      u_viterbi.u_bm.err_valid_q ^ u_viterbi.u_bm.bm_valid_q;

  always_comb begin
    to_best = COUNT_W'(u_viterbi.u_bm.in_valid_q) + COUNT_W'(u_viterbi.u_bm.err_valid_q) +
        COUNT_W'(u_viterbi.u_bm.bm_valid_q) + COUNT_W'(pair_open);
    to_best += 2 * (COUNT_W'(u_viterbi.u_bm.bm4_valid_q) + COUNT_W'(u_viterbi.u_bm.out_valid_q) +
                    COUNT_W'(u_viterbi.u_acs.sum_valid_q) + COUNT_W'(step.valid) +
                    COUNT_W'($countones(
        u_viterbi.u_best.valid_q
    )));
    in_detector = to_best + 2 * COUNT_W'(u_sova.u_memory.step_count_q) +
        COUNT_W'(u_sova.u_memory.out_valid_q) + COUNT_W'(u_sova.u_memory.pending_valid_q) +
        COUNT_W'(u_sova.u_output.guard_valid_q) + COUNT_W'(u_sova.u_output.scale_valid_q);
  end

  // bits in the re-serializer and decisions in the erasure queue
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] decisions;
  logic [COUNT_W-1:0] detected;

  // pointer distances, taken modulo the pointer width
  logic [FIFO_PTR_W:0] held_gap;
  logic [4:0] decision_gap;

  assign held_gap = u_sova.u_output.write_ptr_q - u_sova.u_output.read_ptr_q;
  assign decision_gap = u_sova.u_output.g_ticks.decision_write_q -
      u_sova.u_output.g_ticks.decision_read_q;
  assign held = COUNT_W'(held_gap);
  assign decisions = COUNT_W'(decision_gap);
  assign detected = ticks_q + COUNT_W'(tick) - in_canceller;

  // detector strobes since the flush, past every fill of the detector once saturated
  localparam int unsigned STROBES_SAT = 127;

  logic [COUNT_W-1:0] strobes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobes_q <= '0;
    end else if (flush_i) begin
      strobes_q <= '0;
    end else if (detect_sample.valid && strobes_q != COUNT_W'(STROBES_SAT)) begin
      strobes_q <= strobes_q + 1'b1;
    end
  end

  // a radix-4 step takes two cycles, so steps are never in adjacent stages
  logic [COUNT_W-1:0] passed_best;
  logic [5:0] step_chain;

  assign passed_best = strobes_q - to_best;
  assign step_chain  = {u_viterbi.u_best.valid_q, step.valid, u_viterbi.u_acs.sum_valid_q};

  always_comb begin
    if (started_q && rst_ni) begin
      a_bit_when_due : assert (bit_out.valid == due_q[1]);
      a_owed_bound : assert (owed_q <= COUNT_W'(LATENCY + 2));
      a_posteq_read : assert (posteq_read_ok);
      a_posteq_write : assert (posteq_write_ok);
      a_xtc_read : assert (xtc_read_ok);
      a_xtc_write : assert (xtc_write_ok);
      a_bit_ready : assert (bit_ready);
      a_bit_room : assert (bit_room);
      a_decision_ready : assert (decision_ready);
      a_decision_room : assert (decision_room);

      // helpers for the induction
      a_tick_count : assert (ticks_q == COUNT_W'(u_sova.u_output.g_ticks.tick_fill_q));
      a_tick_bound : assert (ticks_q <= COUNT_W'(LATENCY));
      a_pop_due : assert (u_sova.u_output.pop_q == due_q[0]);
      a_due_after_fill : assert (due_q == '0 || ticks_q == COUNT_W'(LATENCY));
      a_owed_count : assert (owed_q == ticks_q + COUNT_W'(due_q[0]) + COUNT_W'(due_q[1]));
      a_tick_strobe : assert (tick == u_xtc.tick_q);
      a_path_fill_bound : assert (u_sova.u_memory.step_count_q <= PATH_STEP_FILL);
      a_tentative_fill_bound : assert (u_viterbi.step_count_q <= TENT_STEP_FILL);
      a_strobes_kept :
      assert (owed_q + COUNT_W'(tick) == in_canceller + in_detector + held +
              COUNT_W'(bit_out.valid));
      a_held_bound : assert (held <= COUNT_W'(FIFO_DEPTH));
      a_xtc_count :
      assert (COUNT_W'(u_xtc.count_q) == COUNT_W'(detect_sample.valid) + to_best +
              2 * COUNT_W'(u_viterbi.step_count_q) + COUNT_W'(tentative.valid) +
              COUNT_W'(u_viterbi.pending_q.valid));
      a_posteq_count :
      assert (COUNT_W'(u_posteq.count_q) == COUNT_W'(equalized.valid) + main_fill + filter_count +
              COUNT_W'(u_xtc.count_q) + COUNT_W'(u_xtc.error_valid_q[1]) +
              COUNT_W'(u_xtc.error_valid_q[2]));
      a_detected : assert (in_canceller <= ticks_q + COUNT_W'(tick));
      a_guard_fill :
      assert (COUNT_W'(u_sova.u_output.g_ticks.strobe_fill_q) ==
              (detected < COUNT_W'(GUARD_MAX) ? detected : COUNT_W'(GUARD_MAX)));
      a_decisions :
      assert (decisions + COUNT_W'(u_sova.u_output.g_ticks.decide_q) ==
              COUNT_W'(u_sova.u_output.pop_q) +
              (detected < COUNT_W'(GUARD_MAX) ? '0 : detected - COUNT_W'(GUARD_MAX)));
      if (ticks_q != COUNT_W'(LATENCY)) begin
        a_no_pop : assert (!u_sova.u_output.pop_q);
        a_no_read : assert (u_sova.u_output.read_ptr_q == '0);
        a_no_decision_read : assert (u_sova.u_output.g_ticks.decision_read_q == '0);
      end
      a_main_order : assert (main_ordered);
      a_strobes_bound : assert (strobes_q <= COUNT_W'(STROBES_SAT));
      if (strobes_q != COUNT_W'(STROBES_SAT)) begin
        a_steps_paired : assert (!passed_best[0]);
      end
      a_strobes_passed : assert (strobes_q >= to_best);
      if (ticks_q != COUNT_W'(LATENCY)) begin
        a_strobes_counted : assert (strobes_q == detected);
      end else begin
        a_strobes_full : assert (strobes_q >= detected);
      end
      a_step_spacing : assert ((step_chain & (step_chain >> 1)) == '0);
      a_tentative_pending : assert (!(u_viterbi.pending_q.valid && u_viterbi.u_best.valid_q[3]));
      a_path_pending : assert (!(u_sova.u_memory.pending_valid_q && u_viterbi.u_best.valid_q[3]));
      a_tentative_fill :
      assert (COUNT_W'(u_viterbi.step_count_q) == (passed_best >= 2 * COUNT_W'(TENT_STEP_FILL) ?
              COUNT_W'(TENT_STEP_FILL) : passed_best >> 1));
      a_path_fill :
      assert (COUNT_W'(u_sova.u_memory.step_count_q) == (passed_best >= 2 * COUNT_W'(PATH_STEP_FILL) ?
              COUNT_W'(PATH_STEP_FILL) : passed_best >> 1));
      if (main_fill != COUNT_W'(XTC_MAIN_DELAY)) begin
        a_main_filling : assert (u_xtc.filter_valid_q == '0 && !detect_sample.valid);
        a_main_only : assert (ticks_q + COUNT_W'(tick) == main_fill);
      end
    end
  end

endmodule
