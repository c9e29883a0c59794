`timescale 1ps / 1ps

module tb_nrc_flop_models;

  localparam int Steps = 100000;
  localparam int MinBothLow = 10000;

  logic clk = 1'b0;
  logic d = 1'b0;
  logic reset_n = 1'b0;
  logic set_n = 1'b0;
  wire  model_qn;
  wire  liberty_qn;

  int   compared = 0;
  int   both_low = 0;
  int   failures = 0;

  DFFASRHQNx1_ASAP7_75t_R u_model (
      .QN    (model_qn),
      .D     (d),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // the Liberty function as Yosys reads it for the flattened netlist
  liberty_dffasr u_liberty (
      .QN    (liberty_qn),
      .D     (d),
      .RESETN(reset_n),
      .SETN  (set_n),
      .CLK   (clk)
  );

  // Both pins are driven low together on purpose, because that is where a Liberty
  // clear_preset_var and a UDP table can disagree.
  initial begin
    for (int step = 0; step < Steps; step++) begin
      #10;
      case ($urandom % 4)
        0: d = $urandom;
        1: reset_n = $urandom;
        2: set_n = $urandom;
        default: clk = ~clk;
      endcase
      #10;

      // both start unknown and become known at different steps
      if (model_qn !== 1'bx && liberty_qn !== 1'bx) begin
        compared++;
        if (!reset_n && !set_n) both_low++;
        if (model_qn !== liberty_qn) begin
          failures++;
          if (failures <= 10)
            $display(
                "[%0t] ERROR: D %b RESETN %b SETN %b CLK %b, Verilog model QN %b, Liberty QN %b",
                $time,
                d,
                reset_n,
                set_n,
                clk,
                model_qn,
                liberty_qn
            );
        end
      end
    end

    $display("DFFASRHQNx1: %0d steps compared, %0d with RESETN and SETN low, %0d mismatches",
             compared, both_low, failures);
    if (failures != 0 || both_low < MinBothLow) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
