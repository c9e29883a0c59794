`include "nrc_assert.svh"

module nrc_regbank_beam
  import nrc_pkg::*;
  import nrc_reg_pkg::*;
#(
    parameter bit XTC_EN = 1'b0,
    parameter bit HAS_LOWER = 1'b0,
    parameter bit HAS_UPPER = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // access, already decoded to this window
    input  logic                                    access_i,
    input  logic                                    write_i,
    input  logic [nrc_reg_pkg::WINDOW_OFFSET_W-3:0] word_i,
    input  logic [                       REG_W-1:0] wdata_i,
    input  logic [                     REG_W/8-1:0] strb_i,
    output logic [                       REG_W-1:0] rdata_o,
    output logic                                    error_o,
    input  logic                                    owned_i,

    // settings
    output fe_beam_cfg_t    fe_beam_cfg_o,
    output peq_coef_write_t peq_coef_write_o,
    output peq_swap_t       peq_swap_o,
    output xtc_cfg_t        xtc_cfg_o,
    output xtc_tap_write_t  xtc_tap_write_o,
    input  logic            xtc_set_i,

    // status
    input fe_status_t                                        fe_status_i,
    input peq_status_t                                       peq_status_i,
    input timing_status_t                                    timing_status_i,
    input frame_status_t                                     frame_status_i,
    input outbuf_status_t                                    outbuf_status_i,
    input peq_coef_t      [      PEQ_TAPS-1:0]               peq_shadow_coef_i,
    input peq_coef_t      [      PEQ_TAPS-1:0]               peq_active_coef_i,
    input posteq_coef_t   [   POSTEQ_TAPS-1:0]               posteq_coef_i,
    input xtc_coef_t      [XTC_NEIGHBOURS-1:0][XTC_TAPS-1:0] xtc_coef_i,
    input xtc_status_t                                       xtc_status_i,

    output logic irq_o
);

  localparam int unsigned INC_W = 5;
  localparam int unsigned WORD_W = WINDOW_OFFSET_W - 2;
  localparam int unsigned TABLE_INDEX_W = 6;
  localparam int unsigned REGION_W = WORD_W - TABLE_INDEX_W;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam logic [WORD_W-1:0] COUNTER_FIRST = BEAM_CNT_SYNC_FOUND[WINDOW_OFFSET_W-1:2];
  localparam int unsigned TAP_SLOT_W = $clog2(XTC_TAP_NEIGHBOUR_STRIDE / 4);
  localparam logic [XTC_NEIGHBOURS-1:0] NEIGHBOURS = {HAS_UPPER, HAS_LOWER};

  // fields of a missing neighbour are reserved
  localparam logic [REG_W-1:0] SKEW_WRITABLE = XTC_SKEW_MASK &
      ({REG_W{HAS_LOWER}} & (REG_W'({XTC_SKEW_FIELD_W{1'b1}}) << XTC_SKEW_LOWER_LSB) |
       {REG_W{HAS_UPPER}} & (REG_W'({XTC_SKEW_FIELD_W{1'b1}}) << XTC_SKEW_UPPER_LSB));

  logic [EVENTS-1:0] event_q;
  logic [EVENTS-1:0] event_en_q;
  logic [FE_INIT_GAIN_W+FE_INIT_OFFSET_W-1:0] fe_init_q;
  logic [PEQ_SWAP_CUTOFF_W-1:0] swap_cutoff_q;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_q;
  peq_coef_write_t coef_write_q;
  peq_swap_t swap_q;
  logic [REG_W-1:0] rdata_q;
  logic error_q;
  logic [REG_W-1:0] xtc_ctrl_q;
  logic [REG_W-1:0] xtc_skew_q;
  xtc_tap_write_t tap_write_q;

  // address decode
  logic [REGION_W-1:0] region;
  logic [TABLE_INDEX_W-1:0] table_index;
  logic in_peq_shadow;
  logic in_peq_active;
  logic in_posteq_coef;
  logic [WORD_W-1:0] counter_word;
  logic in_counter;
  logic [REG_W-1:0] write_mask;
  logic tap_neighbour;
  logic [TAP_SLOT_W-1:0] tap_index;
  logic in_xtc_tap;
  xtc_coef_t tap_value;

  assign region = word_i[WORD_W-1:TABLE_INDEX_W];
  assign table_index = word_i[TABLE_INDEX_W-1:0];
  assign in_peq_shadow = (region == BEAM_PEQ_SHADOW[WINDOW_OFFSET_W-1-:REGION_W]) &&
      (table_index < TABLE_INDEX_W'(PEQ_TAPS));
  assign in_peq_active = (region == BEAM_PEQ_ACTIVE[WINDOW_OFFSET_W-1-:REGION_W]) &&
      (table_index < TABLE_INDEX_W'(PEQ_TAPS));
  assign in_posteq_coef = (region == BEAM_POSTEQ_COEF[WINDOW_OFFSET_W-1-:REGION_W]) &&
      (table_index < TABLE_INDEX_W'(POSTEQ_TAPS));
  assign counter_word = word_i - COUNTER_FIRST;
  assign in_counter = (counter_word < WORD_W'(COUNTERS));

  // canceller taps, one block of words per neighbour
  assign tap_neighbour = table_index[TAP_SLOT_W];
  assign tap_index = table_index[TAP_SLOT_W-1:0];
  assign in_xtc_tap = XTC_EN && (region == BEAM_XTC_TAP[WINDOW_OFFSET_W-1-:REGION_W]) &&
      (table_index[TABLE_INDEX_W-1:TAP_SLOT_W+1] == '0) && NEIGHBOURS[tap_neighbour] &&
      (tap_index < TAP_SLOT_W'(XTC_TAPS));

  always_comb begin
    tap_value = '0;
    for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
      for (int m = 0; m < XTC_TAPS; m++) begin
        if ((tap_neighbour == j[0]) && (tap_index == TAP_SLOT_W'(m))) begin
          tap_value = xtc_coef_i[j][m];
        end
      end
    end
  end
  assign write_mask = strobe_mask(strb_i);

  // read mux and error decision
  logic [REG_W-1:0] read_value;
  logic mapped;
  logic read_only;
  logic swap_locked;

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    swap_locked = 1'b0;

    if (in_peq_shadow) begin
      read_value[PEQ_COEF_FIELD_LSB+:PEQ_COEF_FIELD_W] = peq_shadow_coef_i[table_index];
      swap_locked = 1'b1;
    end else if (in_peq_active) begin
      read_value[PEQ_COEF_FIELD_LSB+:PEQ_COEF_FIELD_W] = peq_active_coef_i[table_index];
      read_only = 1'b1;
    end else if (in_posteq_coef) begin
      read_value[POSTEQ_COEF_FIELD_LSB+:POSTEQ_COEF_FIELD_W] = posteq_coef_i[table_index];
      read_only = 1'b1;
    end else if (in_xtc_tap) begin
      read_value[XTC_TAP_FIELD_LSB+:XTC_TAP_FIELD_W] = tap_value;
    end else if (in_counter) begin
      read_value = count_q[COUNTER_INDEX_W'(counter_word)];
      read_only  = 1'b1;
    end else begin
      unique case ({
        word_i, 2'b00
      })
        BEAM_STATUS: begin
          read_value[STATUS_GAIN_LOCK_LSB] = fe_status_i.gain_lock;
          read_value[STATUS_OFFSET_LOCK_LSB] = fe_status_i.offset_lock;
          read_value[STATUS_FREQ_LOCK_LSB] = timing_status_i.freq_lock;
          read_value[STATUS_PHASE_LOCK_LSB] = timing_status_i.phase_lock;
          read_value[STATUS_SYNC_STATE_LSB+:STATUS_SYNC_STATE_W] = frame_status_i.state;
          read_value[STATUS_DEFECT_LSB] = fe_status_i.defect;
          read_value[STATUS_DROPOUT_LSB] = fe_status_i.dropout;
          read_value[STATUS_OFFTRACK_LSB] = fe_status_i.offtrack;
          read_value[STATUS_COASTING_LSB] = timing_status_i.coasting;
          read_value[STATUS_MODE_LSB] = peq_status_i.mode;
          read_value[STATUS_BANK_LSB] = peq_status_i.bank;
          read_value[STATUS_SWAP_PENDING_LSB] = peq_status_i.swap_pending;
          read_only = 1'b1;
        end
        BEAM_EVENT: read_value[EVENTS-1:0] = event_q;
        BEAM_EVENT_EN: read_value[EVENTS-1:0] = event_en_q;
        BEAM_CODES: begin
          read_value[CODES_GAIN_LSB+:CODES_GAIN_W] = fe_status_i.gain_code;
          read_value[CODES_OFFSET_LSB+:CODES_OFFSET_W] = fe_status_i.offset_code;
          read_value[CODES_CUTOFF_LSB+:CODES_CUTOFF_W] = peq_status_i.cutoff;
          read_only = 1'b1;
        end
        BEAM_FE_INIT: read_value[FE_INIT_GAIN_W+FE_INIT_OFFSET_W-1:0] = fe_init_q;
        BEAM_PEQ_SWAP: begin
          read_value[PEQ_SWAP_CUTOFF_LSB+:PEQ_SWAP_CUTOFF_W] = swap_cutoff_q;
          swap_locked = 1'b1;
        end
        BEAM_FREQ: begin
          read_value[FREQ_FIELD_LSB+:FREQ_FIELD_W] = timing_status_i.freq;
          read_only = 1'b1;
        end
        BEAM_FREQ_AVG: begin
          read_value[FREQ_FIELD_LSB+:FREQ_FIELD_W] = timing_status_i.freq_avg;
          read_only = 1'b1;
        end
        BEAM_CNT_CLEAR: ;
        BEAM_OUTBUF_LEVEL: begin
          read_value[OUTBUF_LEVEL_LSB+:OUTBUF_LEVEL_W] = outbuf_status_i.level;
          read_only = 1'b1;
        end
        BEAM_XTC_CTRL: begin
          read_value = xtc_ctrl_q;
          mapped = XTC_EN;
        end
        BEAM_XTC_SKEW: begin
          read_value = xtc_skew_q;
          mapped = XTC_EN;
        end
        BEAM_XTC_STATUS: begin
          read_value[XTC_STATUS_PRESENT_LSB+:XTC_STATUS_PRESENT_W] =
              xtc_status_i.present & NEIGHBOURS;
          read_value[XTC_STATUS_CLEAR_LSB+:XTC_STATUS_CLEAR_W] = xtc_status_i.clear & NEIGHBOURS;
          mapped = XTC_EN;
          read_only = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  logic error;
  logic write_ok;

  // the running sequencer owns the canceller enables
  logic xtc_ctrl_hit;

  assign xtc_ctrl_hit = (word_i == BEAM_XTC_CTRL[WINDOW_OFFSET_W-1:2]);
  assign error = !mapped || (write_i && read_only) ||
      (write_i && swap_locked && (peq_status_i.swap_pending || owned_i)) ||
      (write_i && xtc_ctrl_hit && owned_i);
  assign write_ok = access_i && write_i && !error;

  // write decode
  logic event_write;
  logic event_en_write;
  logic fe_init_write;
  logic swap_write;
  logic clear_write;
  logic shadow_write;

  assign event_write = write_ok && (word_i == BEAM_EVENT[WINDOW_OFFSET_W-1:2]);
  assign event_en_write = write_ok && (word_i == BEAM_EVENT_EN[WINDOW_OFFSET_W-1:2]);
  assign fe_init_write = write_ok && (word_i == BEAM_FE_INIT[WINDOW_OFFSET_W-1:2]);
  assign swap_write = write_ok && (word_i == BEAM_PEQ_SWAP[WINDOW_OFFSET_W-1:2]);
  assign clear_write = write_ok && (word_i == BEAM_CNT_CLEAR[WINDOW_OFFSET_W-1:2]);
  assign shadow_write = write_ok && in_peq_shadow;

  logic xtc_ctrl_write;
  logic xtc_skew_write;
  logic xtc_tap_write;

  assign xtc_ctrl_write = write_ok && xtc_ctrl_hit;
  assign xtc_skew_write = write_ok && (word_i == BEAM_XTC_SKEW[WINDOW_OFFSET_W-1:2]);
  assign xtc_tap_write  = write_ok && in_xtc_tap;

  logic [REG_W-1:0] action;
  logic [PEQ_SWAP_CUTOFF_W-1:0] swap_cutoff;
  peq_coef_t shadow_merged;
  xtc_coef_t tap_merged;

  assign action = wdata_i & write_mask;
  assign swap_cutoff = (swap_cutoff_q & ~write_mask[PEQ_SWAP_CUTOFF_LSB+:PEQ_SWAP_CUTOFF_W]) |
      action[PEQ_SWAP_CUTOFF_LSB+:PEQ_SWAP_CUTOFF_W];
  assign shadow_merged = (peq_shadow_coef_i[table_index] & ~write_mask[PEQ_COEF_FIELD_W-1:0]) |
      action[PEQ_COEF_FIELD_W-1:0];
  assign tap_merged = (tap_value & ~write_mask[XTC_TAP_FIELD_LSB+:XTC_TAP_FIELD_W]) |
      action[XTC_TAP_FIELD_LSB+:XTC_TAP_FIELD_W];

  // events
  logic [EVENTS-1:0] event_source;
  logic [EVENTS-1:0] event_clear;

  assign event_source[EVENT_OVERFLOW] = outbuf_status_i.overflow;
  assign event_source[EVENT_SYNC_LOST] = frame_status_i.sync_lost;
  assign event_source[EVENT_REALIGN] = frame_status_i.realign;
  assign event_source[EVENT_SLIP] = frame_status_i.slip;
  assign event_source[EVENT_DEFECT_START] = fe_status_i.defect_start;
  assign event_source[EVENT_DRIFT_DISABLE] = fe_status_i.drift_disable;
  assign event_clear = event_write ? action[EVENTS-1:0] : '0;

  // counter increments
  logic [COUNTERS-1:0][INC_W-1:0] increment;
  logic [COUNTERS-1:0] count_clear;

  assign increment[CNT_SYNC_FOUND] = INC_W'(frame_status_i.sync_found);
  assign increment[CNT_SYNC_MISSED] = INC_W'(frame_status_i.sync_missed);
  assign increment[CNT_SLIPS] = INC_W'(frame_status_i.slip);
  assign increment[CNT_DROPPED_BITS] = INC_W'(frame_status_i.dropped_bits);

  // the head frequency's framing events have no register
  logic unused_frame_events;
  assign unused_frame_events = frame_status_i.window_mark ^ frame_status_i.miss_counted;
  assign increment[CNT_LOST_BEATS] = INC_W'(outbuf_status_i.lost_beat);
  assign increment[CNT_DEFECTS] = INC_W'(fe_status_i.defect_start);
  assign count_clear = clear_write ? action[CNT_CLEAR_LSB+:CNT_CLEAR_W] : '0;

  // saturating counters, a clear keeps the amount of its own cycle
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [COUNT_W:0] sum;

    assign sum = {1'b0, count_clear[i] ? COUNT_W'(0) : count_q[i]} + (COUNT_W + 1)'(increment[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else begin
        count_q[i] <= sum[COUNT_W] ? {COUNT_W{1'b1}} : sum[COUNT_W-1:0];
      end
    end
  end

  // registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      event_en_q <= EVENT_EN_RESET[EVENTS-1:0];
      fe_init_q <= FE_INIT_RESET[FE_INIT_GAIN_W+FE_INIT_OFFSET_W-1:0];
      swap_cutoff_q <= PEQ_SWAP_RESET[PEQ_SWAP_CUTOFF_LSB+:PEQ_SWAP_CUTOFF_W];
      coef_write_q <= '0;
      swap_q <= '0;
    end else begin
      event_q <= (event_q & ~event_clear) | event_source;

      if (event_en_write) begin
        event_en_q <= merge_write({{(REG_W - EVENTS) {1'b0}}, event_en_q}, wdata_i, strb_i,
                                  EVENT_MASK) [EVENTS-1:0];
      end

      if (fe_init_write) begin
        fe_init_q <= merge_write(
            {
              {(REG_W - FE_INIT_GAIN_W - FE_INIT_OFFSET_W) {1'b0}}, fe_init_q
            },
            wdata_i,
            strb_i,
            FE_INIT_MASK
        ) [FE_INIT_GAIN_W+FE_INIT_OFFSET_W-1:0];
      end

      if (swap_write) begin
        swap_cutoff_q <= swap_cutoff;
      end

      coef_write_q.write <= shadow_write;
      if (shadow_write) begin
        coef_write_q.index <= PEQ_TAP_IDX_W'(table_index);
        coef_write_q.value <= shadow_merged;
      end

      swap_q.request <= swap_write && action[PEQ_SWAP_SWAP_LSB];
      if (swap_write) begin
        swap_q.cutoff <= swap_cutoff;
      end
    end
  end

  // canceller registers, nrc_rdc4 only
  if (XTC_EN) begin : g_xtc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xtc_ctrl_q  <= XTC_CTRL_RESET;
        xtc_skew_q  <= XTC_SKEW_RESET;
        tap_write_q <= '0;
      end else begin
        // the set comes while the sequencer is busy, when every write of XTC_CTRL is refused
        if (xtc_set_i) begin
          xtc_ctrl_q[XTC_CTRL_SUBTRACT_LSB] <= 1'b1;
          xtc_ctrl_q[XTC_CTRL_ADAPT_LSB] <= 1'b1;
        end else if (xtc_ctrl_write) begin
          xtc_ctrl_q <= merge_write(xtc_ctrl_q, wdata_i, strb_i, XTC_CTRL_MASK);
        end

        if (xtc_skew_write) begin
          xtc_skew_q <= merge_write(xtc_skew_q, wdata_i, strb_i, SKEW_WRITABLE);
        end

        tap_write_q.write <= xtc_tap_write;
        if (xtc_tap_write) begin
          tap_write_q.neighbour <= tap_neighbour;
          tap_write_q.index <= XTC_TAP_IDX_W'(tap_index);
          tap_write_q.value <= tap_merged;
        end
      end
    end
  end else begin : g_no_xtc
    assign xtc_ctrl_q  = '0;
    assign xtc_skew_q  = '0;
    assign tap_write_q = '0;

    logic unused_xtc;
    assign unused_xtc = ^{xtc_set_i, xtc_coef_i, xtc_status_i, xtc_ctrl_write, xtc_skew_write,
                          xtc_tap_write, tap_merged};
  end

  // response, one cycle after the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (access_i) begin
      rdata_q <= error ? '0 : read_value;
      error_q <= error;
    end
  end

  assign rdata_o = rdata_q;
  assign error_o = error_q;

  assign fe_beam_cfg_o.gain_init = fe_init_q[FE_INIT_GAIN_LSB+:FE_INIT_GAIN_W];
  assign fe_beam_cfg_o.offset_init = fe_init_q[FE_INIT_OFFSET_LSB+:FE_INIT_OFFSET_W];
  assign peq_coef_write_o = coef_write_q;
  assign peq_swap_o = swap_q;
  assign xtc_tap_write_o = tap_write_q;

  assign xtc_cfg_o.subtract = xtc_ctrl_q[XTC_CTRL_SUBTRACT_LSB];
  assign xtc_cfg_o.adapt = xtc_ctrl_q[XTC_CTRL_ADAPT_LSB];
  assign xtc_cfg_o.mu_shift = xtc_ctrl_q[XTC_CTRL_MU_SHIFT_LSB+:XTC_CTRL_MU_SHIFT_W];
  assign xtc_cfg_o.leak_shift = xtc_ctrl_q[XTC_CTRL_LEAK_SHIFT_LSB+:XTC_CTRL_LEAK_SHIFT_W];
  assign xtc_cfg_o.skew[0] = xtc_skew_q[XTC_SKEW_LOWER_LSB+:XTC_SKEW_FIELD_W];
  assign xtc_cfg_o.skew[1] = xtc_skew_q[XTC_SKEW_UPPER_LSB+:XTC_SKEW_FIELD_W];
  assign irq_o = |(event_q & event_en_q);

  // the counter read decode takes one counter per word, in index order
  if (int'(BEAM_CNT_DEFECTS) != int'(BEAM_CNT_SYNC_FOUND) + 4 * CNT_DEFECTS ||
      CNT_DEFECTS != COUNTERS - 1) begin : gen_counter_check
    $fatal(1, "nrc_regbank_beam: counters are not on consecutive words");
  end

  `NRC_ASSERT(a_swap_pulse, swap_q.request |=> !swap_q.request, clk_i, rst_ni)
  `NRC_ASSERT(a_coef_write_pulse, coef_write_q.write |=> !coef_write_q.write, clk_i, rst_ni)
  `NRC_ASSERT(a_no_swap_while_pending, swap_q.request |-> !$past(peq_status_i.swap_pending), clk_i,
              rst_ni)
  `NRC_ASSERT(a_no_write_while_pending, coef_write_q.write |-> !$past(peq_status_i.swap_pending),
              clk_i, rst_ni)
  `NRC_ASSERT(a_tap_write_pulse, xtc_tap_write_o.write |=> !xtc_tap_write_o.write, clk_i, rst_ni)
  `NRC_ASSERT(a_xtc_ctrl_held, owned_i && !xtc_set_i |=> $stable(xtc_ctrl_q), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_access_known, access_i, clk_i, rst_ni)

endmodule
