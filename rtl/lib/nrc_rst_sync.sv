`include "nrc_assert.svh"

module nrc_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // the last stage is a separate register, because Verilator reports a vector whose bits
  // serve both as data and as a reset (SYNCASYNCNET)
  logic [STAGES-2:0] sync_q;
  logic release_q;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
      release_q <= 1'b0;
    end else begin
      sync_q <= (STAGES - 1)'({sync_q, 1'b1});
      release_q <= sync_q[STAGES-2];
    end
  end

  assign rst_no = release_q;

  `NRC_ASSERT_KNOWN(a_chain_known, sync_q, clk_i, rst_ni)

  initial begin
    if (STAGES < 2) $fatal(1, "nrc_rst_sync needs at least two stages");
  end

endmodule
