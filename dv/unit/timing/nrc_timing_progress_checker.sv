`include "nrc_assert.svh"

module nrc_timing_progress_checker
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    clear,
    input logic                    hold,
    input hold_t                   hold_i,
    input hf_aid_t                 hf_i,
    input loop_state_e             state,
    input logic                    load,
    input logic signed [ACC_W-1:0] acc_q,
    input logic signed [ACC_W-1:0] acc_d
);

  localparam int unsigned QUIET_W = 7;
  localparam logic [QUIET_W-1:0] QUIET_MAX = QUIET_W'(2 * DEFECT_TAIL);

  // a return ordered by the head frequency unit, owed until the loop takes it
  logic owed_q, owed_d;
  logic [QUIET_W-1:0] quiet_q;

  assign owed_d = !clear && (hf_i.restart || owed_q) && hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= 1'b0;
      quiet_q <= '0;
    end else begin
      owed_q <= owed_d;
      if (!owed_d || hold_i.defect || hold_i.settle) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
    end
  end

  // an aided move of the integrator in ACQUIRE or TRACK, a load only from inside the window
  logic aided_move;

  assign aided_move = hf_i.aid && hf_i.valid && !clear && !hold && state != LOOP_PULL_IN &&
      acc_d != acc_q && hf_i.low <= hf_i.high &&
      (!load || (hf_i.freq >= hf_i.low && hf_i.freq <= hf_i.high));

  `NRC_ASSERT(a_load_leaves, load |=> state == LOOP_ACQUIRE, clk_i, rst_ni)
  `NRC_ASSERT(a_return_taken,
              !clear && (hf_i.restart || owed_q) && !hold |=> state == LOOP_PULL_IN, clk_i, rst_ni)
  `NRC_ASSERT(a_return_bound, owed_q |-> quiet_q <= QUIET_MAX, clk_i, rst_ni)
  `NRC_ASSERT(a_clamp_inside, aided_move ##1 state != LOOP_PULL_IN |-> acc_q >= $past(hf_i.low)
                              && acc_q <= $past(hf_i.high), clk_i, rst_ni)

endmodule

bind nrc_timing nrc_timing_progress_checker u_progress_checker (.*);
