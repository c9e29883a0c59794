`include "nrc_assert.svh"

module nrc_framer
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          flush_i,
    input  logic          search_en_i,
    input  frame_cfg_t    cfg_i,
    input  soft_bit_t     bit_i,
    output beat_t         beat_o,
    output frame_status_t status_o
);

  localparam logic [FRAME_BEATS_W-1:0] BEATS_MIN = FRAME_BEATS_W'(FRAME_BEATS_MIN);
  localparam logic [FRAME_BEATS_W-1:0] BEATS_MAX = FRAME_BEATS_W'(FRAME_BEATS_MAX);
  localparam logic [SYNC_LEN_W-1:0] LEN_MAX = SYNC_LEN_W'(SYNC_W);

  logic clear;
  logic clear_step;
  logic step;

  // settings
  logic [SYNC_LEN_W-1:0] len_q;
  logic [SYNC_W-1:0] pattern_q;
  logic [SYNC_W-1:0] mask_q;
  logic [3:0] tol_q;
  logic [3:0] loss_limit_q;
  logic [FRAME_BEATS_W-1:0] beats_q;
  logic [FRAME_POS_W-1:0] frame_bits_q;
  logic [FRAME_POS_W-1:0] window_low_q;
  logic [FRAME_POS_W-1:0] window_high_q;
  logic [SYNC_LEN_W-1:0] sync_index_q;
  logic [SYNC_LEN_W-1:0] flywheel_index_q;
  logic [SINCE_W-1:0] defect_span_q;
  logic [SYNC_LEN_W-1:0] hunt_span_q;
  logic search_en_q;
  logic [SYNC_LEN_W-1:0] len_d;
  logic [FRAME_BEATS_W-1:0] beats_d;
  logic [SYNC_W-1:0] len_mask;

  // between the stages
  line_bit_t line_bit;
  logic defect;
  logic match;
  logic [MISMATCH_W-1:0] mismatches;
  logic mark_valid;
  logic mark_clear_newer;
  logic [SYNC_LEN_W-1:0] mark_index;
  frame_tag_t mark_tag;

  assign clear = flush_i || !cfg_i.enable;

  // settings
  always_comb begin
    len_d   = (cfg_i.sync_len > LEN_MAX) ? LEN_MAX : cfg_i.sync_len;
    beats_d = cfg_i.frame_beats;
    if (cfg_i.frame_beats < BEATS_MIN) begin
      beats_d = BEATS_MIN;
    end else if (cfg_i.frame_beats > BEATS_MAX) begin
      beats_d = BEATS_MAX;
    end
    for (int i = 0; i < SYNC_W; i++) begin
      len_mask[i] = (SYNC_LEN_W'(i) < len_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
      pattern_q <= '0;
      mask_q <= '0;
      tol_q <= '0;
      loss_limit_q <= 4'd1;
      beats_q <= BEATS_MIN;
      frame_bits_q <= FRAME_POS_W'(FRAME_BEATS_MIN * BEAT_BITS);
      window_low_q <= FRAME_POS_W'(FRAME_BEATS_MIN * BEAT_BITS);
      window_high_q <= FRAME_POS_W'(FRAME_BEATS_MIN * BEAT_BITS);
      sync_index_q <= '0;
      flywheel_index_q <= '0;
      defect_span_q <= '0;
      hunt_span_q <= '0;
      search_en_q <= 1'b0;
    end else begin
      len_q <= len_d;
      pattern_q <= cfg_i.sync_pattern;
      mask_q <= cfg_i.sync_mask & len_mask;
      tol_q <= cfg_i.err_tol;
      loss_limit_q <= (cfg_i.loss_limit == '0) ? 4'd1 : cfg_i.loss_limit;
      beats_q <= beats_d;
      frame_bits_q <= {beats_d, 4'd0};
      window_low_q <= {beats_d, 4'd0} - FRAME_POS_W'(cfg_i.window);
      window_high_q <= {beats_d, 4'd0} + FRAME_POS_W'(cfg_i.window);
      sync_index_q <= (len_d == '0) ? '0 : len_d - 1'b1;
      flywheel_index_q <= (len_d == '0) ? '0 : len_d + SYNC_LEN_W'(cfg_i.window) - 1'b1;
      defect_span_q <= len_d + {2'b00, cfg_i.window, 1'b0};
      hunt_span_q <= {2'b00, cfg_i.window, 1'b0};
      search_en_q <= search_en_i;
    end
  end

  // sync search
  nrc_framer_search u_search (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .bit_i       (bit_i),
      .len_i       (len_q),
      .pattern_i   (pattern_q),
      .mask_i      (mask_q),
      .tol_i       (tol_q),
      .clear_o     (clear_step),
      .step_o      (step),
      .bit_o       (line_bit),
      .defect_o    (defect),
      .match_o     (match),
      .mismatches_o(mismatches)
  );

  // grid, flywheel and slips
  nrc_framer_grid u_grid (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_step),
      .step_i            (step),
      .match_i           (match),
      .mismatches_i      (mismatches),
      .defect_i          (defect),
      .search_en_i       (search_en_q),
      .len_i             (len_q),
      .loss_limit_i      (loss_limit_q),
      .frame_bits_i      (frame_bits_q),
      .window_low_i      (window_low_q),
      .window_high_i     (window_high_q),
      .sync_index_i      (sync_index_q),
      .flywheel_index_i  (flywheel_index_q),
      .defect_span_i     (defect_span_q),
      .hunt_span_i       (hunt_span_q),
      .mark_valid_o      (mark_valid),
      .mark_clear_newer_o(mark_clear_newer),
      .mark_index_o      (mark_index),
      .mark_tag_o        (mark_tag),
      .status_o          (status_o)
  );

  // delay line and beat packer
  nrc_framer_packer u_packer (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_step),
      .step_i            (step),
      .bit_i             (line_bit),
      .mark_valid_i      (mark_valid),
      .mark_clear_newer_i(mark_clear_newer),
      .mark_index_i      (mark_index),
      .mark_tag_i        (mark_tag),
      .beats_i           (beats_q),
      .beat_o            (beat_o)
  );

  `NRC_ASSERT_KNOWN(a_clear_known, clear, clk_i, rst_ni)

endmodule
