`include "nrc_assert.svh"

module nrc_framer_packer
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           step_i,
    input  line_bit_t                      bit_i,
    input  logic                           mark_valid_i,
    input  logic                           mark_clear_newer_i,
    input  logic       [   SYNC_LEN_W-1:0] mark_index_i,
    input  frame_tag_t                     mark_tag_i,
    input  logic       [FRAME_BEATS_W-1:0] beats_i,
    output beat_t                          beat_o
);

  localparam int unsigned DEPTH = FRAME_DELAY_BITS;
  localparam int unsigned GAP_W = $clog2(BEAT_GAP);
  localparam logic [GAP_W-1:0] GAP_OPEN = GAP_W'(BEAT_GAP - 1);

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic last;
    logic [TDATA_W-1:0] data;
  } queued_beat_t;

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

  // delay line
  assign leaving_bit = line_bit_q[DEPTH-1];
  assign leaving_tag = line_tag_q[DEPTH-1];
  assign next_start  = line_tag_q[DEPTH-2].start;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      line_tag_d[j] = (j == 0) ? '0 : line_tag_q[j-1];
      if (mark_clear_newer_i && (SYNC_LEN_W'(j) < mark_index_i)) begin
        line_tag_d[j] = '0;
      end
      if (mark_valid_i && (SYNC_LEN_W'(j) == mark_index_i)) begin
        line_tag_d[j] = mark_tag_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < DEPTH; j++) begin
        line_tag_q[j] <= '0;
      end
    end else if (clear_i) begin
      for (int j = 0; j < DEPTH; j++) begin
        line_tag_q[j] <= '0;
      end
    end else if (step_i) begin
      line_tag_q <= line_tag_d;
    end
  end

  // bit data needs no reset, only tagged bits are packed
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      line_bit_q[0] <= bit_i;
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

    if (clear_i) begin
      // close the open frame, fully erased when no position is filled
      if (open_q) begin
        emit = 1'b1;
        emit_last = 1'b1;
      end
      open_d = 1'b0;
      fill_d = '0;
      acc_d  = erased_beat;
    end else if (step_i) begin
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
          emit_last = (sent_next == beats_i) || next_start;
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
    emit_beat.user[TUSER_TRUNCATED] = emit_last && (sent_next < beats_i);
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

  // fill stays inside the current beat
  `NRC_ASSERT(a_fill_in_beat, step_i && leaving_tag.start && open_q |-> fill_q != '0, clk_i, rst_ni)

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
      beat_o.valid && beat_o.last && !beat_o.user[TUSER_TRUNCATED] |-> (beat_o.user[TUSER_FRAME_START] ? (FRAME_BEATS_W + 1)'(1) : out_beats_q + 1'b1) == {1'b0, beats_i},
      clk_i, rst_ni)
  `NRC_ASSERT(
      a_frame_bound,
      beat_o.valid && !beat_o.last |-> (beat_o.user[TUSER_FRAME_START] ? (FRAME_BEATS_W + 1)'(1) : out_beats_q + 1'b1) < {1'b0, beats_i},
      clk_i, rst_ni)
`endif

  `NRC_COVER(c_truncate, emit && emit_beat.user[TUSER_TRUNCATED], clk_i, rst_ni)

endmodule
