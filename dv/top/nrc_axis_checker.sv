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

  // tvalid must be low for the whole reset, including the first edge
  always @(posedge clk) begin
    if (!rst_n && tvalid !== 1'b0) $error("axis: tvalid not low in reset");
  end

endmodule
