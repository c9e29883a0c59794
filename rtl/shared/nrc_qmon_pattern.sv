`include "nrc_assert.svh"

module nrc_qmon_pattern
  import nrc_pkg::*;
  import nrc_shared_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // beat fields
    input logic                 load_i,
    input logic                 frame_start_i,
    input logic [BEAT_BITS-1:0] bits_i,
    input logic [BEAT_BITS-1:0] erasures_i,

    // settings
    input logic                     enable_i,
    input logic [QM_SYNC_LEN_W-1:0] sync_len_i,
    input logic                     min_run3_i,

    output logic                  busy_o,
    output logic [QM_COUNT_W-1:0] bits_o,
    output logic [QM_COUNT_W-1:0] errors_o,
    output logic [QM_COUNT_W-1:0] events_o
);

  localparam int unsigned PAIRS = BEAT_BITS / 2;
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIRS + 1);
  localparam int unsigned GAP_W = $clog2(EVENT_GAP + 1);
  localparam int unsigned POS_MAX = (1 << PATTERN_POS_W) - 1;

  typedef struct packed {
    logic aligned;
    logic [PATTERN_POS_W-1:0] pos;
    logic [PATTERN_LFSR_W-1:0] lfsr;
    logic [1:0] repeat_count;
    logic [GAP_W-1:0] gap;
  } track_t;

  typedef struct packed {
    track_t track;
    logic   compared;
    logic   error;
    logic   event_start;
  } step_t;

  // one position of the pattern
  function automatic step_t check_position(track_t current, logic frame_start, logic bit_value,
                                           logic erased, logic enable,
                                           logic [PATTERN_POS_W-1:0] mark_len, logic run3);
    step_t  result;
    track_t next;
    next = current;
    result.compared = 1'b0;
    result.error = 1'b0;
    result.event_start = 1'b0;

    if (frame_start) begin
      next.aligned = 1'b1;
      next.pos = '0;
      next.lfsr = PATTERN_SEED;
      next.repeat_count = '0;
      next.gap = GAP_W'(EVENT_GAP);
    end

    if (next.aligned) begin
      if (next.pos >= mark_len) begin
        if (enable && !erased) begin
          result.compared = 1'b1;
          result.error = bit_value ^ next.lfsr[0];
          result.event_start = result.error && (next.gap == GAP_W'(EVENT_GAP));
          if (result.error) begin
            next.gap = '0;
          end else if (next.gap != GAP_W'(EVENT_GAP)) begin
            next.gap = next.gap + 1'b1;
          end
        end
        if (next.repeat_count == (run3 ? 2'd2 : 2'd1)) begin
          next.repeat_count = '0;
          next.lfsr = {next.lfsr[PATTERN_LFSR_W-2:0], next.lfsr[6] ^ next.lfsr[5]};
        end else begin
          next.repeat_count = next.repeat_count + 1'b1;
        end
      end
      if (next.pos != PATTERN_POS_W'(POS_MAX)) begin
        next.pos = next.pos + 1'b1;
      end
    end

    result.track = next;
    return result;
  endfunction

  function automatic logic [QM_COUNT_W-1:0] add_saturate(logic [QM_COUNT_W-1:0] count,
                                                         logic [1:0] increment);
    logic [QM_COUNT_W:0] sum;
    sum = {1'b0, count} + (QM_COUNT_W + 1)'(increment);
    return sum[QM_COUNT_W] ? '1 : sum[QM_COUNT_W-1:0];
  endfunction

  logic [BEAT_BITS-1:0] beat_bits_q;
  logic [BEAT_BITS-1:0] beat_erasures_q;
  logic frame_start_q;
  logic [PAIR_COUNT_W-1:0] pairs_left_q;
  track_t track_q;
  logic [QM_COUNT_W-1:0] compared_q;
  logic [QM_COUNT_W-1:0] errors_q;
  logic [QM_COUNT_W-1:0] events_q;

  logic [1:0] compared_add_q;
  logic [1:0] errors_add_q;
  logic [1:0] events_add_q;

  logic [PATTERN_POS_W-1:0] mark_len;
  step_t first;
  step_t second;
  logic active;

  assign mark_len = (sync_len_i > QM_SYNC_LEN_W'(SYNC_W)) ? PATTERN_POS_W'(SYNC_W) :
      PATTERN_POS_W'(sync_len_i);
  assign active = (pairs_left_q != '0);

  // two positions per cycle, earlier one first
  always_comb begin
    first = check_position(track_q, frame_start_q, beat_bits_q[0], beat_erasures_q[0], enable_i,
                           mark_len, min_run3_i);
    second = check_position(first.track, 1'b0, beat_bits_q[1], beat_erasures_q[1], enable_i,
                            mark_len, min_run3_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_bits_q <= '0;
      beat_erasures_q <= '0;
      frame_start_q <= 1'b0;
      pairs_left_q <= '0;
      track_q <= '0;
      compared_q <= '0;
      errors_q <= '0;
      events_q <= '0;
      compared_add_q <= '0;
      errors_add_q <= '0;
      events_add_q <= '0;
    end else if (clear_i) begin
      beat_bits_q <= '0;
      beat_erasures_q <= '0;
      frame_start_q <= 1'b0;
      pairs_left_q <= '0;
      track_q <= '0;
      compared_q <= '0;
      errors_q <= '0;
      events_q <= '0;
      compared_add_q <= '0;
      errors_add_q <= '0;
      events_add_q <= '0;
    end else begin
      // counts add a cycle later to keep the position chain and the wide add apart
      compared_add_q <= '0;
      errors_add_q   <= '0;
      events_add_q   <= '0;
      if (active) begin
        track_q <= second.track;
        compared_add_q <= {first.compared & second.compared, first.compared ^ second.compared};
        errors_add_q <= {first.error & second.error, first.error ^ second.error};
        events_add_q <= {
          first.event_start & second.event_start, first.event_start ^ second.event_start
        };
      end
      compared_q <= add_saturate(compared_q, compared_add_q);
      errors_q   <= add_saturate(errors_q, errors_add_q);
      events_q   <= add_saturate(events_q, events_add_q);

      if (load_i) begin
        beat_bits_q <= bits_i;
        beat_erasures_q <= erasures_i;
        frame_start_q <= frame_start_i;
        pairs_left_q <= PAIR_COUNT_W'(PAIRS);
      end else if (active) begin
        beat_bits_q <= beat_bits_q >> 2;
        beat_erasures_q <= beat_erasures_q >> 2;
        frame_start_q <= 1'b0;
        pairs_left_q <= pairs_left_q - 1'b1;
      end
    end
  end

  assign busy_o   = active || (compared_add_q != '0);
  assign bits_o   = compared_q;
  assign errors_o = errors_q;
  assign events_o = events_q;

  `NRC_ASSERT(a_no_overlap, load_i |-> (pairs_left_q <= PAIR_COUNT_W'(1)), clk_i, rst_ni)
  `NRC_ASSERT(a_errors_compared, errors_q <= compared_q, clk_i, rst_ni)
  `NRC_ASSERT(a_events_errors, events_q <= errors_q, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)

endmodule
