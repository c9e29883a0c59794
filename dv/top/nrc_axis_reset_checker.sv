package nrc_axis_reset_pkg;
  int unsigned resets;
  int unsigned stalled_resets;
  int unsigned restarts;
endpackage

module nrc_axis_reset_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       tvalid,
    input logic       tready,
    input logic [4:0] tuser
);

  // The logic leaves reset at the fourth clock edge after the reset input rises, and tvalid
  // stays low for the cycle after it, so the first five edges must see tvalid low. Checks
  // start once a clock edge has passed in reset, because flops that start from random state
  // are cleared only by that edge.
  localparam int unsigned LowEdges = 5;

  bit reset_edge_seen = 1'b0;
  int unsigned edges_after = LowEdges;
  bit first_beat_due = 1'b0;
  logic stalled;

  always @(negedge clk) stalled = tvalid === 1'b1 && tready === 1'b0;

  always @(negedge rst_n) begin
    if (reset_edge_seen) begin
      nrc_axis_reset_pkg::resets++;
      if (stalled) nrc_axis_reset_pkg::stalled_resets++;
    end
    edges_after = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) reset_edge_seen = 1'b1;
    else if (edges_after < LowEdges) begin
      edges_after++;
      if (reset_edge_seen && tvalid !== 1'b0)
        $error("axis: tvalid high at edge %0d after the core reset input rose", edges_after);
      if (edges_after == LowEdges && reset_edge_seen) first_beat_due = 1'b1;
    end

    // the first beat taken after a reset opens a frame
    if (rst_n === 1'b1 && first_beat_due && tvalid === 1'b1 && tready === 1'b1) begin
      first_beat_due = 1'b0;
      nrc_axis_reset_pkg::restarts++;
      if (tuser[0] !== 1'b1) $error("axis: first beat after a core reset without frame start");
    end
  end

endmodule

bind nrc_axis_checker nrc_axis_reset_checker u_reset_checker (.*);
