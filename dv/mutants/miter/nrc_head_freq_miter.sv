module nrc_head_freq_miter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter int unsigned ROW = 49
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input hf_cfg_t                       cfg_i,
    input logic      [FRAME_BEATS_W-1:0] frame_beats_i,
    input hf_beam_t  [              3:0] beam_i,
    input hf_frame_t [              3:0] frame_i
);

  localparam int unsigned BEAMS = 4;

  hf_aid_t [BEAMS-1:0] gold_aid, mutant_aid;
  hf_status_t gold_status, mutant_status;

  nrc_head_freq #(
      .NUM_BEAMS(BEAMS)
  ) gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_beats_i(frame_beats_i),
      .beam_i       (beam_i),
      .frame_i      (frame_i),
      .aid_o        (gold_aid),
      .status_o     (gold_status)
  );

  nrc_head_freq_mutant #(
      .NUM_BEAMS(BEAMS)
  ) mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_beats_i(frame_beats_i),
      .beam_i       (beam_i),
      .frame_i      (frame_i),
      .aid_o        (mutant_aid),
      .status_o     (mutant_status)
  );

  // the unit has a real reset pulse here, in the first cycle, because the rows of this unit
  // change reset values
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  `define NRC_SAME(name) assert (gold.name == mutant.name);

  always_comb begin
    if (started_q) begin
      assert (gold_aid == mutant_aid && gold_status == mutant_status);

      `NRC_SAME(valid_q)
      `NRC_SAME(confirmed_h_q)
      `NRC_SAME(head_q)
      `NRC_SAME(shared_q)
      `NRC_SAME(confirmed_q)
      `NRC_SAME(member_q)
      `NRC_SAME(alone_q)
      `NRC_SAME(restart_q)
      `NRC_SAME(count_q)
      `NRC_SAME(strobes_q)
      `NRC_SAME(frames_q)
      `NRC_SAME(frame_last_q)
      `NRC_SAME(pair_low_q)
      `NRC_SAME(members_a_q)
      `NRC_SAME(members_b_q)
      `NRC_SAME(members_c_q)
      `NRC_SAME(members_d_q)
      `NRC_SAME(lock_a_q)
      `NRC_SAME(lock_b_q)
      `NRC_SAME(lock_c_q)
      `NRC_SAME(lock_d_q)
      `NRC_SAME(extra_c_q)
      `NRC_SAME(apply_q)
      `NRC_SAME(last_q)
      `NRC_SAME(diff_q)
      `NRC_SAME(aid_q)

      // m49: the pair sum of the reset value runs down the pipeline beside a member count of 0
      if (ROW == 49) begin
        assert (gold.pair_high_q == mutant.pair_high_q || gold.members_a_q == '0);
        assert (gold.total_q == mutant.total_q || gold.members_b_q == '0);
        assert ((gold.part_q == mutant.part_q && gold.total_c_q == mutant.total_c_q) ||
                gold.members_c_q == '0);
        assert (gold.scaled_q == mutant.scaled_q || gold.members_d_q == '0);
      end else begin
        `NRC_SAME(pair_high_q)
        `NRC_SAME(total_q)
        `NRC_SAME(part_q)
        `NRC_SAME(total_c_q)
        `NRC_SAME(scaled_q)
      end
    end
  end

endmodule
