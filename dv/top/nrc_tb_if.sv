interface nrc_apb_if (
    input logic pclk,
    input logic presetn
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  clocking cb @(posedge pclk);
    default input #1step output #0;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking
endinterface

interface nrc_axis_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [  4:0] tuser;
  logic         tlast;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output tready;
    input tvalid, tdata, tuser, tlast;
  endclocking
endinterface
