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
    input logic           adapt_i,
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
      .adapt_i     (adapt_i),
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
      RuleHold: frozen = hold_i.defect || hold_i.settle || !adapt_i;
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

  // strengthening invariants for the induction of the inactive rule, proved with it
  if (RULE == RuleInactive0 || RULE == RuleInactive1) begin : gen_inactive_helpers
    localparam int unsigned StoreDepth = XTC_STORE_DEPTH;
    localparam int unsigned PointerWidth = $clog2(StoreDepth);

    logic shadows_ok;
    logic quiet_ok;
    logic other_ok;
    logic store_ok;
    logic tree_ok;
    logic stages_ok;

    // the shadows of the wrapper against the unit
    always_comb begin
      shadows_ok = dut.tick_q == tick_q && dut.hold_q == hold_q;
      for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
        if (dut.neighbour_q[j] != neighbour_q[j]) shadows_ok = 1'b0;
      end

      // a flush clears the delayed mode here but not in the unit, and clears the strobes in both
      if (dut.mode_delay_q[0] != mode_delay_q[0] &&
          (dut.strobe_delay_q[0].valid || dut.strobe_delay_q[1].valid))
        shadows_ok = 1'b0;
      if (dut.mode_delay_q[1] != mode_delay_q[1] && dut.strobe_delay_q[1].valid) shadows_ok = 1'b0;
      for (int i = 0; i < MainDelay; i++) begin
        if (dut.main_q[i].valid != main_line_q[i].valid ||
            dut.main_q[i].defect != main_line_q[i].defect ||
            dut.main_q[i].sample != main_line_q[i].sample)
          shadows_ok = 1'b0;
      end
    end

    // reference path of the quiet neighbour empty
    always_comb begin
      quiet_ok = dut.gen_reference[Quiet].u_interp.pending_q[0].valid == 1'b0 &&
          dut.gen_reference[Quiet].u_interp.pending_q[1].valid == 1'b0 &&
          dut.gen_reference[Quiet].u_interp.pending_q[2].valid == 1'b0 &&
          !dut.gen_reference[Quiet].u_interp.s1_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s2_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s3_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s4_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s5_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s6_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s7_valid_q &&
          !dut.gen_reference[Quiet].u_interp.s8_valid_q &&
          !dut.gen_reference[Quiet].u_interp.out_valid_q && dut.align_valid_q[Quiet] == '0;
      for (int i = 0; i < XTC_REF_DEPTH; i++) begin
        if (dut.ref_line_q[Quiet][i] != '0) quiet_ok = 1'b0;
      end
      for (int m = 0; m < TAPS; m++) begin
        if (dut.ref_window_q[Quiet][m] != '0 || dut.decision_window_q[Quiet][m] != '0)
          quiet_ok = 1'b0;
      end
      for (int s = 1; s <= 7; s++) begin
        if (dut.carry_q[s][Quiet] != '0) quiet_ok = 1'b0;
      end
      for (int s = 2; s <= 4; s++) begin
        if (dut.window_good_q[s][Quiet]) quiet_ok = 1'b0;
      end
    end

    // taps and snapshots of the other neighbour stay zero
    always_comb begin
      other_ok = dut.neighbour_q[Other].settle || dut.error_valid_q == '0;
      for (int m = 0; m < TAPS; m++) begin
        if (dut.acc_q[Other][m] != '0 || dut.snap_new_q[Other][m] != '0 ||
            dut.snap_old_q[Other][m] != '0)
          other_ok = 1'b0;
      end
    end

    // live store entries carry no quiet reference
    always_comb begin
      logic [PointerWidth-1:0] place;
      store_ok = dut.count_q <= (PointerWidth + 1)'(StoreDepth) &&
          dut.write_ptr_q == dut.read_ptr_q + PointerWidth'(dut.count_q);
      for (int k = 0; k < StoreDepth; k++) begin
        place = PointerWidth'(k) - dut.read_ptr_q;
        if ((PointerWidth + 1)'(place) < dut.count_q && dut.store_q[k].refs[Quiet] != '0)
          store_ok = 1'b0;
      end
    end

    // every product and every leaf but the main term is zero
    always_comb begin
      tree_ok = 1'b1;
      for (int j = 0; j < XTC_NEIGHBOURS; j++) begin
        for (int m = 0; m < TAPS; m++) begin
          if (dut.partial_high_q[j][m] != '0 || dut.partial_low_q[j][m] != '0) tree_ok = 1'b0;
        end
      end
      for (int i = 1; i < 16; i++) if (dut.term_q[i] != '0) tree_ok = 1'b0;
      for (int i = 1; i < 8; i++) if (dut.pair_sum_q[i] != '0) tree_ok = 1'b0;
      for (int i = 1; i < 4; i++) if (dut.quad_sum_q[i] != '0) tree_ok = 1'b0;
      if (dut.octet_sum_q[1] != '0) tree_ok = 1'b0;
    end

    // each valid filter stage holds the expected sample of its strobe
    logic signed [31:0] scaled[PipeDepth];

    always_comb begin
      for (int i = 0; i < PipeDepth; i++) scaled[i] = $signed(expect_q[i].sample) <<< XTC_COEF_FRAC;
      stages_ok = 1'b1;
      for (int s = 1; s <= 7; s++) begin
        if (dut.filter_valid_q[s] != expect_q[s-1].valid) stages_ok = 1'b0;
        if (dut.filter_valid_q[s] && dut.filter_defect_q[s] != expect_q[s-1].defect)
          stages_ok = 1'b0;
      end
      if (dut.filter_valid_q[1] && dut.main_sample_q[1] != $signed(expect_q[0].sample))
        stages_ok = 1'b0;
      if (dut.filter_valid_q[2] && dut.main_sample_q[2] != $signed(expect_q[1].sample))
        stages_ok = 1'b0;
      if (dut.filter_valid_q[3] && dut.term_q[0] != scaled[2]) stages_ok = 1'b0;
      if (dut.filter_valid_q[4] && dut.pair_sum_q[0] != scaled[3]) stages_ok = 1'b0;
      if (dut.filter_valid_q[5] && dut.quad_sum_q[0] != scaled[4]) stages_ok = 1'b0;
      if (dut.filter_valid_q[6] && dut.octet_sum_q[0] != scaled[5]) stages_ok = 1'b0;
      if (dut.filter_valid_q[7] && dut.filter_sum_q != scaled[6]) stages_ok = 1'b0;
    end

    always_comb begin
      if (started_q && rst_ni) begin
        a_shadows : assert (shadows_ok);
        a_quiet_path : assert (quiet_ok);
        a_other_taps : assert (other_ok);
        a_store : assert (store_ok);
        a_tree : assert (tree_ok);
        a_stages : assert (stages_ok);
      end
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
