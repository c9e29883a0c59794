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
  localparam int unsigned POS_W = $clog2(SYNC_W + 1);

  typedef logic [POS_W-1:0] position_t;

  // the position saturates at the longest mark because it only decides whether the mark has passed
  localparam position_t POS_LIMIT = position_t'(SYNC_W);

  typedef struct packed {
    logic aligned;
    position_t pos;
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
  function automatic step_t check_position(track_t current, logic past_mark, logic bit_value,
                                           logic erased, logic enable, logic run3);
    step_t  result;
    track_t next;
    next = current;
    result.compared = 1'b0;
    result.error = 1'b0;
    result.event_start = 1'b0;

    if (current.aligned && past_mark) begin
      if (enable && !erased) begin
        result.compared = 1'b1;
        result.error = bit_value ^ current.lfsr[0];
        result.event_start = result.error && (current.gap == GAP_W'(EVENT_GAP));
        if (result.error) begin
          next.gap = '0;
        end else if (current.gap != GAP_W'(EVENT_GAP)) begin
          next.gap = current.gap + 1'b1;
        end
      end
      if (current.repeat_count == (run3 ? 2'd2 : 2'd1)) begin
        next.repeat_count = '0;
        next.lfsr = {current.lfsr[PATTERN_LFSR_W-2:0], current.lfsr[6] ^ current.lfsr[5]};
      end else begin
        next.repeat_count = current.repeat_count + 1'b1;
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

  position_t mark_len;
  position_t mark_before;
  track_t base;
  logic first_past_mark;
  logic second_past_mark;
  step_t first;
  step_t second;
  track_t track_d;
  logic active;

  assign mark_len = (sync_len_i > QM_SYNC_LEN_W'(SYNC_W)) ? POS_LIMIT : position_t'(sync_len_i);
  assign mark_before = (mark_len == '0) ? '0 : mark_len - 1'b1;
  assign active = (pairs_left_q != '0);

  // frame start
  always_comb begin
    base = track_q;
    if (frame_start_q) begin
      base.aligned = 1'b1;
      base.pos = '0;
      base.lfsr = PATTERN_SEED;
      base.repeat_count = '0;
      base.gap = GAP_W'(EVENT_GAP);
    end
  end

  // both mark tests read the registered position to keep the two positions off one carry chain
  assign first_past_mark  = (base.pos >= mark_len);
  assign second_past_mark = (base.pos >= mark_before);

  // two positions per cycle, earlier one first
  always_comb begin
    first = check_position(base, first_past_mark, beat_bits_q[0], beat_erasures_q[0], enable_i,
                           min_run3_i);
    second = check_position(first.track, second_past_mark, beat_bits_q[1], beat_erasures_q[1],
                            enable_i, min_run3_i);
    track_d = second.track;
    if (base.aligned) begin
      track_d.pos = POS_LIMIT;
      if (base.pos < POS_LIMIT - position_t'(2)) begin
        track_d.pos = base.pos + position_t'(2);
      end
    end
  end

  // beat shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_bits_q <= '0;
      beat_erasures_q <= '0;
      frame_start_q <= 1'b0;
    end else if (load_i) begin
      beat_bits_q <= bits_i;
      beat_erasures_q <= erasures_i;
      frame_start_q <= frame_start_i;
    end else if (active) begin
      beat_bits_q <= beat_bits_q >> 2;
      beat_erasures_q <= beat_erasures_q >> 2;
      frame_start_q <= 1'b0;
    end
  end

  // counts add a cycle later to keep the position logic and the wide add apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_left_q <= '0;
      track_q <= '0;
      compared_add_q <= '0;
      errors_add_q <= '0;
      events_add_q <= '0;
      compared_q <= '0;
      errors_q <= '0;
      events_q <= '0;
    end else if (clear_i) begin
      pairs_left_q <= '0;
      track_q <= '0;
      compared_add_q <= '0;
      errors_add_q <= '0;
      events_add_q <= '0;
      compared_q <= '0;
      errors_q <= '0;
      events_q <= '0;
    end else begin
      if (load_i) begin
        pairs_left_q <= PAIR_COUNT_W'(PAIRS);
      end else if (active) begin
        pairs_left_q <= pairs_left_q - 1'b1;
      end

      compared_add_q <= '0;
      errors_add_q   <= '0;
      events_add_q   <= '0;
      if (active) begin
        track_q <= track_d;
        compared_add_q <= {first.compared & second.compared, first.compared ^ second.compared};
        errors_add_q <= {first.error & second.error, first.error ^ second.error};
        events_add_q <= {
          first.event_start & second.event_start, first.event_start ^ second.event_start
        };
      end

      compared_q <= add_saturate(compared_q, compared_add_q);
      errors_q   <= add_saturate(errors_q, errors_add_q);
      events_q   <= add_saturate(events_q, events_add_q);
    end
  end

  assign busy_o   = active || (compared_add_q != '0);
  assign bits_o   = compared_q;
  assign errors_o = errors_q;
  assign events_o = events_q;

  `NRC_ASSERT(a_no_overlap, load_i |-> (pairs_left_q <= PAIR_COUNT_W'(1)), clk_i, rst_ni)
  `NRC_ASSERT(a_errors_compared, errors_q <= compared_q, clk_i, rst_ni)
  `NRC_ASSERT(a_events_errors, events_q <= errors_q, clk_i, rst_ni)
  `NRC_ASSERT(a_position_bounded, track_q.pos <= POS_LIMIT, clk_i, rst_ni)
  `NRC_ASSERT(a_marks_ordered, first_past_mark |-> second_past_mark, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)

endmodule
