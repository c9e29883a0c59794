`include "nrc_assert.svh"

module nrc_framer_grid
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  logic                            step_i,
    input  logic                            match_i,
    input  logic          [ MISMATCH_W-1:0] mismatches_i,
    input  logic                            defect_i,
    input  logic                            search_en_i,
    input  logic          [ SYNC_LEN_W-1:0] len_i,
    input  logic          [            3:0] loss_limit_i,
    input  logic          [FRAME_POS_W-1:0] frame_bits_i,
    input  logic          [FRAME_POS_W-1:0] window_low_i,
    input  logic          [FRAME_POS_W-1:0] window_high_i,
    input  logic          [ SYNC_LEN_W-1:0] sync_index_i,
    input  logic          [ SYNC_LEN_W-1:0] flywheel_index_i,
    input  logic          [    SINCE_W-1:0] defect_span_i,
    input  logic          [ SYNC_LEN_W-1:0] hunt_span_i,
    output logic                            mark_valid_o,
    output logic                            mark_clear_newer_o,
    output logic          [ SYNC_LEN_W-1:0] mark_index_o,
    output frame_tag_t                      mark_tag_o,
    output frame_status_t                   status_o
);

  localparam int unsigned RANK_W = 4;
  localparam int unsigned KEY_W = MISMATCH_W + RANK_W;

  sync_state_e state_q;
  sync_state_e state_d;
  logic [FRAME_POS_W-1:0] pos_q;
  logic [FRAME_POS_W-1:0] pos_d;
  logic [3:0] misses_q;
  logic [3:0] misses_d;
  logic [SINCE_W-1:0] since_defect_q;
  logic [SINCE_W-1:0] since_defect;
  logic in_window;
  logic window_end;
  logic grid_point;
  logic excused;

  // best candidate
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

  // start marks and status
  logic tag_clear_newer;
  logic [SYNC_LEN_W-1:0] tag_index;
  logic tag_sync;
  logic tag_flywheel;
  frame_tag_t tag;
  frame_status_t status_d;
  frame_status_t status_q;

  // window and excused misses
  assign in_window = (pos_q >= window_low_i) && (pos_q <= window_high_i);
  assign window_end = (pos_q == window_high_i);
  assign grid_point = (pos_q == frame_bits_i);
  assign since_defect = defect_i ? '0 :
      (since_defect_q == '1) ? since_defect_q : since_defect_q + 1'b1;
  assign excused = (since_defect < defect_span_i);

  // best match, ranked by mismatches, then distance from the centre, early side first
  assign hunting = (state_q == SYNC_SEARCH) || (state_q == SYNC_LOST);
  assign hunt_now = hunt_q || (match_i && search_en_i);
  assign hunt_age = hunt_q ? hunt_age_q : '0;
  assign hunt_close = hunt_now && (hunt_age == hunt_span_i);
  assign hunt_age_d = hunt_age + 1'b1;

  // the grid is a multiple of 16 bits, so the low position bits give the offset
  always_comb begin
    rank = '0;
    if (!hunting) begin
      rank = pos_q[3] ? {~pos_q[2:0], 1'b1} : {pos_q[2:0], 1'b0};
    end
  end

  assign key = {mismatches_i, rank};
  assign candidate = match_i && (hunting ? hunt_now : in_window);
  assign record = candidate && (!best_valid_q || (key < best_key_q));
  assign decide = hunting ? hunt_close : window_end;

  assign accept_index = record ? sync_index_i : best_index_q;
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
      best_index_d = len_i;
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
          end else begin
            status_d.window_mark = 1'b1;
          end
        end else if (window_end) begin
          tag_flywheel = 1'b1;
          state_d = SYNC_FLYWHEEL;
          pos_d = window_high_i - frame_bits_i + 1'b1;
          status_d.sync_missed = 1'b1;
          if (!excused) begin
            status_d.miss_counted = 1'b1;
            misses_d = misses_q + 1'b1;
            if (misses_q + 1'b1 >= loss_limit_i) begin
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
          tag_index = sync_index_i;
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
    end else if (clear_i) begin
      state_q <= SYNC_SEARCH;
      pos_q <= '0;
      misses_q <= '0;
      since_defect_q <= '1;
      status_q <= '0;
      hunt_q <= 1'b0;
      best_valid_q <= 1'b0;
    end else if (step_i) begin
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
      status_q.window_mark <= 1'b0;
      status_q.miss_counted <= 1'b0;
      status_q.dropped_bits <= '0;
    end
  end

  assign status_o = status_q;
  // a clearing mark always sits on the accepted start, so one index serves both
  assign mark_valid_o = tag_sync || tag_flywheel;
  assign mark_clear_newer_o = tag_clear_newer;
  assign mark_index_o = tag_flywheel ? flywheel_index_i : tag_index;
  assign mark_tag_o = tag;

  `NRC_ASSERT(a_single_tag, !(tag_sync && tag_flywheel), clk_i, rst_ni)
  `NRC_ASSERT(a_clear_at_accept, !tag_clear_newer || (tag_sync && tag_index == accept_index),
              clk_i, rst_ni)

  // a start must be marked before the packer looks at its bit
  `NRC_ASSERT(a_tag_in_line, step_i && tag_sync |-> 32'(tag_index) <= FRAME_DELAY_BITS - 2, clk_i,
              rst_ni)
  `NRC_ASSERT(a_hunt_state, hunt_q |-> hunting, clk_i, rst_ni)

  `NRC_ASSERT(a_window_mark_found,
              status_q.window_mark |-> status_q.sync_found && !status_q.slip && !status_q.realign,
              clk_i, rst_ni)
  `NRC_ASSERT(a_counted_miss, status_q.miss_counted |-> status_q.sync_missed, clk_i, rst_ni)

  `NRC_COVER(c_early_slip, step_i && status_d.slip && accept_low[3], clk_i, rst_ni)
  `NRC_COVER(c_late_slip, step_i && status_d.dropped_bits != '0, clk_i, rst_ni)
  `NRC_COVER(c_later_better, step_i && record && best_valid_q, clk_i, rst_ni)
  `NRC_COVER(c_excused_miss, step_i && status_d.sync_missed && excused, clk_i, rst_ni)

endmodule
