`include "nrc_assert.svh"

module nrc_preset_table
  import nrc_pkg::*;
  import nrc_shared_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register port
    input  logic                      write_i,
    input  logic [PRESET_INDEX_W-1:0] preset_i,
    input  logic [ PRESET_WORD_W-1:0] word_i,
    input  logic [    PEQ_COEF_W-1:0] wdata_i,
    output logic                      mapped_o,
    output logic [    PEQ_COEF_W-1:0] rdata_o,

    // sequencer port
    input  logic      [PRESET_INDEX_W-1:0] cal_preset_i,
    input  logic      [ PEQ_TAP_IDX_W-1:0] cal_index_i,
    output peq_coef_t                      cal_coef_o,
    output logic      [      CUTOFF_W-1:0] cal_cutoff_o
);

  localparam peq_coef_t UNITY = peq_coef_t'(1 << PEQ_COEF_FRAC);

  peq_coef_t coef_q[PRESETS][PEQ_TAPS];
  logic [CUTOFF_W-1:0] cutoff_q[PRESETS];

  logic coef_word;
  logic cutoff_word;

  assign coef_word = (word_i < PRESET_WORD_W'(PEQ_TAPS));
  assign cutoff_word = (word_i == PRESET_WORD_W'(PRESET_CUTOFF_WORD));
  assign mapped_o = coef_word || cutoff_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int preset = 0; preset < PRESETS; preset++) begin
        for (int tap = 0; tap < PEQ_TAPS; tap++) begin
          coef_q[preset][tap] <= (tap == 0) ? UNITY : '0;
        end
        cutoff_q[preset] <= CUTOFF_CODE_RESET;
      end
    end else if (write_i) begin
      if (coef_word) begin
        coef_q[preset_i][word_i[PEQ_TAP_IDX_W-1:0]] <= wdata_i;
      end else if (cutoff_word) begin
        cutoff_q[preset_i] <= wdata_i[CUTOFF_W-1:0];
      end
    end
  end

  // register read
  always_comb begin
    rdata_o = '0;
    if (coef_word) begin
      rdata_o = coef_q[preset_i][word_i[PEQ_TAP_IDX_W-1:0]];
    end else if (cutoff_word) begin
      rdata_o = PEQ_COEF_W'(cutoff_q[preset_i]);
    end
  end

  // sequencer read
  // The sequencer's read is registered, because its address comes from another unit and its
  // data goes to another unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_coef_o   <= '0;
      cal_cutoff_o <= CUTOFF_CODE_RESET;
    end else begin
      cal_coef_o   <= (cal_index_i < PEQ_TAP_IDX_W'(PEQ_TAPS)) ? coef_q[cal_preset_i][cal_index_i] : '0;
      cal_cutoff_o <= cutoff_q[cal_preset_i];
    end
  end

  `NRC_ASSERT(a_write_mapped, write_i |-> mapped_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)

endmodule
