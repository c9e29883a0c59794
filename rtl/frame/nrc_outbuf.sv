`include "nrc_assert.svh"

module nrc_outbuf
  import nrc_pkg::*;
  import nrc_frame_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  beat_t                        beat_i,
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic           [TDATA_W-1:0] m_axis_tdata_o,
    output logic           [TUSER_W-1:0] m_axis_tuser_o,
    output logic                         m_axis_tlast_o,
    output outbuf_status_t               status_o
);

  localparam int unsigned LEVEL_W = OUTBUF_ADDR_W + 1;
  localparam logic [LEVEL_W-1:0] RAM_FULL = LEVEL_W'(OUTBUF_DEPTH);

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic last;
  } sideband_t;

  typedef struct packed {
    logic valid;
    sideband_t sideband;
    logic [TDATA_W-1:0] data;
  } out_entry_t;

  logic [OUTBUF_ADDR_W-1:0] wr_addr_q;
  logic [OUTBUF_ADDR_W-1:0] rd_addr_q;
  logic [OUTBUF_ADDR_W-1:0] last_addr_q;
  logic [LEVEL_W-1:0] ram_count_q;
  logic [LEVEL_W-1:0] ram_count_d;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_d;
  logic discard_q;
  logic discard_d;
  logic in_flight_q;
  sideband_t in_flight_sideband_q;
  sideband_t sideband_q[OUTBUF_DEPTH];
  out_entry_t head_q;
  out_entry_t head_d;
  out_entry_t tail_q;
  out_entry_t tail_d;
  out_entry_t returned;
  logic ram_full;
  logic ram_empty;
  logic frame_start;
  logic write;
  logic full_drop;
  logic lost;
  logic mark;
  logic read;
  logic pop;
  logic [1:0] owned;
  logic [TDATA_W-1:0] ram_rdata;
  logic [OUTBUF_ADDR_W-1:0] ram_addr;
  sideband_t write_sideband;
  logic overflow_q;
  logic lost_beat_q;

  // write side
  assign ram_full = (ram_count_q == RAM_FULL);
  assign ram_empty = (ram_count_q == '0);
  assign frame_start = beat_i.user[TUSER_FRAME_START];
  assign write = beat_i.valid && !ram_full && (!discard_q || frame_start);
  assign full_drop = beat_i.valid && ram_full;
  assign lost = beat_i.valid && !write;
  assign mark = full_drop && !discard_q && !frame_start;

  always_comb begin
    write_sideband.user = beat_i.user;
    write_sideband.last = beat_i.last;
    if (discard_q) begin
      write_sideband.user[TUSER_OVERFLOW] = 1'b1;
    end
  end

  always_comb begin
    discard_d = discard_q;
    if (full_drop) begin
      discard_d = 1'b1;
    end else if (write) begin
      discard_d = 1'b0;
    end
  end

  // read side
  assign pop   = head_q.valid && m_axis_tready_i;
  assign owned = 2'(head_q.valid) + 2'(tail_q.valid) + 2'(in_flight_q) - 2'(pop);
  assign read  = !write && !ram_empty && (owned <= 2'd1);

  always_comb begin
    ram_count_d = ram_count_q;
    if (write && !read) begin
      ram_count_d = ram_count_q + 1'b1;
    end else if (read && !write) begin
      ram_count_d = ram_count_q - 1'b1;
    end
  end

  always_comb begin
    level_d = level_q;
    if (write && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !write) begin
      level_d = level_q - 1'b1;
    end
  end

  assign ram_addr = write ? wr_addr_q : rd_addr_q;

  nrc_ram_1p #(
      .DEPTH(OUTBUF_DEPTH),
      .WIDTH(TDATA_W)
  ) u_ram (
      .clk_i   (clk_i),
      .enable_i(write || read),
      .write_i (write),
      .addr_i  (ram_addr),
      .wdata_i (beat_i.data),
      .rdata_o (ram_rdata)
  );

  // output register
  always_comb begin
    returned.valid = in_flight_q;
    returned.sideband = in_flight_sideband_q;
    returned.data = ram_rdata;

    head_d = head_q;
    tail_d = tail_q;
    if (pop) begin
      head_d = tail_q;
      tail_d.valid = 1'b0;
    end

    if (in_flight_q) begin
      if (!head_d.valid) begin
        head_d = returned;
      end else begin
        tail_d = returned;
      end
    end
  end

  // sideband flops
  always_ff @(posedge clk_i) begin
    if (write) begin
      sideband_q[wr_addr_q] <= write_sideband;
    end
    if (mark) begin
      sideband_q[last_addr_q].last <= 1'b1;
      sideband_q[last_addr_q].user[TUSER_TRUNCATED] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
      last_addr_q <= '0;
      ram_count_q <= '0;
      level_q <= '0;
      discard_q <= 1'b0;
      in_flight_q <= 1'b0;
      in_flight_sideband_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      overflow_q <= 1'b0;
      lost_beat_q <= 1'b0;
    end else begin
      if (write) begin
        wr_addr_q   <= wr_addr_q + 1'b1;
        last_addr_q <= wr_addr_q;
      end
      if (read) begin
        rd_addr_q <= rd_addr_q + 1'b1;
        in_flight_sideband_q <= sideband_q[rd_addr_q];
      end
      ram_count_q <= ram_count_d;
      level_q <= level_d;
      discard_q <= discard_d;
      in_flight_q <= read;
      head_q <= head_d;
      tail_q <= tail_d;
      overflow_q <= full_drop;
      lost_beat_q <= lost;
    end
  end

  assign m_axis_tvalid_o = head_q.valid;
  assign m_axis_tdata_o = head_q.data;
  assign m_axis_tuser_o = head_q.sideband.user;
  assign m_axis_tlast_o = head_q.sideband.last;

  assign status_o.overflow = overflow_q;
  assign status_o.lost_beat = lost_beat_q;
  assign status_o.level = level_q;

  // a stored beat reaches tvalid within two cycles of tready
  logic output_stalled;

  assign output_stalled = m_axis_tready_i && (level_q != '0) && !m_axis_tvalid_o;

  // stream rules
  `NRC_ASSERT(a_stall_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                              ({m_axis_tdata_o, m_axis_tuser_o, m_axis_tlast_o}), clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_tvalid_known, m_axis_tvalid_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_sideband_known, m_axis_tvalid_o ? {m_axis_tuser_o, m_axis_tlast_o} : '0,
                    clk_i, rst_ni)

  // fifo invariants
  `NRC_ASSERT(a_no_write_full, write |-> ram_count_q < RAM_FULL, clk_i, rst_ni)
  `NRC_ASSERT(a_no_read_empty, read |-> ram_count_q != '0, clk_i, rst_ni)
  `NRC_ASSERT(a_one_port, !(write && read), clk_i, rst_ni)
  `NRC_ASSERT(a_output_room, in_flight_q && !pop |-> !tail_q.valid, clk_i, rst_ni)
  `NRC_ASSERT(a_mark_unread, mark |-> ram_count_q == RAM_FULL && last_addr_q == wr_addr_q - 1'b1,
              clk_i, rst_ni)
  `NRC_ASSERT(a_level_bound, level_q <= LEVEL_W'(OUTBUF_DEPTH + 2), clk_i, rst_ni)
  `NRC_ASSERT(a_output_progress, output_stalled [* 2] |=> !output_stalled, clk_i, rst_ni)

  `NRC_COVER(c_mark, mark, clk_i, rst_ni)
  `NRC_COVER(c_boundary_drop, full_drop && !discard_q && frame_start, clk_i, rst_ni)
  `NRC_COVER(c_full_stream, pop && in_flight_q && read, clk_i, rst_ni)

endmodule
