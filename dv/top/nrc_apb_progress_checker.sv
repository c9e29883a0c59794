// Simulation form of the apb_progress proof, bound into every core: an access ends with pready_o
// within ROUND_BOUND rounds, a round being counted at a clk_i edge when pclk_i has risen since
// the previous round. The count starts at the later of the access phase and the release of
// the last reset.
module nrc_apb_progress_checker #(
    parameter int unsigned ROUND_BOUND = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pclk_i,
    input logic presetn_i,
    input logic psel_i,
    input logic penable_i,
    input logic pready_o
);

  logic both_up;
  logic waiting;
  logic pclk_toggle_q;
  logic pclk_mark_q;
  logic access_id_q;
  logic seen_id_q;
  logic [5:0] rounds_q;

  assign both_up = rst_ni && presetn_i;
  assign waiting = psel_i && penable_i && !pready_o;

  // every access has a setup phase, which starts a new access
  always_ff @(posedge pclk_i or negedge both_up) begin
    if (!both_up) begin
      pclk_toggle_q <= 1'b0;
      access_id_q   <= 1'b0;
    end else begin
      pclk_toggle_q <= !pclk_toggle_q;
      if (psel_i && !penable_i) access_id_q <= !access_id_q;
    end
  end

  always_ff @(posedge clk_i or negedge both_up) begin
    if (!both_up) begin
      pclk_mark_q <= 1'b0;
      seen_id_q   <= 1'b0;
      rounds_q    <= '0;
    end else begin
      pclk_mark_q <= pclk_toggle_q;
      seen_id_q   <= access_id_q;
      if (!waiting || seen_id_q != access_id_q) rounds_q <= '0;
      else if (pclk_mark_q != pclk_toggle_q && rounds_q != '1) rounds_q <= rounds_q + 1'b1;
    end
  end

  a_access_bound :
  assert property (@(posedge clk_i) disable iff (!both_up) waiting |-> rounds_q < 6'(ROUND_BOUND))
  else $error("%m: APB access still waiting after %0d rounds", ROUND_BOUND);

endmodule

bind nrc_rdc_core nrc_apb_progress_checker u_apb_progress_checker (.*);
