// Strobes, samples, defects and flushes are free. The target and the SOVA
// settings change only together with a flush. The re-serializer counts are read
// through hierarchical references into nrc_sova_output.
module nrc_detect_latency_formal
  import nrc_pkg::*;
  import nrc_detect_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        flush_i,
    input eq_sample_t  eq_i,
    input logic        reacquire_i,
    input target_cfg_t target_i,
    input sova_cfg_t   cfg_i
);

  localparam int unsigned COUNT_W = 8;

  logic      started_q;
  acs_step_t step;
  soft_bit_t bit_out;

  nrc_detect_harness_formal u_harness (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .eq_i       (eq_i),
      .reacquire_i(reacquire_i),
      .target_i   (target_i),
      .cfg_i      (cfg_i),
      .started_o  (started_q),
      .target_o   (),
      .step_o     (step),
      .bit_o      (bit_out)
  );

  // expected output cycle of every strobe
  logic accept;
  logic [COUNT_W-1:0] strobes_q;
  logic [1:0] due_q;

  assign accept = eq_i.valid && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobes_q <= '0;
      due_q     <= '0;
    end else if (flush_i) begin
      strobes_q <= '0;
      due_q     <= '0;
    end else begin
      due_q <= {due_q[0], accept && strobes_q == COUNT_W'(DETECT_LATENCY)};
      if (accept && strobes_q != COUNT_W'(DETECT_LATENCY)) strobes_q <= strobes_q + 1'b1;
    end
  end

  // strobes owed a bit, and bits held in the re-serializer
  logic fifo_write, fifo_read;
  logic [COUNT_W-1:0] owed_q, held_q;

  assign fifo_write = u_harness.dut_sova.u_output.scale_valid_q;
  assign fifo_read  = u_harness.dut_sova.u_output.pop_q;

  // pointer distance, taken modulo the pointer width
  logic [FIFO_PTR_W:0] ptr_gap;

  assign ptr_gap = u_harness.dut_sova.u_output.write_ptr_q - u_harness.dut_sova.u_output.read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      held_q <= '0;
    end else if (flush_i) begin
      owed_q <= '0;
      held_q <= '0;
    end else begin
      owed_q <= owed_q + COUNT_W'(accept) - COUNT_W'(bit_out.valid);
      held_q <= held_q + COUNT_W'(fifo_write) - COUNT_W'(fifo_read);
    end
  end

  // strobes held in the pipeline: one per register ahead of the pair buffer and the first
  // strobe of an open pair, two per radix-4 step, and two per step filling the path memory
  logic pair_open;
  logic [COUNT_W-1:0] in_pipeline;

  assign pair_open = u_harness.dut_viterbi.u_bm.parity_q ^ u_harness.dut_viterbi.u_bm.in_valid_q ^
      u_harness.dut_viterbi.u_bm.err_valid_q ^ u_harness.dut_viterbi.u_bm.bm_valid_q;

  always_comb begin
    in_pipeline = COUNT_W'(u_harness.dut_viterbi.u_bm.in_valid_q) +
        COUNT_W'(u_harness.dut_viterbi.u_bm.err_valid_q) +
        COUNT_W'(u_harness.dut_viterbi.u_bm.bm_valid_q) + COUNT_W'(pair_open);
    in_pipeline += 2 * (COUNT_W'(u_harness.dut_viterbi.u_bm.bm4_valid_q) +
                        COUNT_W'(u_harness.dut_viterbi.u_bm.out_valid_q) +
                        COUNT_W'(u_harness.dut_viterbi.u_acs.sum_valid_q) + COUNT_W'(step.valid) +
                        COUNT_W'($countones(
        u_harness.dut_viterbi.u_best.valid_q
    )) + COUNT_W'(u_harness.dut_sova.u_memory.step_count_q));
    in_pipeline += COUNT_W'(u_harness.dut_sova.u_memory.out_valid_q) +
        COUNT_W'(u_harness.dut_sova.u_memory.pending_valid_q) +
        COUNT_W'(u_harness.dut_sova.u_output.guard_valid_q) +
        COUNT_W'(u_harness.dut_sova.u_output.scale_valid_q);
  end

  always_comb begin
    if (started_q && rst_ni) begin
      a_bit_when_due : assert (bit_out.valid == due_q[1]);
      a_owed_bound : assert (owed_q <= COUNT_W'(DETECT_LATENCY + 2));
      a_read_not_empty : assert (!fifo_read || held_q != '0);
      a_write_not_full : assert (!fifo_write || fifo_read || held_q < COUNT_W'(FIFO_DEPTH));
      a_no_extra_bits : assert (held_q <= owed_q);
      a_held_bound : assert (held_q <= COUNT_W'(FIFO_DEPTH));
      a_held_pointers : assert (held_q == COUNT_W'(ptr_gap));

      // helpers for the induction
      a_fill_count : assert (strobes_q == COUNT_W'(u_harness.dut_sova.u_output.g_strobes.fill_q));
      a_pop_due : assert (fifo_read == due_q[0]);
      a_fill_bound : assert (strobes_q <= COUNT_W'(DETECT_LATENCY));
      a_path_fill_bound : assert (u_harness.dut_sova.u_memory.step_count_q <= PATH_STEP_FILL);
      a_due_after_fill : assert (due_q == '0 || strobes_q == COUNT_W'(DETECT_LATENCY));
      a_owed_count : assert (owed_q == strobes_q + COUNT_W'(due_q[0]) + COUNT_W'(due_q[1]));
      a_strobes_kept : assert (owed_q == in_pipeline + held_q + COUNT_W'(bit_out.valid));
    end
  end

endmodule
