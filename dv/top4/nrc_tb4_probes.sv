`timescale 1ps / 1ps

package nrc_tb4_probe_pkg;

  localparam int Beams = 4;

  logic eq_strobe[Beams];
  longint unsigned detect_bits[Beams];
  longint unsigned detect_orphans[Beams];
  int detect_latency_min[Beams];
  int detect_latency_max[Beams];

  function automatic int beam_of(string path);
    for (int i = 0; i + 9 <= path.len(); i++)
    if (path.substr(i, i + 6) == "g_beam[") return int'(path.getc(i + 7)) - 48;
    return -1;
  endfunction

  function automatic void clear_latency();
    for (int b = 0; b < Beams; b++) begin
      detect_bits[b] = 0;
      detect_orphans[b] = 0;
      detect_latency_min[b] = 0;
      detect_latency_max[b] = 0;
    end
  endfunction

endpackage

// a post-equalized strobe of the beam in this cycle
module nrc_tb4_posteq_probe (
    input logic clk_i,
    input logic flush_i,
    input logic eq_valid
);
  int beam;

  initial begin
    beam = nrc_tb4_probe_pkg::beam_of($sformatf("%m"));
    if (beam < 0 || beam >= nrc_tb4_probe_pkg::Beams) $fatal(1, "no beam index in %m");
  end

  always_comb nrc_tb4_probe_pkg::eq_strobe[beam] = eq_valid === 1'b1 && flush_i === 1'b0;
endmodule

// Bit k leaves the soft-output unit 2 cycles after tick k + L, and the canceller gives tick k
// one cycle after post-equalized strobe k, so the bit is matched with the strobe 3 cycles
// before it.
module nrc_tb4_sova_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic bit_valid
);
  int beam;
  longint unsigned strobes;
  longint unsigned bits;
  logic [2:0] history;
  longint unsigned history_index[3];

  initial begin
    beam = nrc_tb4_probe_pkg::beam_of($sformatf("%m"));
    if (beam < 0 || beam >= nrc_tb4_probe_pkg::Beams) $fatal(1, "no beam index in %m");
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobes <= 0;
      bits <= 0;
      history <= '0;
    end else begin
      bit strobe;
      strobe = nrc_tb4_probe_pkg::eq_strobe[beam] === 1'b1;
      if (bit_valid === 1'b1) begin
        if (!history[2]) nrc_tb4_probe_pkg::detect_orphans[beam]++;
        else begin
          int latency;
          latency = int'(history_index[2]) - int'(bits);
          if (nrc_tb4_probe_pkg::detect_bits[beam] == 0 ||
              latency < nrc_tb4_probe_pkg::detect_latency_min[beam])
            nrc_tb4_probe_pkg::detect_latency_min[beam] = latency;
          if (nrc_tb4_probe_pkg::detect_bits[beam] == 0 ||
              latency > nrc_tb4_probe_pkg::detect_latency_max[beam])
            nrc_tb4_probe_pkg::detect_latency_max[beam] = latency;
          nrc_tb4_probe_pkg::detect_bits[beam]++;
        end
        bits <= bits + 1;
      end
      history <= {history[1:0], strobe};
      history_index[2] <= history_index[1];
      history_index[1] <= history_index[0];
      history_index[0] <= strobes;
      if (strobe) strobes <= strobes + 1;
      if (flush_i === 1'b1) begin
        strobes <= 0;
        bits <= 0;
      end
    end
  end
endmodule

bind nrc_posteq nrc_tb4_posteq_probe u_tb4_posteq_probe (
    .clk_i   (clk_i),
    .flush_i (flush_i),
    .eq_valid(eq_o.valid)
);

bind nrc_sova nrc_tb4_sova_probe u_tb4_sova_probe (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .flush_i  (flush_i),
    .bit_valid(bit_o.valid)
);
