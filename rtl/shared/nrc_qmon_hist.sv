`include "nrc_assert.svh"

module nrc_qmon_hist
  import nrc_pkg::*;
  import nrc_shared_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic            count_i,
    input logic [EQ_W-1:0] sample_i,

    input  logic [QM_HIST_BIN_W-1:0] read_bin_i,
    output logic [    QM_HIST_W-1:0] read_count_o
);

  logic [QM_HIST_W-1:0] bins_q[QM_HIST_BINS];
  logic [QM_HIST_BIN_W-1:0] bin;
  logic [QM_HIST_BIN_W-1:0] bin_q;
  logic update_q;
  logic [QM_HIST_W-1:0] current_q;
  logic [QM_HIST_W-1:0] next_count;

  // offset binary of the top six bits
  assign bin = {~sample_i[EQ_W-1], sample_i[EQ_W-2-:QM_HIST_BIN_W-1]};

  assign next_count = &current_q ? current_q : current_q + 1'b1;

  // read, then write back one cycle later. A sample for the bin being written
  // takes the new count from the write port, because the flops still hold the old one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= 1'b0;
      bin_q <= '0;
      current_q <= '0;
      for (int index = 0; index < QM_HIST_BINS; index++) begin
        bins_q[index] <= '0;
      end
    end else if (clear_i) begin
      update_q <= 1'b0;
      bin_q <= '0;
      current_q <= '0;
      for (int index = 0; index < QM_HIST_BINS; index++) begin
        bins_q[index] <= '0;
      end
    end else begin
      update_q <= count_i;
      bin_q <= bin;
      if (update_q && (bin_q == bin)) begin
        current_q <= next_count;
      end else begin
        current_q <= bins_q[bin];
      end
      if (update_q) begin
        bins_q[bin_q] <= next_count;
      end
    end
  end

  assign read_count_o = bins_q[read_bin_i];

  `NRC_ASSERT_KNOWN(a_count_known, count_i, clk_i, rst_ni)
  `NRC_ASSERT(a_sample_known, count_i |-> !$isunknown(sample_i), clk_i, rst_ni)

endmodule
