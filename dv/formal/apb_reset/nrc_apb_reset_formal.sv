// Both clocks and both resets are free top-level inputs under multiclock, so
// every ratio and phase of pclk_i and clk_i is covered, and either reset can be
// asserted at any instant, even for less than one clock. The resets pass through
// nrc_rst_sync. The two reset stages that follow it in nrc_rdc_core are left out,
// because they only delay the release by two core edges, which a later rise of the
// free rst_ni gives as well. The register bank is replaced by its done timing (two
// core cycles after the access) with free read data and error.
//
// The check is bounded at 52 solver steps, in each of which either clock may
// toggle, because an unbounded run (abc pdr) did not end within 15 minutes. The
// cover c_execute_after_core_reset marks the shortest case in which an access could
// run twice, an execution that follows a core reset after an earlier execution.
//
// Each payload field carries a two-bit seed in its low bits and zeros above. The
// bridge and receiver store and forward the payload bit by bit with no logic across
// bits, so two bits per field still tell apart any mix of fields or bits of two
// accesses, and the proof stays small.
module nrc_apb_reset_formal
  import nrc_pkg::*;
(
    input logic                  pclk_i,
    input logic                  presetn_i,
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  psel_next,
    input logic                  penable_next,
    input logic                  pwrite_next,
    input logic [           1:0] paddr_seed,
    input logic [           1:0] pwdata_seed,
    input logic [           1:0] pstrb_seed,
    input logic [APB_DATA_W-1:0] reg_rdata_i,
    input logic                  reg_error_i,
    input logic                  watch_write_i,
    input logic [           1:0] watch_addr_seed,
    input logic [           1:0] watch_wdata_seed,
    input logic [           1:0] watch_strb_seed
);

  // payloads carry a two-bit seed per field in their low bits
  logic [APB_ADDR_W-1:0] paddr_next;
  logic [APB_DATA_W-1:0] pwdata_next;
  logic [APB_STRB_W-1:0] pstrb_next;

  assign paddr_next  = APB_ADDR_W'(paddr_seed);
  assign pwdata_next = APB_DATA_W'(pwdata_seed);
  assign pstrb_next  = APB_STRB_W'(pstrb_seed);

  `include "nrc_apb_harness.svh"

  // a watched payload, held constant through the run
  logic [APB_ADDR_W-1:0] watch_addr_i;
  logic [APB_DATA_W-1:0] watch_wdata_i;
  logic [APB_STRB_W-1:0] watch_strb_i;

  assign watch_addr_i  = APB_ADDR_W'(watch_addr_seed);
  assign watch_wdata_i = APB_DATA_W'(watch_wdata_seed);
  assign watch_strb_i  = APB_STRB_W'(watch_strb_seed);

  logic                  watch_write_q;
  logic [APB_ADDR_W-1:0] watch_addr_q;
  logic [APB_DATA_W-1:0] watch_wdata_q;
  logic [APB_STRB_W-1:0] watch_strb_q;

  always_ff @(posedge pclk_i) begin
    watch_write_q <= watch_write_i;
    watch_addr_q  <= watch_addr_i;
    watch_wdata_q <= watch_wdata_i;
    watch_strb_q  <= watch_strb_i;
  end

  always_comb begin
    assume (watch_write_i == watch_write_q && watch_addr_i == watch_addr_q);
    assume (watch_wdata_i == watch_wdata_q && watch_strb_i == watch_strb_q);
  end

  // accesses of that payload issued by software and executed by the core
  logic issue_match, execute_match;
  logic [1:0] issued_q = '0;
  logic [1:0] executed_q = '0;

  assign issue_match = psel_q && !penable_q && penable_next && pwrite_q == watch_write_i &&
      paddr_q == watch_addr_i && (pwrite_q ? pwdata_q : watch_wdata_i) == watch_wdata_i &&
      (pwrite_q ? pstrb_q : '0) == watch_strb_i;
  assign execute_match = reg_access && reg_write == watch_write_i && reg_addr == watch_addr_i &&
      (reg_write ? reg_wdata : watch_wdata_i) == watch_wdata_i && reg_strb == watch_strb_i;

  always_ff @(posedge pclk_i) begin
    if (issue_match && issued_q != 2'd3) issued_q <= issued_q + 2'd1;
  end

  always_ff @(posedge clk_i) begin
    if (execute_match && executed_q != 2'd3) executed_q <= executed_q + 2'd1;
  end

  always_comb begin
    if (started_q && issued_q != 2'd3) begin
      a_executed_as_issued : assert (executed_q <= issued_q);
    end
  end

  // reach of the bound
  logic executed_any_q = 1'b0;
  logic reset_after_execution_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (reg_access) executed_any_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!core_rst_n && executed_any_q) reset_after_execution_q <= 1'b1;
  end

  always_comb begin
    c_execute_after_core_reset : cover (started_q && reset_after_execution_q && reg_access);
  end

endmodule
