  // resets
  logic core_rst_n, bus_rst_n;

  nrc_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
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
      psel_q    <= psel_next;
      penable_q <= penable_next;
    end
  end

  always_ff @(posedge pclk_i) begin
    pwrite_q <= pwrite_next;
    paddr_q  <= paddr_next;
    pwdata_q <= pwdata_next;
    pstrb_q  <= pstrb_next;
  end

  // setup, then access until pready, payload held
  always_comb begin
    if (penable_next) assume (psel_next);
    if (psel_q && !(penable_q && pready)) begin
      assume (psel_next);
      assume (penable_next);
      assume (pwrite_next == pwrite_q && paddr_next == paddr_q);
      assume (pwdata_next == pwdata_q && pstrb_next == pstrb_q);
    end else begin
      assume (!penable_next);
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
      .rst_ni    (core_rst_n),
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

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bank_access_q <= 1'b0;
      reg_done      <= 1'b0;
    end else begin
      bank_access_q <= reg_access;
      reg_done      <= bank_access_q;
    end
  end

  // both resets at the start, until both clocks have ticked
  logic started_q;
  logic pclk_seen_q = 1'b0;
  logic clk_seen_q = 1'b0;

  always_ff @(posedge pclk_i) pclk_seen_q <= 1'b1;
  always_ff @(posedge clk_i) clk_seen_q <= 1'b1;

  assign started_q = pclk_seen_q && clk_seen_q;

  always_comb begin
    if (!started_q) assume (!presetn_i && !rst_ni);
  end
