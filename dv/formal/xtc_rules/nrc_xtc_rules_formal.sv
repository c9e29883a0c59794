module nrc_xtc_rules_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::nco_strobe_t;
#(
    parameter int unsigned TAPS = XTC_TAPS,
    parameter int unsigned RULE = 0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input xtc_cfg_t       cfg_i,
    input xtc_tap_write_t tap_write_i,
    input target_cfg_t    target_i,
    input hold_t          hold_i,
    input osr_mode_e      mode_i,
    input nco_strobe_t    nco_strobe_i,
    input xtc_neighbour_t neighbour_i [XTC_NEIGHBOURS],
    input eq_sample_t     eq_i,
    input tentative_t     tentative_i
);

  localparam int unsigned RuleBypass = 0;
  localparam int unsigned RuleLatency = 1;
  localparam int unsigned RuleFrozen = 2;
  localparam int unsigned RuleHold = 3;
  localparam int unsigned RuleInactive0 = 4;
  localparam int unsigned RuleInactive1 = 5;
  localparam int unsigned RuleClear = 6;

  localparam int unsigned Quiet = RULE == RuleInactive1 ? 1 : 0;
  localparam int unsigned Other = 1 - Quiet;

  localparam int unsigned MainDelay = 8 + (TAPS - 1) / 2;
  localparam int unsigned PipeDepth = 8;

  eq_sample_t  eq;
  logic        tick;
  xtc_coef_t   coef   [XTC_NEIGHBOURS][TAPS];
  xtc_status_t status;

  nrc_xtc #(
      .TAPS(TAPS)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cfg_i       (cfg_i),
      .tap_write_i (tap_write_i),
      .target_i    (target_i),
      .hold_i      (hold_i),
      .mode_i      (mode_i),
      .nco_strobe_i(nco_strobe_i),
      .neighbour_i (neighbour_i),
      .eq_i        (eq_i),
      .tentative_i (tentative_i),
      .eq_o        (eq),
      .tick_o      (tick),
      .error_o     (),
      .coef_o      (coef),
      .status_o    (status)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // input strobes and the expected output with nothing subtracted
  logic strobe;
  assign strobe = eq_i.valid && !flush_i;

  eq_sample_t main_line_q[MainDelay];
  eq_sample_t expect_q   [PipeDepth];
  logic       tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_line_q <= '{default: '0};
      expect_q    <= '{default: '0};
      tick_q      <= 1'b0;
    end else begin
      tick_q <= strobe;
      if (flush_i) begin
        main_line_q <= '{default: '0};
        for (int i = 0; i < PipeDepth; i++) expect_q[i].valid <= 1'b0;
      end else begin
        if (strobe) begin
          main_line_q[0] <= eq_i;
          for (int i = 1; i < MainDelay; i++) main_line_q[i] <= main_line_q[i-1];
        end
        expect_q[0] <= main_line_q[MainDelay-1];
        expect_q[0].valid <= strobe && main_line_q[MainDelay-1].valid;
        for (int i = 1; i < PipeDepth; i++) expect_q[i] <= expect_q[i-1];
      end
    end
  end

  // shadows of the neighbour registers, the strobe delay and the defect hold
  xtc_neighbour_t neighbour_q [XTC_NEIGHBOURS];
  logic           settle_q    [XTC_NEIGHBOURS];
  osr_mode_e      mode_delay_q[             2];
  logic           hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neighbour_q  <= '{default: xtc_neighbour_t'(0)};
      settle_q     <= '{default: '0};
      mode_delay_q <= '{default: MODE_4X};
      hold_q       <= 1'b0;
    end else begin
      neighbour_q <= neighbour_i;
      for (int j = 0; j < XTC_NEIGHBOURS; j++) settle_q[j] <= neighbour_q[j].settle;
      if (flush_i) begin
        mode_delay_q <= '{default: MODE_4X};
        hold_q       <= 1'b0;
      end else begin
        mode_delay_q <= '{mode_i, mode_delay_q[0]};
        hold_q       <= hold_i.defect;
      end
    end
  end

  logic active[XTC_NEIGHBOURS];

  always_comb begin
    for (int j = 0; j < XTC_NEIGHBOURS; j++)
    active[j] = neighbour_q[j].run && neighbour_q[j].lanes.mode == mode_delay_q[1];
  end

  // expected tap at the next edge, in the order of the tap update table
  logic      frozen;
  logic      check_tap  [XTC_NEIGHBOURS];
  logic      tap_fixed  [XTC_NEIGHBOURS] [TAPS];
  xtc_coef_t tap_next   [XTC_NEIGHBOURS] [TAPS];
  logic      tap_fixed_q[XTC_NEIGHBOURS] [TAPS];
  xtc_coef_t tap_next_q [XTC_NEIGHBOURS] [TAPS];
  logic      restore;

  assign restore = hold_i.defect && !hold_q;

  always_comb begin
    for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        tap_fixed[j][m] = 1'b1;
        tap_next[j][m]  = coef[j][m];
        if (neighbour_q[j].settle) begin
          tap_next[j][m] = '0;
        end else if (tap_write_i.write && tap_write_i.neighbour == j && tap_write_i.index == m)
        begin
          tap_next[j][m] = tap_write_i.value;
        end else if (flush_i) begin
          tap_next[j][m] = coef[j][m];
        end else if (restore || !frozen || !check_tap[j]) begin
          tap_fixed[j][m] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_fixed_q <= '{default: '0};
      tap_next_q  <= '{default: '0};
    end else begin
      tap_fixed_q <= tap_fixed;
      tap_next_q  <= tap_next;
    end
  end

  logic tap_ok;

  always_comb begin
    tap_ok = 1'b1;
    for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (tap_fixed_q[j][m] && coef[j][m] != tap_next_q[j][m]) tap_ok = 1'b0;
      end
    end
  end

  logic output_ok, valid_ok;

  assign valid_ok = eq.valid == expect_q[PipeDepth-1].valid && tick == tick_q;
  assign output_ok = valid_ok && (!eq.valid || (eq.sample == expect_q[PipeDepth-1].sample &&
      eq.defect == expect_q[PipeDepth-1].defect));

  // settle seen by the unit one cycle late, taps cleared at the edge after
  logic clear_ok;

  always_comb begin
    clear_ok = 1'b1;
    for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (settle_q[j] && coef[j][m] != '0) clear_ok = 1'b0;
      end
    end
  end

  // rule selection
  always_comb begin
    frozen = 1'b0;
    check_tap = '{default: 1'b1};
    case (RULE)
      RuleBypass, RuleFrozen: frozen = 1'b1;
      RuleHold: frozen = hold_i.defect || hold_i.settle;
      RuleInactive0, RuleInactive1: begin
        frozen = 1'b1;
        check_tap[Other] = 1'b0;
      end
      default: ;
    endcase
  end

  always_comb begin
    if (started_q && rst_ni) begin
      case (RULE)
        RuleBypass, RuleFrozen: assume (!cfg_i.subtract);
        RuleInactive0, RuleInactive1: begin
          // the quiet neighbour never active, the other one with its taps held at zero
          assume (!active[Quiet]);
          assume (neighbour_i[Other].settle);
          assume (!(tap_write_i.write && tap_write_i.neighbour == Other));
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      case (RULE)
        RuleBypass: a_bypass : assert (output_ok);
        RuleLatency: a_latency : assert (valid_ok);
        RuleFrozen, RuleHold: a_taps_frozen : assert (tap_ok);
        RuleInactive0, RuleInactive1: begin
          a_inactive_output : assert (output_ok);
          a_inactive_taps : assert (tap_ok);
        end
        RuleClear: a_clear : assert (clear_ok);
        default: ;
      endcase
    end
  end

endmodule
