// Beats arrive at most once every BEAT_GAP cycles, as the framer gives them, with
// free content. The proof is unbounded, so it covers every fill level of the RAM
// up to overflow.
module nrc_outbuf_progress_formal
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input beat_t beat_i,
    input logic  tready_i
);

  localparam int unsigned WAIT_BOUND = 3;
  localparam int unsigned GAP_W = $clog2(BEAT_GAP + 1);

  logic                         tvalid;
  logic           [TDATA_W-1:0] tdata;
  logic           [TUSER_W-1:0] tuser;
  logic                         tlast;
  outbuf_status_t               status;

  nrc_outbuf dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .status_o       (status)
  );

  // input rules
  logic started_q = 1'b0;
  logic [GAP_W-1:0] since_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_beat_q <= GAP_W'(BEAT_GAP);
    else if (beat_i.valid) since_beat_q <= GAP_W'(1);
    else if (since_beat_q != GAP_W'(BEAT_GAP)) since_beat_q <= since_beat_q + 1'b1;
  end

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    if (since_beat_q != GAP_W'(BEAT_GAP)) assume (!beat_i.valid);
  end

  // cycles with a stored beat, tready high and no transfer
  logic [3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (tready_i && status.level != '0 && !tvalid) wait_q <= wait_q + 1'b1;
    else wait_q <= '0;
  end

  // the level counts every beat held in the RAM, in flight and in the output register
  logic [OUTBUF_ADDR_W+1:0] held;

  assign held = (OUTBUF_ADDR_W + 2)'(dut.ram_count_q) + (OUTBUF_ADDR_W + 2)'(dut.in_flight_q) +
      (OUTBUF_ADDR_W + 2)'(dut.head_q.valid) + (OUTBUF_ADDR_W + 2)'(dut.tail_q.valid);

  always_comb begin
    if (started_q && rst_ni) begin
      a_deliver_bound : assert (wait_q < 4'(WAIT_BOUND));
      a_level_counts_beats : assert (held == (OUTBUF_ADDR_W + 2)'(status.level));
      a_ram_in_range : assert (dut.ram_count_q <= (OUTBUF_ADDR_W + 1)'(OUTBUF_DEPTH));
      a_tail_behind_head : assert (!dut.tail_q.valid || dut.head_q.valid);
    end
  end

endmodule
