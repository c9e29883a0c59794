// Both clocks and both resets are free top-level inputs under multiclock, so
// every ratio and phase of pclk_i and clk_i is covered. The wait of an access is
// counted in rounds (see below) from the later of the start of its access phase
// and the release of the last reset at the top-level inputs. The resets pass through
// nrc_rst_sync. The two reset stages that follow it in nrc_rdc_core are left out,
// because they only delay the release by two core edges, which a later rise of the
// free rst_ni gives as well, so in nrc_rdc_core the rounds count from two core edges
// after rst_ni rises. The register bank is replaced by its done timing (two core
// cycles after the access) with free read data and error.
module nrc_apb_progress_formal
  import nrc_pkg::*;
(
    input logic pclk_i,
    input logic presetn_i,
    input logic clk_i,
    input logic rst_ni,
    input logic psel_next,
    input logic penable_next,
    input logic pwrite_next,
    input logic reg_error_i
);

  // the payload and read data never steer the handshake, so they are held at zero
  logic [APB_ADDR_W-1:0] paddr_next;
  logic [APB_DATA_W-1:0] pwdata_next;
  logic [APB_STRB_W-1:0] pstrb_next;
  logic [APB_DATA_W-1:0] reg_rdata_i;

  assign paddr_next  = '0;
  assign pwdata_next = '0;
  assign pstrb_next  = '0;
  assign reg_rdata_i = '0;

  `include "nrc_apb_harness.svh"

  // rounds spent waiting in the current access. A round is counted at a clk_i edge when pclk_i
  // has risen since the previous round, so n rounds take at least n edges of each clock in turn
  // and no clock ratio, however lopsided or changing, can pile up edges of both.
  localparam int unsigned ROUND_BOUND = 32;

  logic waiting, both_up;
  logic access_id_q = 1'b0;
  logic seen_id_q = 1'b0;
  logic pclk_toggle_q = 1'b0;
  logic pclk_mark_q = 1'b0;
  logic [5:0] rounds_q;
  logic pclk_risen;

  assign both_up = presetn_i && rst_ni;
  assign waiting = psel_q && penable_q && !pready;
  assign pclk_risen = pclk_mark_q != pclk_toggle_q;

  always_ff @(posedge pclk_i) begin
    pclk_toggle_q <= !pclk_toggle_q;
    if (psel_q && !penable_q && penable_next) access_id_q <= !access_id_q;
  end

  always_ff @(posedge clk_i or negedge both_up) begin
    if (!both_up) begin
      rounds_q    <= '0;
      seen_id_q   <= access_id_q;
      pclk_mark_q <= pclk_toggle_q;
    end else begin
      seen_id_q   <= access_id_q;
      pclk_mark_q <= pclk_toggle_q;
      if (!waiting || seen_id_q != access_id_q) rounds_q <= '0;
      else if (pclk_risen && rounds_q != '1) rounds_q <= rounds_q + 1'b1;
    end
  end

  always_comb begin
    if (started_q && waiting) begin
      a_access_bound : assert (rounds_q < 6'(ROUND_BOUND));
    end
  end

endmodule
