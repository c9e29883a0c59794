`include "nrc_assert.svh"

module nrc_sova_output
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,
    input  logic       min_run3_i,
    input  sova_cfg_t  cfg_i,
    input  eq_sample_t eq_i,
    input  logic       reacquire_i,
    input  logic       valid_i,
    input  logic       bit_i,
    input  rel_t       rel_i,
    output soft_bit_t  bit_o
);

  localparam int unsigned FILL_W = $clog2(DETECT_LATENCY + 1);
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
  logic [FILL_W-1:0] fill_q;
  logic [DEFECT_HIST-1:0] history_q;
  logic [DETECT_LATENCY:0] defect_history_q;
  logic [DEFECT_HIST-1:0] mask_d;
  logic [DEFECT_HIST-1:0] mask_q;
  logic pop_q;

  assign accept = eq_i.valid && !flush_i;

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
      write_ptr_q      <= '0;
      read_ptr_q       <= '0;
    end else begin
      mask_q <= mask_d;
      if (flush_i) begin
        fill_q           <= '0;
        history_q        <= '0;
        defect_history_q <= '0;
        pop_q            <= 1'b0;
        write_ptr_q      <= '0;
        read_ptr_q       <= '0;
      end else begin
        pop_q <= accept && (fill_q == FILL_W'(DETECT_LATENCY));
        if (accept) begin
          history_q <= {history_q[DEFECT_HIST-2:0], eq_i.defect || reacquire_i};
          defect_history_q <= {defect_history_q[DETECT_LATENCY-1:0], eq_i.defect};
          if (fill_q != FILL_W'(DETECT_LATENCY)) fill_q <= fill_q + 1'b1;
        end
        if (scale_valid_q) write_ptr_q <= write_ptr_q + 1'b1;
        if (pop_q) read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // output
  entry_t head;
  logic   erasure;

  assign head    = fifo_q[read_ptr_q[FIFO_PTR_W-1:0]];
  assign erasure = |(history_q & mask_q);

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
        bit_o.defect    <= defect_history_q[DETECT_LATENCY];
      end
    end
  end

  // checks
  `NRC_ASSERT(bit_ready, pop_q |-> !fifo_empty, clk_i, rst_ni)
  `NRC_ASSERT(no_overflow, scale_valid_q |-> !fifo_full || pop_q, clk_i, rst_ni)

  // erasures
  `NRC_ASSERT(unreliable_erased, pop_q && !flush_i && history_q[DETECT_LATENCY] |=> bit_o.erasure,
              clk_i, rst_ni)
  `NRC_ASSERT(erased_llr_zero, bit_o.valid && bit_o.erasure |-> bit_o.llr == '0, clk_i, rst_ni)
  `NRC_ASSERT(defect_erased, bit_o.valid && bit_o.defect |-> bit_o.erasure, clk_i, rst_ni)

`ifndef SYNTHESIS
  logic [FILL_W-1:0] check_fill_q;
  logic [3:0] check_bits_q;
  logic [2:0] check_count_q;
  logic check_due;

  assign check_due = accept && (check_fill_q == FILL_W'(DETECT_LATENCY));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fill_q  <= '0;
      check_bits_q  <= '0;
      check_count_q <= '0;
    end else if (flush_i) begin
      check_fill_q  <= '0;
      check_count_q <= '0;
    end else begin
      if (accept && !check_due) check_fill_q <= check_fill_q + 1'b1;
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
