`timescale 1ps / 1ps

module tb_nrc_rdc1_gate;

  localparam int ClkPeriod = 1667;
  localparam int PclkPeriod = 10000;
  localparam int AccessLimit = 64;
  localparam int MaxRegisters = 256;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  logic [15:0] adc = '0;
  logic [7:0] gain_code;
  logic [7:0] offset_code;
  logic [3:0] cutoff_code;
  logic defect;
  logic tvalid;
  logic tready = 1'b1;
  logic [127:0] tdata;
  logic [4:0] tuser;
  logic tlast;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  int failures = 0;
  bit check_known = 1'b0;

  always #(ClkPeriod / 2) clk = ~clk;
  always #(PclkPeriod / 2) pclk = ~pclk;

  nrc_rdc1 u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pclk_i         (pclk),
      .presetn_i      (presetn),
      .adc_i          (adc),
      .gain_code_o    (gain_code),
      .offset_code_o  (offset_code),
      .cutoff_code_o  (cutoff_code),
      .defect_o       (defect),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  task automatic fail(input string text);
    failures++;
    $display("[%0t] ERROR: %s", $time, text);
  endtask

  // control outputs after reset
  always @(posedge clk) begin
    if (check_known && ^{gain_code, offset_code, cutoff_code, defect, tvalid} === 1'bx)
      fail($sformatf(
           "core output unknown: gain %b offset %b cutoff %b defect %b tvalid %b",
           gain_code,
           offset_code,
           cutoff_code,
           defect,
           tvalid
           ));
  end

  always @(posedge pclk) begin
    if (check_known && ^{pready, pslverr, irq} === 1'bx)
      fail($sformatf("bus output unknown: pready %b pslverr %b irq %b", pready, pslverr, irq));
  end

  // inputs change on the falling edge and outputs are sampled on the rising one
  task automatic apb_access(input logic write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic error);
    int cycles;
    @(negedge pclk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = write ? data : '0;
    pstrb  = write ? 4'hF : 4'h0;
    @(negedge pclk);
    penable = 1'b1;
    cycles  = 0;
    do begin
      @(posedge pclk);
      cycles++;
    end while (pready !== 1'b1 && cycles < AccessLimit);
    if (pready !== 1'b1) fail($sformatf("access to %h did not end", addr));
    rdata = prdata;
    error = pslverr;
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(input logic [8*32-1:0] name, input logic [15:0] addr,
                             input logic [31:0] expected, input logic unmapped = 1'b0);
    logic [31:0] value;
    logic error;
    apb_access(1'b0, addr, '0, value, error);
    if (unmapped) begin
      if (error !== 1'b1)
        fail($sformatf("read of unmapped %0s at %h ended without PSLVERR", name, addr));
    end else if (error !== 1'b0)
      fail($sformatf("read of %0s at %h ended with PSLVERR", name, addr));
    else if (value !== expected)
      fail($sformatf("%0s at %h reads %h, expected %h", name, addr, value, expected));
  endtask

  // names as packed text, because Icarus cannot scan into an array of strings
  logic [8*32-1:0] names[MaxRegisters];
  logic [15:0] addresses[MaxRegisters];
  logic [31:0] resets[MaxRegisters];
  logic unmapped[MaxRegisters];
  int count = 0;
  logic [31:0] id_value;

  initial begin
    string path;
    int file;

    if (!$value$plusargs("registers=%s", path)) $fatal(1, "no +registers=FILE");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "ID_VALUE %h\n", id_value) != 1) $fatal(1, "%s: no ID_VALUE line", path);
    while (count < MaxRegisters && $fscanf(
        file, "%s %h %h %b\n", names[count], addresses[count], resets[count], unmapped[count]
    ) == 4)
    count++;
    if (!$feof(file)) $fatal(1, "%s: unparsed line after %0d registers", path, count);
    $fclose(file);
    if (count == 0) $fatal(1, "%s: no registers", path);

    // both resets from an unknown state
    repeat (16) @(posedge clk);
    @(negedge pclk);
    presetn = 1'b1;
    #(ClkPeriod / 3) rst_n = 1'b1;
    repeat (8) @(posedge pclk);
    check_known = 1'b1;
    $display("[%0t] out of reset", $time);

    // reset values
    read_expect("ID", 16'h0000, id_value);
    for (int i = 0; i < count; i++) begin
      read_expect(names[i], addresses[i], resets[i], unmapped[i]);
      $display("[%0t] %0s read", $time, names[i]);
    end
    repeat (16) @(posedge clk);

    $display("gate reg_reset: %0d registers read", count + 1);
    if (failures != 0) $fatal(1, "TEST FAILED with %0d errors", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
