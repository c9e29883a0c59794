module nrc_axis_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tvalid,
    input logic         tready,
    input logic [127:0] tdata,
    input logic [  4:0] tuser,
    input logic         tlast
);

  // stability while stalled
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("axis: tvalid dropped before the beat was accepted");

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("axis: payload changed while stalled");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("axis: tvalid unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("axis: payload unknown on a valid beat");

  // tvalid must be low for the whole reset. an edge is checked once the reset was low at the
  // previous falling edge, and after power-up once one rising edge has passed in reset,
  // because a synchronized reset that starts low from random state clears its flops only at
  // that edge
  logic reset_low_at_fall;
  logic reset_edge_seen = 1'b0;
  always @(negedge clk) reset_low_at_fall = !rst_n;
  always @(posedge clk) begin
    if (!rst_n && reset_low_at_fall && reset_edge_seen === 1'b1 && tvalid !== 1'b0)
      $error("axis: tvalid not low in reset");
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

endmodule
