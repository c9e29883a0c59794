// The .sby script cuts the bit and reliability outputs of nrc_sova_memory to free
// values, so the run-length guard sees any bit sequence at the real timing of the
// detector. Strobes, samples and flushes are free, and the target and SOVA
// settings change only together with a flush. The re-serializer bookkeeping proved
// in the detect_latency proof is assumed here.
//
// Runs are counted as the guard counts them: after a flush the output is taken to
// follow a long run of zeros. The induction helpers walk the bits held between
// the guard and bit_o (output register, re-serializer, LLR stage, guard register)
// to check that they continue the output without a short run and end in the guard
// state.
module nrc_sova_run_formal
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

  logic        started_q;
  target_cfg_t target_q;
  acs_step_t   step;
  soft_bit_t   bit_out;

  nrc_detect_harness_formal u_harness (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .eq_i       (eq_i),
      .reacquire_i(reacquire_i),
      .target_i   (target_i),
      .cfg_i      (cfg_i),
      .started_o  (started_q),
      .target_o   (target_q),
      .step_o     (step),
      .bit_o      (bit_out)
  );

  // bits held in the re-serializer
  logic fifo_write, fifo_read;
  logic [COUNT_W-1:0] held_q;

  assign fifo_write = u_harness.dut_sova.u_output.scale_valid_q;
  assign fifo_read  = u_harness.dut_sova.u_output.pop_q;

  // pointer distance, taken modulo the pointer width
  logic [FIFO_PTR_W:0] ptr_gap;

  assign ptr_gap = u_harness.dut_sova.u_output.write_ptr_q - u_harness.dut_sova.u_output.read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(fifo_write) - COUNT_W'(fifo_read);
    end
  end

  // re-serializer bookkeeping proved in the detect_latency proof
  always_comb begin
    if (started_q && rst_ni) begin
      assume (!fifo_read || held_q != '0);
      assume (!fifo_write || fifo_read || held_q < COUNT_W'(FIFO_DEPTH));
      assume (held_q <= COUNT_W'(FIFO_DEPTH));
      assume (held_q == COUNT_W'(ptr_gap));
    end
  end

  // first cycle after reset, when the registered setting is still at its reset value
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_q <= 1'b1;
    else first_q <= 1'b0;
  end

  // runs on bit_o since the last flush
  logic [1:0] min_run;
  logic last_q;
  logic [1:0] run_q;

  // the setting of the previous cycle, which is the one the guard uses
  assign min_run = target_q.min_run3 ? 2'd3 : 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
      run_q  <= 2'd3;
    end else if (flush_i) begin
      last_q <= 1'b0;
      run_q  <= 2'd3;
    end else if (bit_out.valid) begin
      last_q <= bit_out.bit_value;
      if (bit_out.bit_value != last_q) run_q <= 2'd1;
      else if (run_q != 2'd3) run_q <= run_q + 2'd1;
    end
  end

  // bits on their way out, oldest first, continue the output runs
  localparam int unsigned WALK = FIFO_DEPTH + 3;

  logic [WALK-1:0] walk_valid, walk_bit;
  logic walk_ok, walk_last;
  logic [1:0] walk_run;

  always_comb begin
    walk_valid = '0;
    walk_bit = '0;
    walk_valid[0] = bit_out.valid;
    walk_bit[0] = bit_out.bit_value;
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      walk_valid[1+i] = COUNT_W'(i) < held_q;
      walk_bit[1+i] = u_harness.dut_sova.u_output.fifo_q[
          FIFO_PTR_W'(u_harness.dut_sova.u_output.read_ptr_q + i)].bit_value;
    end
    walk_valid[FIFO_DEPTH+1] = u_harness.dut_sova.u_output.scale_valid_q;
    walk_bit[FIFO_DEPTH+1] = u_harness.dut_sova.u_output.scale_bit_q;
    walk_valid[FIFO_DEPTH+2] = u_harness.dut_sova.u_output.guard_valid_q;
    walk_bit[FIFO_DEPTH+2] = u_harness.dut_sova.u_output.guard_bit_q;

    walk_ok = 1'b1;
    walk_last = last_q;
    walk_run = run_q;
    for (int i = 0; i < WALK; i++) begin
      if (walk_valid[i]) begin
        if (walk_bit[i] != walk_last) begin
          if (walk_run < min_run) walk_ok = 1'b0;
          walk_run = 2'd1;
        end else if (walk_run != 2'd3) begin
          walk_run = walk_run + 2'd1;
        end
        walk_last = walk_bit[i];
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (bit_out.valid && bit_out.bit_value != last_q) a_min_run : assert (run_q >= min_run);

      // helpers for the induction
      a_bits_continue_runs : assert (walk_ok);
      a_guard_last : assert (walk_last == u_harness.dut_sova.u_output.last_bit_q);
      a_guard_run : assert (walk_run == u_harness.dut_sova.u_output.run_q);
      if (!first_q)
        a_guard_min_run : assert (u_harness.dut_sova.u_output.min_run3_i == target_q.min_run3);
    end
  end

endmodule
