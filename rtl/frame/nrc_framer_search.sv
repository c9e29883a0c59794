`include "nrc_assert.svh"

module nrc_framer_search
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  soft_bit_t                  bit_i,
    input  logic      [SYNC_LEN_W-1:0] len_i,
    input  logic      [    SYNC_W-1:0] pattern_i,
    input  logic      [    SYNC_W-1:0] mask_i,
    input  logic      [           3:0] tol_i,
    output logic                       clear_o,
    output logic                       step_o,
    output line_bit_t                  bit_o,
    output logic                       defect_o,
    output logic                       match_o,
    output logic      [MISMATCH_W-1:0] mismatches_o
);

  localparam int unsigned GROUPS = SYNC_W / 8;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned PAIRS = GROUPS / 2;
  localparam int unsigned PAIR_W = GROUP_W + 1;

  logic [3:0] clear_q;
  logic clear_step;
  logic [SYNC_W-1:0] history_q;
  logic [SYNC_LEN_W-1:0] received_q;
  soft_bit_t stage1_q;
  logic stage1_long_q;
  soft_bit_t stage2_q;
  logic stage2_long_q;
  logic [SYNC_W-1:0] mismatch;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_q;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_d;
  soft_bit_t stage3_q;
  logic stage3_long_q;
  logic [PAIRS-1:0][PAIR_W-1:0] pair_count_q;
  soft_bit_t stage4_q;
  logic stage4_long_q;
  logic [MISMATCH_W-1:0] mismatches_q;

  // a clear travels with the bits so that every bit before it is packed first
  assign clear_step = clear_q[3];

  // history and mismatch count
  function automatic logic [GROUP_W-1:0] popcount8(input logic [7:0] value);
    logic [1:0] two [4];
    logic [2:0] four[2];
    for (int i = 0; i < 4; i++) begin
      two[i] = {1'b0, value[2*i]} + {1'b0, value[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      four[i] = {1'b0, two[2*i]} + {1'b0, two[2*i+1]};
    end
    return {1'b0, four[0]} + {1'b0, four[1]};
  endfunction

  assign mismatch = (history_q ^ pattern_i) & mask_i;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count_d[g] = popcount8(mismatch[8*g+:8]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      received_q <= '0;
      stage1_q <= '0;
      stage1_long_q <= 1'b0;
      stage2_q <= '0;
      stage2_long_q <= 1'b0;
      group_count_q <= '0;
      stage3_q <= '0;
      stage3_long_q <= 1'b0;
      pair_count_q <= '0;
      stage4_q <= '0;
      stage4_long_q <= 1'b0;
      mismatches_q <= '0;
      clear_q <= '0;
    end else begin
      clear_q  <= {clear_q[2:0], clear_i};

      stage1_q <= bit_i;
      if (clear_i) begin
        history_q <= '0;
        received_q <= '0;
        stage1_q.valid <= 1'b0;
      end else if (bit_i.valid) begin
        history_q <= {history_q[SYNC_W-2:0], bit_i.bit_value};
        if (received_q != '1) begin
          received_q <= received_q + 1'b1;
        end
        stage1_long_q <= (received_q >= len_i - 1'b1);
      end

      stage2_q <= stage1_q;
      stage2_long_q <= stage1_long_q;
      group_count_q <= group_count_d;

      stage3_q <= stage2_q;
      stage3_long_q <= stage2_long_q;
      for (int i = 0; i < PAIRS; i++) begin
        pair_count_q[i] <= {1'b0, group_count_q[2*i]} + {1'b0, group_count_q[2*i+1]};
      end

      stage4_q <= stage3_q;
      stage4_long_q <= stage3_long_q;
      mismatches_q <= {1'b0, pair_count_q[0]} + {1'b0, pair_count_q[1]};
    end
  end

  // step and match
  assign clear_o = clear_step;
  assign step_o = stage4_q.valid && !clear_step;
  assign bit_o = '{bit_value: stage4_q.bit_value, llr: stage4_q.llr, erasure: stage4_q.erasure};
  assign defect_o = stage4_q.defect;
  assign match_o = stage4_long_q && (len_i != '0) && (mismatches_q <= MISMATCH_W'(tol_i));
  assign mismatches_o = mismatches_q;

  `NRC_ASSERT_KNOWN(a_step_known, step_o, clk_i, rst_ni)

endmodule
