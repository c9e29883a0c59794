`include "nrc_assert.svh"

module nrc_apb_bridge
  import nrc_pkg::*;
(
    input logic pclk_i,
    input logic prst_ni,

    // apb4 slave
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_STRB_W-1:0] pstrb_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // towards the core domain
    output logic                  req_o,
    output logic                  idle_req_o,
    output logic                  write_o,
    output logic [APB_ADDR_W-1:0] addr_o,
    output logic [APB_DATA_W-1:0] wdata_o,
    output logic [APB_STRB_W-1:0] strb_o,

    // from the core domain
    input logic                  ack_i,
    input logic                  epoch_i,
    input logic                  in_reset_i,
    input logic                  idle_ack_i,
    input logic [APB_DATA_W-1:0] rdata_i,
    input logic                  error_i,
    input logic                  reject_i,
    input logic                  irq_i
);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_WAIT,
    BUS_SETTLE,
    BUS_RESPOND
  } bus_state_e;

  typedef enum logic [1:0] {
    FLUSH_REQUEST,
    FLUSH_RELEASE,
    FLUSH_DONE
  } flush_state_e;

  // core status into the bus domain
  logic ack_sync;
  logic epoch_sync;
  logic in_reset_sync;
  logic idle_ack_sync;
  logic irq_sync;

  // ack reads as set until a real value has passed the synchronizer
  nrc_sync #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (ack_i),
      .q_o   (ack_sync)
  );

  // a reset value of one here would fail the first access after a bus reset
  nrc_sync #(
      .RESET_VALUE(1'b0)
  ) u_epoch_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (epoch_i),
      .q_o   (epoch_sync)
  );

  nrc_sync #(
      .RESET_VALUE(1'b0)
  ) u_in_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (in_reset_i),
      .q_o   (in_reset_sync)
  );

  nrc_sync #(
      .RESET_VALUE(1'b0)
  ) u_idle_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (idle_ack_i),
      .q_o   (idle_ack_sync)
  );

  nrc_sync #(
      .RESET_VALUE(1'b0)
  ) u_irq_sync (
      .clk_i (pclk_i),
      .rst_ni(prst_ni),
      .d_i   (irq_i),
      .q_o   (irq_sync)
  );

  // idle confirmation after a bus reset
  flush_state_e flush_q;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      flush_q <= FLUSH_REQUEST;
    end else begin
      unique case (flush_q)
        FLUSH_REQUEST: if (idle_ack_sync) flush_q <= FLUSH_RELEASE;
        FLUSH_RELEASE: if (!idle_ack_sync) flush_q <= FLUSH_DONE;
        default: ;
      endcase
    end
  end

  // the reject flag can still move when an ack from before a core reset is taken, so it gets a
  // flop of its own and a full cycle to settle before it steers the response
  bus_state_e state_q;
  logic reject_q;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      reject_q <= 1'b0;
    end else if (state_q == BUS_WAIT) begin
      reject_q <= reject_i;
    end
  end

  // a core reset seen here was sampled after the request rose once the request has been up
  // for three cycles, so the core can no longer execute that request and the access may end
  logic [1:0] wait_count_q;
  logic reset_seen;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      wait_count_q <= '0;
    end else if (state_q != BUS_WAIT) begin
      wait_count_q <= '0;
    end else if (wait_count_q != 2'd3) begin
      wait_count_q <= wait_count_q + 2'd1;
    end
  end

  assign reset_seen = (wait_count_q == 2'd3) && in_reset_sync;

  // access control
  logic req_q;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic access_phase;
  logic start;

  assign access_phase = psel_i && penable_i && !pready_q;
  assign start = (state_q == BUS_IDLE) && access_phase && !epoch_sync && !ack_sync &&
      (flush_q == FLUSH_DONE);

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      state_q <= BUS_IDLE;
      req_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
      unique case (state_q)
        BUS_IDLE: begin
          if (access_phase && epoch_sync) begin
            state_q   <= BUS_RESPOND;
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
          end else if (start) begin
            state_q <= BUS_WAIT;
            req_q   <= 1'b1;
          end
        end

        // a core reset during the wait ends it, or the core answers with a reject
        BUS_WAIT: begin
          if (ack_sync) begin
            state_q <= BUS_SETTLE;
            req_q   <= 1'b0;
          end else if (reset_seen) begin
            state_q   <= BUS_RESPOND;
            req_q     <= 1'b0;
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
          end
        end

        BUS_SETTLE: begin
          state_q   <= BUS_RESPOND;
          pready_q  <= 1'b1;
          pslverr_q <= error_i || reject_q;
          prdata_q  <= (error_i || reject_q) ? '0 : rdata_i;
        end

        default: state_q <= BUS_IDLE;
      endcase
    end
  end

  // payload survives a bus reset so the core never samples a half-cleared request
  logic write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_STRB_W-1:0] strb_q;

  always_ff @(posedge pclk_i) begin
    if (start) begin
      write_q <= pwrite_i;
      addr_q  <= paddr_i;
      wdata_q <= pwdata_i;
      strb_q  <= pwrite_i ? pstrb_i : '0;
    end
  end

  assign req_o = req_q;
  assign idle_req_o = (flush_q == FLUSH_REQUEST);
  assign write_o = write_q;
  assign addr_o = addr_q;
  assign wdata_o = wdata_q;
  assign strb_o = strb_q;
  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign irq_o = irq_sync;

  `NRC_ASSERT(a_req_held, req_q && !ack_sync && !reset_seen |=> req_q, pclk_i, prst_ni)
  `NRC_ASSERT(a_payload_stable, req_q && $past(req_q) |-> $stable
                                ({write_q, addr_q, wdata_q, strb_q}), pclk_i, prst_ni)
  `NRC_ASSERT(a_req_after_flush, req_q |-> flush_q == FLUSH_DONE, pclk_i, prst_ni)
  `NRC_ASSERT(a_ready_pulse, pready_q |=> !pready_q, pclk_i, prst_ni)
  `NRC_ASSERT(a_ready_in_access, pready_q |-> psel_i && penable_i, pclk_i, prst_ni)
  `NRC_ASSERT(a_penable_with_psel, penable_i |-> psel_i, pclk_i, prst_ni)
  `NRC_ASSERT_KNOWN(a_apb_known, {psel_i, psel_i ? {penable_i, pwrite_i, paddr_i} : '0}, pclk_i,
                    prst_ni)
  `NRC_ASSERT_KNOWN(a_response_known, {pready_q, pslverr_q, prdata_q}, pclk_i, prst_ni)

endmodule
