`include "nrc_assert.svh"

module nrc_sova_output
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
#(
    parameter int unsigned LATENCY = DETECT_LATENCY,
    parameter bit TICKED = 1'b0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       min_run3_i,
    input  sova_cfg_t  cfg_i,
    input  eq_sample_t eq_i,
    input  logic       tick_i,
    input  logic       reacquire_i,
    input  logic       valid_i,
    input  logic       bit_i,
    input  rel_t       rel_i,
    output soft_bit_t  bit_o
);

  localparam int unsigned FILL_W = $clog2(LATENCY + 1);
  localparam int unsigned MAG_MAX = LLR_MAX;

  logic unused_sample;
  assign unused_sample = ^eq_i.sample;

  // the fade settings belong to the beam's fade flag
  logic unused_fade;
  assign unused_fade = ^{cfg_i.fade_rise, cfg_i.fade_level};

  // run-length guard
  logic last_bit_q;
  logic [1:0] run_q;
  logic guard_flip;
  logic guard_bit;
  logic [1:0] min_run;

  assign min_run    = min_run3_i ? 2'd3 : 2'd2;
  assign guard_flip = (bit_i != last_bit_q) && (run_q < min_run);
  assign guard_bit  = guard_flip ? last_bit_q : bit_i;

  logic guard_valid_q;
  logic guard_bit_q;
  rel_t guard_rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bit_q    <= 1'b0;
      run_q         <= 2'd3;
      guard_valid_q <= 1'b0;
      guard_bit_q   <= 1'b0;
      guard_rel_q   <= '0;
    end else if (flush_i) begin
      last_bit_q    <= 1'b0;
      run_q         <= 2'd3;
      guard_valid_q <= 1'b0;
    end else begin
      guard_valid_q <= valid_i;
      if (valid_i) begin
        guard_bit_q <= guard_bit;
        guard_rel_q <= guard_flip ? '0 : rel_i;
        last_bit_q  <= guard_bit;
        if (guard_bit != last_bit_q) begin
          run_q <= 2'd1;
        end else if (run_q != 2'd3) begin
          run_q <= run_q + 2'd1;
        end
      end
    end
  end

  // llr scaling
  logic scale_valid_q;
  logic scale_bit_q;
  logic [LLR_PROD_W-1:0] scale_product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q   <= 1'b0;
      scale_bit_q     <= 1'b0;
      scale_product_q <= '0;
    end else if (flush_i) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= guard_valid_q;
      if (guard_valid_q) begin
        scale_bit_q     <= guard_bit_q;
        scale_product_q <= LLR_PROD_W'(guard_rel_q) * LLR_PROD_W'(cfg_i.llr_scale);
      end
    end
  end

  // saturation and sign
  logic [LLR_PROD_W-LLR_SHIFT-1:0] shifted;
  logic [LLR_W-1:0] magnitude;
  llr_t llr;

  assign shifted   = ($bits(shifted))'(scale_product_q >> LLR_SHIFT);
  assign magnitude = (shifted > ($bits(shifted))'(MAG_MAX)) ? LLR_W'(MAG_MAX) : LLR_W'(shifted);
  assign llr       = scale_bit_q ? -magnitude : magnitude;

  // re-serializer
  typedef struct packed {
    logic bit_value;
    llr_t llr;
  } entry_t;

  entry_t fifo_q[FIFO_DEPTH];
  logic [FIFO_PTR_W:0] write_ptr_q;
  logic [FIFO_PTR_W:0] read_ptr_q;
  logic fifo_empty;
  logic fifo_full;

  assign fifo_empty = write_ptr_q == read_ptr_q;
  assign fifo_full  = write_ptr_q == {~read_ptr_q[FIFO_PTR_W], read_ptr_q[FIFO_PTR_W-1:0]};

  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      fifo_q[write_ptr_q[FIFO_PTR_W-1:0]] <= '{bit_value: scale_bit_q, llr: llr};
    end
  end

  // strobe count, unreliable and defect histories, erasure window
  logic accept;
  logic count_accept;
  logic pop_q;
  logic erasure;
  logic bit_defect;

  assign accept = eq_i.valid && !flush_i;

  if (!TICKED) begin : g_strobes
    logic [FILL_W-1:0] fill_q;
    logic [DEFECT_HIST-1:0] history_q;
    logic [DETECT_LATENCY:0] defect_history_q;
    logic [DEFECT_HIST-1:0] mask_d;
    logic [DEFECT_HIST-1:0] mask_q;

    assign count_accept = accept;

    // without ticks the latency is the detector's own
    if (LATENCY != DETECT_LATENCY) begin : g_latency_check
      $fatal(1, "nrc_sova_output: LATENCY needs TICKED");
    end

    always_comb begin
      for (int i = 0; i < DEFECT_HIST; i++) begin
        mask_d[i] = (i + int'(cfg_i.guard_pre) >= DETECT_LATENCY) &&
            (i <= DETECT_LATENCY + int'(cfg_i.guard_post));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q           <= '0;
        history_q        <= '0;
        defect_history_q <= '0;
        mask_q           <= '0;
        pop_q            <= 1'b0;
      end else begin
        mask_q <= mask_d;
        if (flush_i) begin
          fill_q           <= '0;
          history_q        <= '0;
          defect_history_q <= '0;
          pop_q            <= 1'b0;
        end else begin
          pop_q <= accept && (fill_q == FILL_W'(DETECT_LATENCY));
          if (accept) begin
            history_q <= {history_q[DEFECT_HIST-2:0], eq_i.defect || reacquire_i};
            defect_history_q <= {defect_history_q[DETECT_LATENCY-1:0], eq_i.defect};
            if (fill_q != FILL_W'(DETECT_LATENCY)) fill_q <= fill_q + 1'b1;
          end
        end
      end
    end

    assign erasure = |(history_q & mask_q);
    assign bit_defect = defect_history_q[DETECT_LATENCY];

    logic unused_tick;
    assign unused_tick = tick_i;

    `NRC_ASSERT(unreliable_erased, pop_q && !flush_i && history_q[DETECT_LATENCY] |=> bit_o.erasure,
                clk_i, rst_ni)
  end else begin : g_ticks
    // the histories follow the detector's own strobes and the bits leave on the ticks. Each
    // bit's erasure and defect flag are decided once the strobes of the widest guard after it
    // have arrived, and wait in a small queue for the tick that releases the bit.
    localparam int unsigned WINDOW = 2 * GUARD_MAX + 1;
    localparam int unsigned GUARD_FILL_W = $clog2(GUARD_MAX + 1);
    localparam int unsigned DECISION_DEPTH = 16;
    localparam int unsigned DECISION_PTR_W = $clog2(DECISION_DEPTH);

    typedef struct packed {
      logic erasure;
      logic defect;
    } decision_t;

    logic [GUARD_FILL_W-1:0] strobe_fill_q;
    logic [FILL_W-1:0] tick_fill_q;
    logic [WINDOW-1:0] history_q;
    logic [GUARD_MAX:0] defect_history_q;
    logic [WINDOW-1:0] mask_d;
    logic [WINDOW-1:0] mask_q;
    logic decide_q;
    logic tick_accept;
    decision_t decision_q[DECISION_DEPTH];
    logic [DECISION_PTR_W:0] decision_write_q;
    logic [DECISION_PTR_W:0] decision_read_q;
    decision_t decision_head;

    assign tick_accept  = tick_i && !flush_i;
    assign count_accept = tick_accept;

    always_comb begin
      for (int i = 0; i < WINDOW; i++) begin
        mask_d[i] = (i + int'(cfg_i.guard_pre) >= GUARD_MAX) &&
            (i <= GUARD_MAX + int'(cfg_i.guard_post));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        strobe_fill_q    <= '0;
        tick_fill_q      <= '0;
        history_q        <= '0;
        defect_history_q <= '0;
        mask_q           <= '0;
        decide_q         <= 1'b0;
        pop_q            <= 1'b0;
        decision_write_q <= '0;
        decision_read_q  <= '0;
      end else begin
        mask_q <= mask_d;
        if (flush_i) begin
          strobe_fill_q    <= '0;
          tick_fill_q      <= '0;
          history_q        <= '0;
          defect_history_q <= '0;
          decide_q         <= 1'b0;
          pop_q            <= 1'b0;
          decision_write_q <= '0;
          decision_read_q  <= '0;
        end else begin
          decide_q <= accept && (strobe_fill_q == GUARD_FILL_W'(GUARD_MAX));
          if (accept) begin
            history_q <= {history_q[WINDOW-2:0], eq_i.defect || reacquire_i};
            defect_history_q <= {defect_history_q[GUARD_MAX-1:0], eq_i.defect};
            if (strobe_fill_q != GUARD_FILL_W'(GUARD_MAX)) strobe_fill_q <= strobe_fill_q + 1'b1;
          end
          pop_q <= tick_accept && (tick_fill_q == FILL_W'(LATENCY));
          if (tick_accept && (tick_fill_q != FILL_W'(LATENCY))) tick_fill_q <= tick_fill_q + 1'b1;
          if (decide_q) decision_write_q <= decision_write_q + 1'b1;
          if (pop_q) decision_read_q <= decision_read_q + 1'b1;
        end
      end
    end

    // entries need no reset, the pointers guard every read
    always_ff @(posedge clk_i) begin
      if (decide_q) begin
        decision_q[decision_write_q[DECISION_PTR_W-1:0]] <= '{
            erasure: |(history_q & mask_q),
            defect: defect_history_q[GUARD_MAX]
        };
      end
    end

    assign decision_head = decision_q[decision_read_q[DECISION_PTR_W-1:0]];
    assign erasure = decision_head.erasure;
    assign bit_defect = decision_head.defect;

    `NRC_ASSERT(decision_ready, pop_q |-> (decision_write_q != decision_read_q), clk_i, rst_ni)
    `NRC_ASSERT(decision_room,
                decide_q |-> (decision_write_q != {
                              ~decision_read_q[DECISION_PTR_W], decision_read_q[DECISION_PTR_W-1:0]
                              }) || pop_q,
                clk_i, rst_ni)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (scale_valid_q) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop_q) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  // output
  entry_t head;

  assign head = fifo_q[read_ptr_q[FIFO_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_o <= '0;
    end else if (flush_i) begin
      bit_o.valid <= 1'b0;
    end else begin
      bit_o.valid <= pop_q;
      if (pop_q) begin
        bit_o.bit_value <= head.bit_value;
        bit_o.llr       <= erasure ? '0 : head.llr;
        bit_o.erasure   <= erasure;
        bit_o.defect    <= bit_defect;
      end
    end
  end

  // checks
  `NRC_ASSERT(bit_ready, pop_q |-> !fifo_empty, clk_i, rst_ni)
  `NRC_ASSERT(no_overflow, scale_valid_q |-> !fifo_full || pop_q, clk_i, rst_ni)

  // erasures
  `NRC_ASSERT(erased_llr_zero, bit_o.valid && bit_o.erasure |-> bit_o.llr == '0, clk_i, rst_ni)
  `NRC_ASSERT(defect_erased, bit_o.valid && bit_o.defect |-> bit_o.erasure, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [FILL_W-1:0] check_fill_q;
  logic [3:0] check_bits_q;
  logic [2:0] check_count_q;
  logic check_due;

  assign check_due = count_accept && (check_fill_q == FILL_W'(LATENCY));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fill_q  <= '0;
      check_bits_q  <= '0;
      check_count_q <= '0;
    end else if (flush_i) begin
      check_fill_q  <= '0;
      check_count_q <= '0;
    end else begin
      if (count_accept && !check_due) check_fill_q <= check_fill_q + 1'b1;
      if (bit_o.valid) begin
        check_bits_q <= {check_bits_q[2:0], bit_o.bit_value};
        if (check_count_q != 3'd4) check_count_q <= check_count_q + 3'd1;
      end
    end
  end

  // one bit per strobe after the fill, exactly two cycles after strobe k + L
  `NRC_ASSERT(bit_per_strobe, check_due ##1 !flush_i |=> bit_o.valid, clk_i, rst_ni)
  `NRC_ASSERT(constant_latency, bit_o.valid |-> $past(check_due, 2), clk_i, rst_ni)

  // interior runs at the output, the first run after a flush may be short
  `NRC_ASSERT(
      run_two,
      (check_count_q >= 3'd3) |-> !((check_bits_q[2] != check_bits_q[1]) && (check_bits_q[1] != check_bits_q[0])),
      clk_i, rst_ni)
  `NRC_ASSERT(
      run_three,
      (check_count_q >= 3'd4) && min_run3_i |-> !((check_bits_q[3] != check_bits_q[2]) && (check_bits_q[2] == check_bits_q[1]) && (check_bits_q[1] != check_bits_q[0])),
      clk_i, rst_ni)
`endif
  `NRC_ASSERT_KNOWN(bit_known, bit_o.valid, clk_i, rst_ni)

endmodule
