`include "nrc_assert.svh"

module nrc_apb_receiver
  import nrc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // from the bus domain, payload held while req_i is up
    input logic                  req_i,
    input logic                  idle_req_i,
    input logic                  write_i,
    input logic [APB_ADDR_W-1:0] addr_i,
    input logic [APB_DATA_W-1:0] wdata_i,
    input logic [APB_STRB_W-1:0] strb_i,

    // towards the bus domain
    output logic                  ack_o,
    output logic                  epoch_o,
    output logic                  in_reset_o,
    output logic                  idle_ack_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    output logic                  error_o,
    output logic                  reject_o,

    // register bank
    output logic                  access_o,
    output logic                  write_o,
    output logic [APB_ADDR_W-1:0] addr_o,
    output logic [APB_DATA_W-1:0] wdata_o,
    output logic [APB_STRB_W-1:0] strb_o,
    input  logic                  done_i,
    input  logic [APB_DATA_W-1:0] rdata_i,
    input  logic                  error_i
);

  logic req_sync;
  logic idle_req_sync;

  // a request still up from before a reset must be seen low before it counts
  nrc_sync #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_i),
      .q_o   (req_sync)
  );

  nrc_sync #(
      .RESET_VALUE(1'b0)
  ) u_idle_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (idle_req_i),
      .q_o   (idle_req_sync)
  );

  // the request synchronizer holds its reset value until it has refilled
  logic [1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[0], 1'b1};
    end
  end

  assign settled = settle_q[1];

  // handshake state
  // every request gets an acknowledge. A request seen while the reset epoch is open was raised
  // before the core saw the request low after its reset, so it is rejected, not executed.
  logic epoch_q;
  logic busy_q;
  logic ack_q;
  logic reject_q;
  logic idle_ack_q;
  logic access_q;
  logic start;
  logic execute;
  logic reject;

  assign start   = settled && req_sync && !busy_q && !ack_q;
  assign execute = start && !epoch_q;
  assign reject  = start && epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b1;
      busy_q <= 1'b0;
      ack_q <= 1'b0;
      idle_ack_q <= 1'b0;
      access_q <= 1'b0;
    end else begin
      if (settled && !req_sync) begin
        epoch_q <= 1'b0;
      end

      access_q <= execute;
      if (execute) begin
        busy_q <= 1'b1;
      end else if (done_i) begin
        busy_q <= 1'b0;
      end

      if (done_i || reject) begin
        ack_q <= 1'b1;
      end else if (!req_sync) begin
        ack_q <= 1'b0;
      end

      if (!idle_req_sync) begin
        idle_ack_q <= 1'b0;
      end else if (settled && !req_sync && !busy_q && !ack_q) begin
        idle_ack_q <= 1'b1;
      end
    end
  end

  // payload capture, stable since the request was raised
  logic write_q;
  logic [APB_ADDR_W-1:0] addr_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_STRB_W-1:0] strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
    end else if (execute) begin
      write_q <= write_i;
      addr_q  <= addr_i;
      wdata_q <= wdata_i;
      strb_q  <= strb_i;
    end
  end

  // response, held while ack is up
  // a core reset clears ack, but an ack already inside the bus synchronizer is still taken, so
  // the response is kept out of reset and changes only when the core answers a request. The
  // reject flag can change while such a stale ack is sampled, and either value gives a correct
  // outcome of that access.
  logic [APB_DATA_W-1:0] rdata_q;
  logic error_q;

  always_ff @(posedge clk_i) begin
    if (done_i) begin
      rdata_q  <= rdata_i;
      error_q  <= error_i;
      reject_q <= 1'b0;
    end else if (reject) begin
      reject_q <= 1'b1;
    end
  end

  assign ack_o = ack_q;
  assign epoch_o = epoch_q;
  assign in_reset_o = !settled;
  assign idle_ack_o = idle_ack_q;
  assign rdata_o = rdata_q;
  assign error_o = error_q;
  assign reject_o = reject_q;
  assign access_o = access_q;
  assign write_o = write_q;
  assign addr_o = addr_q;
  assign wdata_o = wdata_q;
  assign strb_o = strb_q;

  // one execution per request phase, none in a fresh epoch
  logic executed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      executed_q <= 1'b0;
    end else if (execute) begin
      executed_q <= 1'b1;
    end else if (!req_sync) begin
      executed_q <= 1'b0;
    end
  end

  `NRC_ASSERT(a_single_execution, execute |-> !executed_q, clk_i, rst_ni)
  `NRC_ASSERT(a_no_execution_in_epoch, execute |-> !epoch_q, clk_i, rst_ni)
  `NRC_ASSERT(a_done_only_when_busy, done_i |-> busy_q, clk_i, rst_ni)
  `NRC_ASSERT(a_ack_held, ack_q && req_sync |=> ack_q, clk_i, rst_ni)
  `NRC_ASSERT(a_response_stable, ack_q && $past(ack_q) |-> $stable({rdata_q, error_q, reject_q}),
              clk_i, rst_ni)
  `NRC_ASSERT(a_reject_in_epoch, reject |-> epoch_q, clk_i, rst_ni)
  `NRC_ASSERT(a_payload_stable, !epoch_q && req_sync && $past(req_sync) |-> $stable
                                ({write_i, addr_i, wdata_i, strb_i}), clk_i, rst_ni)
  `NRC_ASSERT(a_idle_ack_when_idle, $rose(idle_ack_q) |-> !$past(busy_q) && !$past(ack_q), clk_i,
              rst_ni)
  `NRC_ASSERT_KNOWN(a_payload_known, execute ? {write_i, addr_i} : '0, clk_i, rst_ni)

endmodule
