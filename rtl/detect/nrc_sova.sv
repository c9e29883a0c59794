`include "nrc_assert.svh"

module nrc_sova
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
#(
    parameter int unsigned LATENCY = DETECT_LATENCY,
    parameter bit TICKED = 1'b0,
    // a shorter path memory is for laying the unit out at a reduced size only, because the
    // output alignment still assumes the full depth
    parameter int unsigned DEPTH = PATH_DEPTH
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        flush_i,
    input  target_cfg_t target_i,
    input  sova_cfg_t   cfg_i,
    input  eq_sample_t  eq_i,
    input  logic        tick_i,
    input  logic        reacquire_i,
    input  acs_step_t   step_i,
    input  best_state_t best_i,
    output soft_bit_t   bit_o
);

  logic min_run3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_run3_q <= 1'b0;
    end else begin
      min_run3_q <= target_i.min_run3;
    end
  end

  logic unused_target;
  assign unused_target = ^{target_i.tap_a, target_i.tap_b, target_i.tap_c, target_i.five_tap};

  // path memory
  logic path_valid;
  logic path_bit;
  rel_t path_rel;

  nrc_sova_memory #(
      .DEPTH(DEPTH)
  ) u_memory (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush_i),
      .min_run3_i(min_run3_q),
      .step_i    (step_i),
      .best_i    (best_i),
      .valid_o   (path_valid),
      .bit_o     (path_bit),
      .rel_o     (path_rel)
  );

  // guard, llr and re-serializer
  nrc_sova_output #(
      .LATENCY(LATENCY),
      .TICKED (TICKED)
  ) u_output (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .min_run3_i (min_run3_q),
      .cfg_i      (cfg_i),
      .eq_i       (eq_i),
      .tick_i     (tick_i),
      .reacquire_i(reacquire_i),
      .valid_i    (path_valid),
      .bit_i      (path_bit),
      .rel_i      (path_rel),
      .bit_o      (bit_o)
  );

  // checks
  `NRC_ASSERT_KNOWN(bit_known, bit_o.valid, clk_i, rst_ni)

endmodule
