// Samples, mode and flush are free in every cycle. The loop enables and initial
// codes are settings that firmware changes with the beam disabled, and a
// disabled loop shows its initial code, so they change only in flush cycles here.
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
  logic gain_en_q, offset_en_q;
  fe_beam_cfg_t beam_cfg_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    gain_en_q   <= cfg_i.gain_en;
    offset_en_q <= cfg_i.offset_en;
    beam_cfg_q  <= beam_cfg_i;
  end

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (started_q && !flush_i) begin
      assume (cfg_i.gain_en == gain_en_q && cfg_i.offset_en == offset_en_q);
      assume (beam_cfg_i == beam_cfg_q);
    end
  end

  // codes of the previous cycle, and whether that cycle held them
  logic held_q;
  logic [GAIN_W-1:0] gain_q;
  logic [OFFSET_W-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= 1'b0;
      gain_q   <= '0;
      offset_q <= '0;
    end else begin
      held_q   <= defect && !flush_i;
      gain_q   <= gain_code;
      offset_q <= offset_code;
    end
  end

  always_comb begin
    if (started_q && rst_ni && held_q && defect) begin
      a_gain_frozen : assert (gain_code == gain_q);
      a_offset_frozen : assert (offset_code == offset_q);
    end
  end

endmodule
