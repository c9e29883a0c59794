package nrc_tb_probe_pkg;

  // index 0 is the main instance, 1 the twin
  logic [23:0] remainder[2];
  logic [31:0] carry[2];
  longint unsigned detect_bits[2];
  longint unsigned detect_strobes[2];
  int detect_latency_min[2];
  int detect_latency_max[2];
  longint unsigned detect_orphans[2];
  logic strobe_valid[2];
  logic strobe_base[2];
  logic [7:0] strobe_mu[2];
  logic eq_valid[2];
  logic signed [7:0] eq_sample[2];

  function automatic int instance_of(string path);
    for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "u_twin") return 1;
    return 0;
  endfunction

endpackage

module nrc_tb_nco_probe (
    input logic        clk_i,
    input logic [23:0] remainder_o,
    input logic [31:0] carry_q,
    input logic        strobe_valid,
    input logic        strobe_base,
    input logic [ 7:0] strobe_mu
);
  int which;
  initial which = nrc_tb_probe_pkg::instance_of($sformatf("%m"));

  always_comb begin
    nrc_tb_probe_pkg::remainder[which] = remainder_o;
    nrc_tb_probe_pkg::carry[which] = carry_q;
    nrc_tb_probe_pkg::strobe_valid[which] = strobe_valid;
    nrc_tb_probe_pkg::strobe_base[which] = strobe_base;
    nrc_tb_probe_pkg::strobe_mu[which] = strobe_mu;
  end
endmodule

module nrc_tb_posteq_probe (
    input logic       clk_i,
    input logic       eq_valid,
    input logic [7:0] eq_sample
);
  int which;
  initial which = nrc_tb_probe_pkg::instance_of($sformatf("%m"));

  always_comb begin
    nrc_tb_probe_pkg::eq_valid[which]  = eq_valid;
    nrc_tb_probe_pkg::eq_sample[which] = eq_sample;
  end
endmodule

// bit k leaves two cycles after strobe k + L
module nrc_tb_sova_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic strobe,
    input logic bit_valid
);
  int which;
  longint unsigned strobes;
  longint unsigned bits;
  logic [1:0] strobe_seen;
  longint unsigned strobe_index[2];

  initial begin
    which = nrc_tb_probe_pkg::instance_of($sformatf("%m"));
    nrc_tb_probe_pkg::detect_bits[which] = 0;
    nrc_tb_probe_pkg::detect_orphans[which] = 0;
    nrc_tb_probe_pkg::detect_strobes[which] = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobes <= 0;
      bits <= 0;
      strobe_seen <= '0;
    end else begin
      if (bit_valid === 1'b1) begin
        if (!strobe_seen[1]) nrc_tb_probe_pkg::detect_orphans[which]++;
        else begin
          int latency;
          latency = int'(strobe_index[1]) - int'(bits);
          if (nrc_tb_probe_pkg::detect_bits[which] == 0 ||
              latency < nrc_tb_probe_pkg::detect_latency_min[which])
            nrc_tb_probe_pkg::detect_latency_min[which] = latency;
          if (nrc_tb_probe_pkg::detect_bits[which] == 0 ||
              latency > nrc_tb_probe_pkg::detect_latency_max[which])
            nrc_tb_probe_pkg::detect_latency_max[which] = latency;
          nrc_tb_probe_pkg::detect_bits[which]++;
        end
        bits <= bits + 1;
      end
      strobe_seen[1]  <= strobe_seen[0];
      strobe_index[1] <= strobe_index[0];
      strobe_seen[0]  <= strobe === 1'b1 && flush_i === 1'b0;
      strobe_index[0] <= strobes;
      if (strobe === 1'b1 && flush_i === 1'b0) begin
        strobes <= strobes + 1;
        nrc_tb_probe_pkg::detect_strobes[which]++;
      end
      if (flush_i === 1'b1) begin
        strobes <= 0;
        bits <= 0;
      end
    end
  end
endmodule

// a netlist has none of these modules
`ifndef NRC_TB_GATE

// carry_q is internal, the timing unit specification names it as part of the NCO phase
bind nrc_nco nrc_tb_nco_probe u_tb_nco_probe (
    .clk_i       (clk_i),
    .remainder_o (remainder_o),
    .carry_q     (carry_q),
    .strobe_valid(strobe_o.valid),
    .strobe_base (strobe_o.base),
    .strobe_mu   (strobe_o.mu)
);

bind nrc_posteq nrc_tb_posteq_probe u_tb_posteq_probe (
    .clk_i    (clk_i),
    .eq_valid (eq_o.valid),
    .eq_sample(eq_o.sample)
);

bind nrc_sova nrc_tb_sova_probe u_tb_sova_probe (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .flush_i  (flush_i),
    .strobe   (eq_i.valid),
    .bit_valid(bit_o.valid)
);

`endif
