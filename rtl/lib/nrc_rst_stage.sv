// Synthesis merges stage flops that share a clock and a parent into one flop, which would undo
// the bounded fanout of the reset tree, so every stage keeps its own hierarchy.
(* keep_hierarchy *)
module nrc_rst_stage (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic release_q;

  // asynchronous assert, release one edge after the parent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= 1'b1;
    end
  end

  // A clear is a level in silicon but an edge in an RTL simulator, so a stage that starts from
  // random state as released under a parent that is already low would stay released until the
  // first clock. The simulation model gates the output with the parent to match the silicon.
`ifdef SYNTHESIS
  assign rst_no = release_q;
`else
  assign rst_no = release_q && rst_ni;
`endif

endmodule
