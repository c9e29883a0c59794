`include "nrc_assert.svh"

module nrc_csa_tree
  import nrc_preeq_pkg::*;
#(
    parameter int unsigned ROWS_IN = 3,
    parameter int unsigned ROWS_OUT = 2,
    parameter int unsigned WIDTH = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [ ROWS_IN-1:0][WIDTH-1:0] rows_i,
    output logic [ROWS_OUT-1:0][WIDTH-1:0] rows_o
);

  localparam int unsigned LEVELS = csa_levels(ROWS_IN, ROWS_OUT);
  localparam int unsigned ROWS_LAST = csa_rows(ROWS_IN, LEVELS);

  logic [ROWS_OUT-1:0][WIDTH-1:0] rows_d;
  logic [ROWS_OUT-1:0][WIDTH-1:0] rows_q;

  // 3:2 compressor levels
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned ROWS = csa_rows(ROWS_IN, level);
    logic [ROWS-1:0][WIDTH-1:0] rows;

    if (level == 0) begin : g_input
      assign rows = rows_i;
    end else begin : g_reduce
      localparam int unsigned PREV = csa_rows(ROWS_IN, level - 1);
      localparam int unsigned GROUPS = PREV / 3;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-2:0] majority;

        assign a = g_level[level-1].rows[3*group];
        assign b = g_level[level-1].rows[3*group+1];
        assign c = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = a ^ b ^ c;
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign rows[2*group+1] = {majority, 1'b0};
      end

      for (genvar rest = 0; rest < PREV - 3 * GROUPS; rest++) begin : g_pass
        assign rows[2*GROUPS+rest] = g_level[level-1].rows[3*GROUPS+rest];
      end
    end
  end

  // pad to the output row count
  for (genvar row = 0; row < ROWS_OUT; row++) begin : g_out
    if (row < ROWS_LAST) begin : g_used
      assign rows_d[row] = g_level[LEVELS].rows[row];
    end else begin : g_zero
      assign rows_d[row] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    rows_q <= rows_d;
  end

  assign rows_o = rows_q;

`ifndef SYNTHESIS
  logic [WIDTH-1:0] sum_in;
  logic [WIDTH-1:0] sum_out;

  always_comb begin
    sum_in = '0;
    for (int row = 0; row < ROWS_IN; row++) sum_in += rows_i[row];
    sum_out = '0;
    for (int row = 0; row < ROWS_OUT; row++) sum_out += rows_q[row];
  end

  `NRC_ASSERT(tree_sum_kept, sum_out == $past(sum_in), clk_i, rst_ni)
`endif

endmodule
