`include "nrc_assert.svh"

module nrc_booth_pp
  import nrc_pkg::*;
  import nrc_preeq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  peq_coef_t   coef_i,
    input  adc_sample_t sample_i,
    output booth_pp_t   pp_o
);

  logic [ADC_W:0] multiplier;
  logic [PP_W-1:0] single;
  logic [PP_W-1:0] double;
  booth_pp_t pp_d;
  booth_pp_t pp_q;

  assign multiplier = {sample_i, 1'b0};
  assign single = {coef_i[PEQ_COEF_W-1], coef_i};
  assign double = {coef_i, 1'b0};

  // radix-4 recoding
  always_comb begin
    for (int digit = 0; digit < BOOTH_DIGITS; digit++) begin
      logic [PP_W-1:0] magnitude;
      unique case (multiplier[2*digit+:3])
        3'b001, 3'b010, 3'b101, 3'b110: magnitude = single;
        3'b011, 3'b100: magnitude = double;
        default: magnitude = '0;
      endcase
      pp_d.negate[digit] = multiplier[2*digit+2] && (multiplier[2*digit+:2] != 2'b11);
      pp_d.row[digit] = pp_d.negate[digit] ? ~magnitude : magnitude;
    end
  end

  always_ff @(posedge clk_i) begin
    pp_q <= pp_d;
  end

  assign pp_o = pp_q;

`ifndef SYNTHESIS
  function automatic int pp_value(booth_pp_t pp);
    int value = 0;
    for (int digit = 0; digit < BOOTH_DIGITS; digit++) begin
      value += (int'($signed(pp.row[digit])) + int'(pp.negate[digit])) <<< (2 * digit);
    end
    return value;
  endfunction

  `NRC_ASSERT(booth_product, pp_value(pp_q) == $past
              (int'($signed(coef_i)) * int'($signed(sample_i))), clk_i, rst_ni)
`endif

endmodule
