`include "nrc_assert.svh"

module nrc_framer
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          flush_i,
    input  frame_cfg_t    cfg_i,
    input  soft_bit_t     bit_i,
    output beat_t         beat_o,
    output frame_status_t status_o
);

  localparam int unsigned DEPTH = FRAME_DELAY_BITS;
  localparam int unsigned GROUPS = SYNC_W / 8;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned PAIRS = GROUPS / 2;
  localparam int unsigned PAIR_W = GROUP_W + 1;
  localparam int unsigned MISMATCH_W = PAIR_W + 1;
  localparam int unsigned RANK_W = 4;
  localparam int unsigned KEY_W = MISMATCH_W + RANK_W;
  localparam int unsigned SINCE_W = 6;
  localparam int unsigned GAP_W = $clog2(BEAT_GAP);
  localparam logic [FRAME_BEATS_W-1:0] BEATS_MIN = FRAME_BEATS_W'(FRAME_BEATS_MIN);
  localparam logic [FRAME_BEATS_W-1:0] BEATS_MAX = FRAME_BEATS_W'(FRAME_BEATS_MAX);
  localparam logic [SYNC_LEN_W-1:0] LEN_MAX = SYNC_LEN_W'(SYNC_W);
  localparam logic [GAP_W-1:0] GAP_OPEN = GAP_W'(BEAT_GAP - 1);

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic last;
    logic [TDATA_W-1:0] data;
  } queued_beat_t;

  logic clear;
  logic clear_step;
  logic [3:0] clear_q;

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
  logic [SYNC_LEN_W-1:0] len_d;
  logic [FRAME_BEATS_W-1:0] beats_d;
  logic [SYNC_W-1:0] len_mask;

  // detection pipeline
  logic [SYNC_W-1:0] history_q;
  logic [SYNC_LEN_W-1:0] received_q;
  soft_bit_t stage1_q;
  logic stage1_long_q;
  soft_bit_t stage2_q;
  logic stage2_long_q;
  logic [SYNC_W-1:0] mismatch;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_q;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_d;
  soft_bit_t stage3_q;
  logic stage3_long_q;
  logic [PAIRS-1:0][PAIR_W-1:0] pair_count_q;
  soft_bit_t stage4_q;
  logic stage4_long_q;
  logic [MISMATCH_W-1:0] mismatches_q;
  logic match;

  // grid and state
  sync_state_e state_q;
  sync_state_e state_d;
  logic [FRAME_POS_W-1:0] pos_q;
  logic [FRAME_POS_W-1:0] pos_d;
  logic [3:0] misses_q;
  logic [3:0] misses_d;
  logic [SINCE_W-1:0] since_defect_q;
  logic [SINCE_W-1:0] since_defect;
  logic step;
  logic in_window;
  logic window_end;
  logic grid_point;
  logic excused;
  logic hunting;
  logic hunt_now;
  logic hunt_close;
  logic [SYNC_LEN_W-1:0] hunt_age;
  logic hunt_q;
  logic hunt_d;
  logic [SYNC_LEN_W-1:0] hunt_age_q;
  logic [SYNC_LEN_W-1:0] hunt_age_d;
  logic candidate;
  logic record;
  logic decide;
  logic [RANK_W-1:0] rank;
  logic [KEY_W-1:0] key;
  logic best_valid_q;
  logic best_valid_d;
  logic [KEY_W-1:0] best_key_q;
  logic [KEY_W-1:0] best_key_d;
  logic [SYNC_LEN_W-1:0] best_index_q;
  logic [SYNC_LEN_W-1:0] best_index_d;
  logic [SYNC_LEN_W-1:0] best_age_q;
  logic [SYNC_LEN_W-1:0] best_age_d;
  logic [3:0] best_low_q;
  logic [3:0] best_low_d;
  logic [SYNC_LEN_W-1:0] accept_index;
  logic [SYNC_LEN_W-1:0] accept_age;
  logic [3:0] accept_low;
  logic tag_clear_newer;
  logic [SYNC_LEN_W-1:0] tag_index;
  logic tag_sync;
  logic tag_flywheel;
  frame_tag_t tag;
  frame_status_t status_d;
  frame_status_t status_q;

  // delay line
  line_bit_t line_bit_q[DEPTH];
  frame_tag_t line_tag_q[DEPTH];
  frame_tag_t line_tag_d[DEPTH];
  line_bit_t leaving_bit;
  frame_tag_t leaving_tag;
  logic next_start;

  // packer
  logic open_q;
  logic open_d;
  logic first_q;
  logic first_d;
  logic slip_q;
  logic slip_d;
  logic unsync_q;
  logic unsync_d;
  logic [FILL_W-1:0] fill_q;
  logic [FILL_W-1:0] fill_d;
  logic [FRAME_BEATS_W-1:0] sent_q;
  logic [FRAME_BEATS_W-1:0] sent_d;
  logic [TDATA_W-1:0] acc_q;
  logic [TDATA_W-1:0] acc_d;
  logic [TDATA_W-1:0] acc_placed;
  logic [TDATA_W-1:0] erased_beat;
  logic emit;
  queued_beat_t emit_beat;
  logic emit_last;
  logic [FRAME_BEATS_W-1:0] sent_next;

  // output queue
  queued_beat_t queue_q[2];
  logic [1:0] queue_count_q;
  logic [GAP_W-1:0] gap_q;
  logic pop;
  beat_t beat_q;

  // a clear travels with the bits so that every bit before it is packed first
  assign clear = flush_i || !cfg_i.enable;
  assign clear_step = clear_q[3];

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
    end
  end

  // history and mismatch count
  function automatic logic [GROUP_W-1:0] popcount8(input logic [7:0] value);
    logic [1:0] two [4];
    logic [2:0] four[2];
    for (int i = 0; i < 4; i++) begin
      two[i] = {1'b0, value[2*i]} + {1'b0, value[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      four[i] = {1'b0, two[2*i]} + {1'b0, two[2*i+1]};
    end
    return {1'b0, four[0]} + {1'b0, four[1]};
  endfunction

  assign mismatch = (history_q ^ pattern_q) & mask_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_count_d[g] = popcount8(mismatch[8*g+:8]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
      received_q <= '0;
      stage1_q <= '0;
      stage1_long_q <= 1'b0;
      stage2_q <= '0;
      stage2_long_q <= 1'b0;
      group_count_q <= '0;
      stage3_q <= '0;
      stage3_long_q <= 1'b0;
      pair_count_q <= '0;
      stage4_q <= '0;
      stage4_long_q <= 1'b0;
      mismatches_q <= '0;
      clear_q <= '0;
    end else begin
      clear_q  <= {clear_q[2:0], clear};

      stage1_q <= bit_i;
      if (clear) begin
        history_q <= '0;
        received_q <= '0;
        stage1_q.valid <= 1'b0;
      end else if (bit_i.valid) begin
        history_q <= {history_q[SYNC_W-2:0], bit_i.bit_value};
        if (received_q != '1) begin
          received_q <= received_q + 1'b1;
        end
        stage1_long_q <= (received_q >= len_q - 1'b1);
      end

      stage2_q <= stage1_q;
      stage2_long_q <= stage1_long_q;
      group_count_q <= group_count_d;

      stage3_q <= stage2_q;
      stage3_long_q <= stage2_long_q;
      for (int i = 0; i < PAIRS; i++) begin
        pair_count_q[i] <= {1'b0, group_count_q[2*i]} + {1'b0, group_count_q[2*i+1]};
      end

      stage4_q <= stage3_q;
      stage4_long_q <= stage3_long_q;
      mismatches_q <= {1'b0, pair_count_q[0]} + {1'b0, pair_count_q[1]};
    end
  end

  // grid and state
  assign step = stage4_q.valid && !clear_step;
  assign match = stage4_long_q && (len_q != '0) && (mismatches_q <= MISMATCH_W'(tol_q));
  assign in_window = (pos_q >= window_low_q) && (pos_q <= window_high_q);
  assign window_end = (pos_q == window_high_q);
  assign grid_point = (pos_q == frame_bits_q);
  assign since_defect = stage4_q.defect ? '0 :
      (since_defect_q == '1) ? since_defect_q : since_defect_q + 1'b1;
  assign excused = (since_defect < defect_span_q);

  // best match, ranked by mismatches, then distance from the centre, early side first
  assign hunting = (state_q == SYNC_SEARCH) || (state_q == SYNC_LOST);
  assign hunt_now = hunt_q || match;
  assign hunt_age = hunt_q ? hunt_age_q : '0;
  assign hunt_close = hunt_now && (hunt_age == hunt_span_q);
  assign hunt_age_d = hunt_age + 1'b1;

  // the grid is a multiple of 16 bits, so the low position bits give the offset
  always_comb begin
    rank = '0;
    if (!hunting) begin
      rank = pos_q[3] ? {~pos_q[2:0], 1'b1} : {pos_q[2:0], 1'b0};
    end
  end

  assign key = {mismatches_q, rank};
  assign candidate = match && (hunting || in_window);
  assign record = candidate && (!best_valid_q || (key < best_key_q));
  assign decide = hunting ? hunt_close : window_end;

  assign accept_index = record ? sync_index_q : best_index_q;
  assign accept_age = record ? SYNC_LEN_W'(1) : best_age_q;
  assign accept_low = record ? pos_q[3:0] : best_low_q;

  always_comb begin
    best_valid_d = best_valid_q;
    best_key_d   = best_key_q;
    best_index_d = best_index_q + 1'b1;
    best_age_d   = best_age_q + 1'b1;
    best_low_d   = best_low_q;
    if (decide) begin
      best_valid_d = 1'b0;
    end else if (record) begin
      best_valid_d = 1'b1;
      best_key_d   = key;
      best_index_d = len_q;
      best_age_d   = SYNC_LEN_W'(2);
      best_low_d   = pos_q[3:0];
    end
  end

  always_comb begin
    state_d = state_q;
    pos_d = pos_q + 1'b1;
    misses_d = misses_q;
    hunt_d = 1'b0;
    tag_sync = 1'b0;
    tag_flywheel = 1'b0;
    tag_clear_newer = 1'b0;
    tag_index = accept_index;
    tag = '0;
    tag.start = 1'b1;
    status_d = '0;

    unique case (state_q)
      SYNC_SEARCH: begin
        pos_d  = '0;
        hunt_d = hunt_now && !hunt_close;
        if (hunt_close) begin
          tag_sync = 1'b1;
          state_d = SYNC_LOCKED;
          pos_d = FRAME_POS_W'(accept_age);
          status_d.sync_found = 1'b1;
        end
      end

      SYNC_LOCKED, SYNC_FLYWHEEL: begin
        if (window_end && (record || best_valid_q)) begin
          tag_sync = 1'b1;
          state_d = SYNC_LOCKED;
          pos_d = FRAME_POS_W'(accept_age);
          misses_d = '0;
          status_d.sync_found = 1'b1;
          if (accept_low != '0) begin
            tag.slip = 1'b1;
            status_d.slip = 1'b1;
            if (!accept_low[3]) begin
              status_d.dropped_bits = {1'b0, accept_low};
            end
          end
        end else if (window_end) begin
          tag_flywheel = 1'b1;
          state_d = SYNC_FLYWHEEL;
          pos_d = window_high_q - frame_bits_q + 1'b1;
          status_d.sync_missed = 1'b1;
          if (!excused) begin
            misses_d = misses_q + 1'b1;
            if (misses_q + 1'b1 >= loss_limit_q) begin
              tag.unsync = 1'b1;
              state_d = SYNC_LOST;
              status_d.sync_lost = 1'b1;
            end
          end
        end
      end

      SYNC_LOST: begin
        hunt_d = hunt_now && !hunt_close;
        if (hunt_close) begin
          // flywheel starts placed after the new mark belong to the old grid
          tag_sync = 1'b1;
          tag_clear_newer = 1'b1;
          tag.slip = 1'b1;
          state_d = SYNC_LOCKED;
          pos_d = FRAME_POS_W'(accept_age);
          misses_d = '0;
          status_d.sync_found = 1'b1;
          status_d.realign = 1'b1;
        end else if (grid_point) begin
          tag_sync = 1'b1;
          tag_index = sync_index_q;
          tag.unsync = 1'b1;
          pos_d = FRAME_POS_W'(1);
        end
      end

      default: begin
        state_d = SYNC_SEARCH;
      end
    endcase
    status_d.state = state_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SYNC_SEARCH;
      pos_q <= '0;
      misses_q <= '0;
      since_defect_q <= '1;
      status_q <= '0;
      hunt_q <= 1'b0;
      hunt_age_q <= '0;
      best_valid_q <= 1'b0;
      best_key_q <= '0;
      best_index_q <= '0;
      best_age_q <= '0;
      best_low_q <= '0;
    end else if (clear_step) begin
      state_q <= SYNC_SEARCH;
      pos_q <= '0;
      misses_q <= '0;
      since_defect_q <= '1;
      status_q <= '0;
      hunt_q <= 1'b0;
      best_valid_q <= 1'b0;
    end else if (step) begin
      state_q <= state_d;
      pos_q <= pos_d;
      misses_q <= misses_d;
      since_defect_q <= since_defect;
      status_q <= status_d;
      hunt_q <= hunt_d;
      hunt_age_q <= hunt_age_d;
      best_valid_q <= best_valid_d;
      best_key_q <= best_key_d;
      best_index_q <= best_index_d;
      best_age_q <= best_age_d;
      best_low_q <= best_low_d;
    end else begin
      status_q.sync_found <= 1'b0;
      status_q.sync_missed <= 1'b0;
      status_q.sync_lost <= 1'b0;
      status_q.realign <= 1'b0;
      status_q.slip <= 1'b0;
      status_q.dropped_bits <= '0;
    end
  end

  assign status_o = status_q;

  // delay line
  assign leaving_bit = line_bit_q[DEPTH-1];
  assign leaving_tag = line_tag_q[DEPTH-1];
  assign next_start = line_tag_q[DEPTH-2].start;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      line_tag_d[j] = (j == 0) ? '0 : line_tag_q[j-1];
      if (tag_clear_newer && (SYNC_LEN_W'(j) < accept_index)) begin
        line_tag_d[j] = '0;
      end
      if (tag_sync && (SYNC_LEN_W'(j) == tag_index)) begin
        line_tag_d[j] = tag;
      end
      if (tag_flywheel && (SYNC_LEN_W'(j) == flywheel_index_q)) begin
        line_tag_d[j] = tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < DEPTH; j++) begin
        line_tag_q[j] <= '0;
      end
    end else if (clear_step) begin
      for (int j = 0; j < DEPTH; j++) begin
        line_tag_q[j] <= '0;
      end
    end else if (step) begin
      line_tag_q <= line_tag_d;
    end
  end

  // bit data needs no reset, only tagged bits are packed
  always_ff @(posedge clk_i) begin
    if (step) begin
      line_bit_q[0] <= '{
          bit_value: stage4_q.bit_value,
          llr: stage4_q.llr,
          erasure: stage4_q.erasure
      };
      for (int j = 1; j < DEPTH; j++) begin
        line_bit_q[j] <= line_bit_q[j-1];
      end
    end
  end

  // beat packer
  always_comb begin
    for (int i = 0; i < BEAT_BITS; i++) begin
      erased_beat[i] = 1'b0;
      erased_beat[BEAT_BITS+LLR_W*i+:LLR_W] = '0;
      erased_beat[BEAT_BITS+LLR_W*BEAT_BITS+i] = 1'b1;
    end
  end

  always_comb begin
    acc_placed = acc_q;
    for (int i = 0; i < BEAT_BITS; i++) begin
      if (FILL_W'(i) == fill_q) begin
        acc_placed[i] = leaving_bit.bit_value;
        acc_placed[BEAT_BITS+LLR_W*i+:LLR_W] = leaving_bit.llr;
        acc_placed[BEAT_BITS+LLR_W*BEAT_BITS+i] = leaving_bit.erasure;
      end
    end
  end

  assign sent_next = sent_q + 1'b1;

  always_comb begin
    open_d = open_q;
    first_d = first_q;
    slip_d = slip_q;
    unsync_d = unsync_q;
    fill_d = fill_q;
    sent_d = sent_q;
    acc_d = acc_q;
    emit = 1'b0;
    emit_last = 1'b0;
    emit_beat.data = acc_q;

    if (clear_step) begin
      // close the open frame, fully erased when no position is filled
      if (open_q) begin
        emit = 1'b1;
        emit_last = 1'b1;
      end
      open_d = 1'b0;
      fill_d = '0;
      acc_d  = erased_beat;
    end else if (step) begin
      if (leaving_tag.start) begin
        if (open_q) begin
          emit = 1'b1;
          emit_last = 1'b1;
        end
        open_d = 1'b1;
        first_d = 1'b1;
        slip_d = leaving_tag.slip;
        unsync_d = leaving_tag.unsync;
        sent_d = '0;
        fill_d = FILL_W'(1);
        acc_d = erased_beat;
        acc_d[0] = leaving_bit.bit_value;
        acc_d[BEAT_BITS+:LLR_W] = leaving_bit.llr;
        acc_d[BEAT_BITS+LLR_W*BEAT_BITS] = leaving_bit.erasure;
      end else if (open_q) begin
        fill_d = fill_q + 1'b1;
        acc_d  = acc_placed;
        if (fill_q == FILL_W'(BEAT_BITS - 1)) begin
          emit = 1'b1;
          emit_beat.data = acc_placed;
          emit_last = (sent_next == beats_q) || next_start;
          first_d = 1'b0;
          sent_d = sent_next;
          acc_d = erased_beat;
          if (emit_last) begin
            open_d = 1'b0;
          end
        end
      end
    end

    emit_beat.last = emit_last;
    emit_beat.user = '0;
    emit_beat.user[TUSER_FRAME_START] = first_q;
    emit_beat.user[TUSER_SLIP] = slip_q;
    emit_beat.user[TUSER_UNSYNC] = unsync_q;
    emit_beat.user[TUSER_TRUNCATED] = emit_last && (sent_next < beats_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      first_q <= 1'b0;
      slip_q <= 1'b0;
      unsync_q <= 1'b0;
      fill_q <= '0;
      sent_q <= '0;
      acc_q <= '0;
    end else begin
      open_q <= open_d;
      first_q <= first_d;
      slip_q <= slip_d;
      unsync_q <= unsync_d;
      fill_q <= fill_d;
      sent_q <= sent_d;
      acc_q <= acc_d;
    end
  end

  // output queue and beat spacing
  assign pop = (queue_count_q != '0) && (gap_q == GAP_OPEN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q[0] <= '0;
      queue_q[1] <= '0;
      queue_count_q <= '0;
      gap_q <= GAP_OPEN;
      beat_q <= '0;
    end else begin
      beat_q.valid <= pop;
      if (pop) begin
        beat_q.last <= queue_q[0].last;
        beat_q.user <= queue_q[0].user;
        beat_q.data <= queue_q[0].data;
        gap_q <= '0;
      end else if (gap_q != GAP_OPEN) begin
        gap_q <= gap_q + 1'b1;
      end

      unique case ({
        emit, pop
      })
        2'b10: begin
          queue_q[queue_count_q[0]] <= emit_beat;
          queue_count_q <= queue_count_q + 1'b1;
        end
        2'b01: begin
          queue_q[0] <= queue_q[1];
          queue_count_q <= queue_count_q - 1'b1;
        end
        2'b11: begin
          if (queue_count_q == 2'd1) begin
            queue_q[0] <= emit_beat;
          end else begin
            queue_q[0] <= queue_q[1];
            queue_q[1] <= emit_beat;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign beat_o = beat_q;

  // beat spacing and queue
  `NRC_ASSERT(a_beat_rate, beat_o.valid |=> !beat_o.valid [* (BEAT_GAP - 1)], clk_i, rst_ni)
  `NRC_ASSERT(a_queue_room, emit |-> queue_count_q < 2'd2 || pop, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_beat_known, beat_o.valid, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_step_known, step, clk_i, rst_ni)

  // fill stays inside the current beat
  `NRC_ASSERT(a_fill_in_beat, step && leaving_tag.start && open_q |-> fill_q != '0, clk_i, rst_ni)
  `NRC_ASSERT(a_single_tag, !(tag_sync && tag_flywheel), clk_i, rst_ni)

  // a start must be marked before the packer looks at its bit
  `NRC_ASSERT(a_tag_in_line, step && tag_sync |-> 32'(tag_index) <= DEPTH - 2, clk_i, rst_ni)
  `NRC_ASSERT(a_hunt_state, hunt_q |-> hunting, clk_i, rst_ni)

  // frame length invariant on the output
`ifndef SYNTHESIS
  logic [FRAME_BEATS_W:0] out_beats_q;
  logic out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_beats_q <= '0;
      out_open_q  <= 1'b0;
    end else if (beat_o.valid) begin
      out_beats_q <= beat_o.user[TUSER_FRAME_START] ? (FRAME_BEATS_W + 1)'(1) : out_beats_q + 1'b1;
      out_open_q  <= !beat_o.last;
    end
  end

  `NRC_ASSERT(a_start_after_last, beat_o.valid && !out_open_q |-> beat_o.user[TUSER_FRAME_START],
              clk_i, rst_ni)
  `NRC_ASSERT(a_no_start_in_frame, beat_o.valid && out_open_q |-> !beat_o.user[TUSER_FRAME_START],
              clk_i, rst_ni)
  `NRC_ASSERT(
      a_frame_length,
      beat_o.valid && beat_o.last && !beat_o.user[TUSER_TRUNCATED] |-> (beat_o.user[TUSER_FRAME_START] ? (FRAME_BEATS_W + 1)'(1) : out_beats_q + 1'b1) == {1'b0, beats_q},
      clk_i, rst_ni)
  `NRC_ASSERT(
      a_frame_bound,
      beat_o.valid && !beat_o.last |-> (beat_o.user[TUSER_FRAME_START] ? (FRAME_BEATS_W + 1)'(1) : out_beats_q + 1'b1) < {1'b0, beats_q},
      clk_i, rst_ni)
`endif

  `NRC_COVER(c_early_slip, step && status_d.slip && accept_low[3], clk_i, rst_ni)
  `NRC_COVER(c_late_slip, step && status_d.dropped_bits != '0, clk_i, rst_ni)
  `NRC_COVER(c_truncate, emit && emit_beat.user[TUSER_TRUNCATED], clk_i, rst_ni)
  `NRC_COVER(c_later_better, step && record && best_valid_q, clk_i, rst_ni)
  `NRC_COVER(c_excused_miss, step && status_d.sync_missed && excused, clk_i, rst_ni)

endmodule
