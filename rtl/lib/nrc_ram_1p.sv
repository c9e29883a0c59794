`include "nrc_assert.svh"

module nrc_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              enable_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef NRC_ASAP7_MACROS
  // the platform model ORs write data into the word, so it is used for layout only
  if (DEPTH == 256 && WIDTH == 128) begin : g_fakeram
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_unsupported
    initial $fatal(1, "nrc_ram_1p: no macro for %0d x %0d", DEPTH, WIDTH);
  end
`else
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // read returns the old word on a write, as the macro does
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `NRC_ASSERT_KNOWN(a_ctrl_known, {enable_i, enable_i ? {write_i, addr_i} : '0}, clk_i, 1'b1)
`endif

endmodule
