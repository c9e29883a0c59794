// Samples, mode, flush, loop enables and initial codes are free in every cycle. A
// disabled loop follows its initial code, so only a loop that was enabled in the
// cycle before must keep its code.
module nrc_hold_fe_formal
  import nrc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         flush_i,
    input fe_cfg_t      cfg_i,
    input fe_beam_cfg_t beam_cfg_i,
    input osr_mode_e    mode_i,
    input adc_pair_t    adc_i
);

  logic [GAIN_W-1:0] gain_code;
  logic [OFFSET_W-1:0] offset_code;
  logic defect;
  fe_status_t status;

  nrc_fe_ctrl dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .cfg_i        (cfg_i),
      .beam_cfg_i   (beam_cfg_i),
      .mode_i       (mode_i),
      .adc_i        (adc_i),
      .gain_code_o  (gain_code),
      .offset_code_o(offset_code),
      .defect_o     (defect),
      .status_o     (status)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // codes and enables of the previous cycle, and whether that cycle held them
  logic held_q;
  logic gain_en_q;
  logic offset_en_q;
  logic [GAIN_W-1:0] gain_q;
  logic [OFFSET_W-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 1'b0;
      gain_en_q   <= 1'b0;
      offset_en_q <= 1'b0;
      gain_q      <= '0;
      offset_q    <= '0;
    end else begin
      held_q      <= defect && !flush_i;
      gain_en_q   <= cfg_i.gain_en;
      offset_en_q <= cfg_i.offset_en;
      gain_q      <= gain_code;
      offset_q    <= offset_code;
    end
  end

  always_comb begin
    if (started_q && rst_ni && held_q) begin
      if (gain_en_q) a_gain_frozen : assert (gain_code == gain_q);
      if (offset_en_q) a_offset_frozen : assert (offset_code == offset_q);
    end
  end

endmodule
