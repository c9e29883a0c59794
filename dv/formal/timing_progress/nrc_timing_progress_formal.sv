// Beam 0 is a whole timing loop on the head frequency unit. Beam 1 is free within the rules of
// hf_o, so its loop, its framer and the settings may do anything a legal beam can do.
module nrc_timing_progress_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            flush_i,
    input timing_cfg_t                     cfg_i,
    input hold_t                           hold_i,
    input peq_lanes_t                      lanes_i,
    input logic        [        NCO_W-1:0] remainder_i,
    input nco_strobe_t                     strobe_i,
    input hf_cfg_t                         hf_cfg_i,
    input logic        [FRAME_BEATS_W-1:0] frame_beats_i,
    input hf_frame_t   [              1:0] frame_i,
    input hf_beam_t                        other_i
);

  localparam int unsigned BEAMS = 2;
  localparam int unsigned TAIL_MAX = 2 * DEFECT_TAIL;
  localparam int unsigned QUIET_W = 7;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned ENTRY_BOUND = 7;

  hf_aid_t [BEAMS-1:0] aid;
  hf_beam_t [BEAMS-1:0] beam;
  hf_status_t status;
  hf_beam_t own;
  logic signed [FREQ_W-1:0] freq;
  logic signed [NCO_W-1:0] corr;
  timing_status_t timing_status;
  phase_error_t phase_error;

  assign beam[0] = own;
  assign beam[1] = other_i;

  nrc_timing dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .cfg_i        (cfg_i),
      .hold_i       (hold_i),
      .lanes_i      (lanes_i),
      .remainder_i  (remainder_i),
      .strobe_i     (strobe_i),
      .hf_i         (aid[0]),
      .hf_o         (own),
      .freq_o       (freq),
      .corr_o       (corr),
      .status_o     (timing_status),
      .phase_error_o(phase_error)
  );

  nrc_head_freq #(
      .NUM_BEAMS(BEAMS)
  ) u_head (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (hf_cfg_i),
      .frame_beats_i(frame_beats_i),
      .beam_i       (beam),
      .frame_i      (frame_i),
      .aid_o        (aid),
      .status_o     (status)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // rules of a beam and a framer
  always_comb begin
    assume (other_i.state != loop_state_e'(2'd3));
    assume (!other_i.pull_in || (other_i.state == LOOP_PULL_IN && !other_i.held));
    assume (other_i.pull_in || (!other_i.result && !other_i.result_good));
    assume (other_i.result || other_i.step == '0);
    assume (other_i.state != LOOP_PULL_IN || !other_i.at_edge);
    for (int b = 0; b < BEAMS; b++) assume (!(frame_i[b].mark && frame_i[b].lost));
  end

  // loop hold of beam 0 with the defect tail
  logic clear;
  logic loop_hold;
  logic [QUIET_W-1:0] tail_q;

  assign clear = flush_i || !cfg_i.timing_en;
  assign loop_hold = hold_i.defect || hold_i.settle || tail_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (clear) tail_q <= '0;
    else if (hold_i.defect)
      tail_q <= lanes_i.mode == MODE_8X ? QUIET_W'(2 * DEFECT_TAIL) : QUIET_W'(DEFECT_TAIL);
    else if (tail_q != '0) tail_q <= tail_q - 1'b1;
  end

  loop_state_e state;
  logic aided;

  assign state = dut.u_lock.state_q;
  assign aided = aid[0].aid && aid[0].valid;

  // a return ordered by the unit, owed until the loop is back in PULL_IN
  logic owed_q, owed_d;
  logic taken_q;
  logic [QUIET_W-1:0] quiet_q;

  assign owed_d = !clear && (aid[0].restart || owed_q) && loop_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= 1'b0;
      taken_q <= 1'b0;
      quiet_q <= '0;
    end else begin
      owed_q  <= owed_d;
      taken_q <= !clear && (aid[0].restart || owed_q) && !loop_hold;
      if (!owed_d || hold_i.defect || hold_i.settle) quiet_q <= '0;
      else quiet_q <= quiet_q + 1'b1;
    end
  end

  // the move of the last shot while beam 0 is a member, and the wait for ACQUIRE after it
  logic member;
  logic locked;
  logic waiting;
  logic [WAIT_W-1:0] wait_q;

  assign member = hf_cfg_i.aid_en && !status.valid && !status.alone_set[0] &&
      frame_i[0].active && own.pull_in && !own.held;
  assign locked = member && u_head.move && u_head.last_shot;
  assign waiting = hf_cfg_i.aid_en && frame_i[0].active && !clear && !loop_hold &&
      state == LOOP_PULL_IN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!waiting) wait_q <= '0;
    else if (wait_q != '0) wait_q <= wait_q + 1'b1;
    else if (locked) wait_q <= WAIT_W'(1);
  end

  // a load and an aided update from the state of this cycle
  logic load_q;
  logic update_q;
  logic signed [ACC_W-1:0] low_q, high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= 1'b0;
      update_q <= 1'b0;
    end else begin
      load_q <= aided && !clear && !loop_hold && !aid[0].restart && !owed_q &&
          state == LOOP_PULL_IN;
      update_q <= aided && !clear && !loop_hold && state != LOOP_PULL_IN;
    end
  end

  always_ff @(posedge clk_i) begin
    low_q  <= aid[0].low;
    high_q <= aid[0].high;
  end

  logic signed [ACC_W-1:0] acc_q;

  always_ff @(posedge clk_i) acc_q <= dut.acc_q;

  logic check;

  assign check = started_q && rst_ni;

  always_comb begin
    if (check) begin
      // progress
      a_load_leaves : assert (!load_q || state == LOOP_ACQUIRE);
      a_shared_entry : assert (wait_q <= WAIT_W'(ENTRY_BOUND));
      a_return_taken :
      assert (!taken_q || (state == LOOP_PULL_IN && dut.u_lock.lock_count_q == '0));
      a_return_bound : assert (!owed_q || quiet_q <= QUIET_W'(TAIL_MAX));
      a_clamp_inside :
      assert (!update_q || state == LOOP_PULL_IN || dut.acc_q == acc_q ||
          (dut.acc_q >= low_q && dut.acc_q <= high_q));

      // a provisional H from the shots followed by the exit of beam 0 from PULL_IN, for the
      // reach task
      c_shared_exit : cover (wait_q != '0 && state == LOOP_ACQUIRE);

      // helpers
      a_tail : assert (tail_q == QUIET_W'(dut.tail_q));
      a_owed : assert (owed_q == dut.u_lock.return_pending_q);
      a_tail_range : assert (tail_q <= QUIET_W'(TAIL_MAX));
      a_quiet : assert (!owed_q || {1'b0, quiet_q} + {1'b0, tail_q} <= (QUIET_W + 1)'(TAIL_MAX));
    end
  end

endmodule
