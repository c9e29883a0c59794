`include "nrc_assert.svh"

module nrc_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = sync_q[STAGES-1];

  `NRC_ASSERT_KNOWN(a_input_known, d_i, clk_i, rst_ni)

  initial begin
    if (STAGES < 2) $fatal(1, "nrc_sync needs at least two stages");
  end

endmodule
