module nrc_apb_harness_formal
  import nrc_pkg::*;
(
    input  logic                  pclk_i,
    input  logic                  presetn_i,
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  psel_next_i,
    input  logic                  penable_next_i,
    input  logic                  pwrite_next_i,
    input  logic [APB_ADDR_W-1:0] paddr_next_i,
    input  logic [APB_DATA_W-1:0] pwdata_next_i,
    input  logic [APB_STRB_W-1:0] pstrb_next_i,
    input  logic [APB_DATA_W-1:0] reg_rdata_i,
    input  logic                  reg_error_i,
    output logic                  started_o,
    output logic                  core_rst_no,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [APB_ADDR_W-1:0] paddr_o,
    output logic [APB_DATA_W-1:0] pwdata_o,
    output logic [APB_STRB_W-1:0] pstrb_o,
    output logic                  pready_o,
    output logic                  reg_access_o,
    output logic                  reg_write_o,
    output logic [APB_ADDR_W-1:0] reg_addr_o,
    output logic [APB_DATA_W-1:0] reg_wdata_o,
    output logic [APB_STRB_W-1:0] reg_strb_o
);

  // resets
  logic bus_rst_n;

  nrc_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_no)
  );

  nrc_rst_sync u_bus_rst_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(bus_rst_n)
  );

  // apb master, reset with the bus
  logic psel_q, penable_q, pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;
  logic [APB_DATA_W-1:0] prdata;
  logic pready, pslverr, irq;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end else begin
      psel_q    <= psel_next_i;
      penable_q <= penable_next_i;
    end
  end

  always_ff @(posedge pclk_i) begin
    pwrite_q <= pwrite_next_i;
    paddr_q  <= paddr_next_i;
    pwdata_q <= pwdata_next_i;
    pstrb_q  <= pstrb_next_i;
  end

  // setup, then access until pready, payload held
  always_comb begin
    if (penable_next_i) assume (psel_next_i);
    if (psel_q && !(penable_q && pready)) begin
      assume (psel_next_i);
      assume (penable_next_i);
      assume (pwrite_next_i == pwrite_q && paddr_next_i == paddr_q);
      assume (pwdata_next_i == pwdata_q && pstrb_next_i == pstrb_q);
    end else begin
      assume (!penable_next_i);
    end
  end

  // crossing
  logic req, idle_req, req_write;
  logic [APB_ADDR_W-1:0] req_addr;
  logic [APB_DATA_W-1:0] req_wdata;
  logic [APB_STRB_W-1:0] req_strb;
  logic ack, epoch, in_reset, idle_ack, ack_error, ack_reject;
  logic [APB_DATA_W-1:0] ack_rdata;

  nrc_apb_bridge u_bridge (
      .pclk_i    (pclk_i),
      .prst_ni   (bus_rst_n),
      .psel_i    (psel_q),
      .penable_i (penable_q),
      .pwrite_i  (pwrite_q),
      .paddr_i   (paddr_q),
      .pwdata_i  (pwdata_q),
      .pstrb_i   (pstrb_q),
      .prdata_o  (prdata),
      .pready_o  (pready),
      .pslverr_o (pslverr),
      .irq_o     (irq),
      .req_o     (req),
      .idle_req_o(idle_req),
      .write_o   (req_write),
      .addr_o    (req_addr),
      .wdata_o   (req_wdata),
      .strb_o    (req_strb),
      .ack_i     (ack),
      .epoch_i   (epoch),
      .in_reset_i(in_reset),
      .idle_ack_i(idle_ack),
      .rdata_i   (ack_rdata),
      .error_i   (ack_error),
      .reject_i  (ack_reject),
      .irq_i     (1'b0)
  );

  logic reg_access, reg_write, reg_done;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] reg_wdata;
  logic [APB_STRB_W-1:0] reg_strb;

  nrc_apb_receiver u_receiver (
      .clk_i     (clk_i),
      .rst_ni    (core_rst_no),
      .req_i     (req),
      .idle_req_i(idle_req),
      .write_i   (req_write),
      .addr_i    (req_addr),
      .wdata_i   (req_wdata),
      .strb_i    (req_strb),
      .ack_o     (ack),
      .epoch_o   (epoch),
      .in_reset_o(in_reset),
      .idle_ack_o(idle_ack),
      .rdata_o   (ack_rdata),
      .error_o   (ack_error),
      .reject_o  (ack_reject),
      .access_o  (reg_access),
      .write_o   (reg_write),
      .addr_o    (reg_addr),
      .wdata_o   (reg_wdata),
      .strb_o    (reg_strb),
      .done_i    (reg_done),
      .rdata_i   (reg_rdata_i),
      .error_i   (reg_error_i)
  );

  // register bank timing
  logic bank_access_q;

  always_ff @(posedge clk_i or negedge core_rst_no) begin
    if (!core_rst_no) begin
      bank_access_q <= 1'b0;
      reg_done      <= 1'b0;
    end else begin
      bank_access_q <= reg_access;
      reg_done      <= bank_access_q;
    end
  end

  // both resets at the start, until both clocks have ticked
  logic pclk_seen_q = 1'b0;
  logic clk_seen_q = 1'b0;

  always_ff @(posedge pclk_i) pclk_seen_q <= 1'b1;
  always_ff @(posedge clk_i) clk_seen_q <= 1'b1;

  assign started_o = pclk_seen_q && clk_seen_q;

  always_comb begin
    if (!started_o) assume (!presetn_i && !rst_ni);
  end

  // to the proof
  assign psel_o       = psel_q;
  assign penable_o    = penable_q;
  assign pwrite_o     = pwrite_q;
  assign paddr_o      = paddr_q;
  assign pwdata_o     = pwdata_q;
  assign pstrb_o      = pstrb_q;
  assign pready_o     = pready;
  assign reg_access_o = reg_access;
  assign reg_write_o  = reg_write;
  assign reg_addr_o   = reg_addr;
  assign reg_wdata_o  = reg_wdata;
  assign reg_strb_o   = reg_strb;

endmodule
