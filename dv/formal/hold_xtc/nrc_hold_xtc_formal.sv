// Every input of the post-equalizer and the canceller is free in every cycle, settings included.
// The two units are connected as in a beam of nrc_rdc4 and share the hold and the flush.
module nrc_hold_xtc_formal
  import nrc_pkg::*;
  import nrc_timing_pkg::nco_strobe_t;
#(
    parameter int unsigned TAPS = XTC_TAPS
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           flush_i,
    input lms_cfg_t       lms_cfg_i,
    input xtc_cfg_t       xtc_cfg_i,
    input xtc_tap_write_t tap_write_i,
    input target_cfg_t    target_i,
    input hold_t          hold_i,
    input logic           adapt_i,
    input osr_mode_e      mode_i,
    input nco_strobe_t    nco_strobe_i,
    input xtc_neighbour_t neighbour_i [XTC_NEIGHBOURS],
    input strobe_t        strobe_i,
    input tentative_t     tentative_i
);

  localparam int unsigned NB = XTC_NEIGHBOURS;
  localparam int unsigned SNAP_W = 7;

  eq_sample_t   equalized;
  lms_error_t   xtc_error;
  posteq_coef_t posteq_coef[POSTEQ_TAPS];
  xtc_coef_t    xtc_coef   [         NB] [TAPS];

  nrc_posteq #(
      .EXTERNAL_ERROR(1'b1)
  ) u_posteq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .cfg_i      (lms_cfg_i),
      .target_i   (target_i),
      .hold_i     (hold_i),
      .adapt_i    (adapt_i),
      .strobe_i   (strobe_i),
      .tentative_i(tentative_i),
      .error_i    (xtc_error),
      .eq_o       (equalized),
      .error_o    (),
      .coef_o     (posteq_coef)
  );

  nrc_xtc #(
      .TAPS(TAPS)
  ) u_xtc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .cfg_i       (xtc_cfg_i),
      .tap_write_i (tap_write_i),
      .target_i    (target_i),
      .hold_i      (hold_i),
      .adapt_i     (adapt_i),
      .mode_i      (mode_i),
      .nco_strobe_i(nco_strobe_i),
      .neighbour_i (neighbour_i),
      .eq_i        (equalized),
      .tentative_i (tentative_i),
      .eq_o        (),
      .tick_o      (),
      .error_o     (xtc_error),
      .coef_o      (xtc_coef),
      .status_o    ()
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // snapshot instants of the beam, one rule for both units
  logic              init_q;
  logic              hold_q;
  logic [SNAP_W-1:0] count_q;
  logic              instant;
  logic              restore;
  logic              held;

  assign instant = count_q == '1 && !hold_i.defect && !hold_q && !flush_i && !init_q;
  assign restore = hold_i.defect && !hold_q && !flush_i && !init_q;
  assign held    = (hold_i.defect || hold_i.settle || !adapt_i) && !restore && !flush_i && !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q  <= 1'b1;
      hold_q  <= 1'b0;
      count_q <= '0;
    end else begin
      init_q <= 1'b0;
      if (flush_i) begin
        hold_q  <= 1'b0;
        count_q <= '0;
      end else begin
        hold_q  <= hold_i.defect;
        count_q <= count_q + SNAP_W'(1);
      end
    end
  end

  // post-equalizer snapshots, loaded with the initial values at reset and flush
  posteq_coef_t posteq_new_q[POSTEQ_TAPS];
  posteq_coef_t posteq_old_q[POSTEQ_TAPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posteq_new_q <= '{default: '0};
      posteq_old_q <= '{default: '0};
    end else begin
      for (int i = 0; i < POSTEQ_TAPS; i++) begin
        if (flush_i || init_q) begin
          posteq_new_q[i] <= lms_cfg_i.coef_init[i];
          posteq_old_q[i] <= lms_cfg_i.coef_init[i];
        end else if (instant) begin
          posteq_new_q[i] <= posteq_coef[i];
          posteq_old_q[i] <= posteq_new_q[i];
        end
      end
    end
  end

  // canceller snapshots, loaded by a tap write and cleared by the neighbour's swap
  logic      settle_q [NB];
  logic      written  [NB] [TAPS];
  xtc_coef_t xtc_new_q[NB] [TAPS];
  xtc_coef_t xtc_old_q[NB] [TAPS];

  always_comb begin
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        written[j][m] = tap_write_i.write && tap_write_i.neighbour == j && tap_write_i.index == m;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '{default: '0};
      xtc_new_q <= '{default: '0};
      xtc_old_q <= '{default: '0};
    end else begin
      for (int j = 0; j < NB; j++) begin
        settle_q[j] <= neighbour_i[j].settle;
        for (int m = 0; m < TAPS; m++) begin
          if (settle_q[j]) begin
            xtc_new_q[j][m] <= '0;
            xtc_old_q[j][m] <= '0;
          end else if (written[j][m]) begin
            xtc_new_q[j][m] <= tap_write_i.value;
            xtc_old_q[j][m] <= tap_write_i.value;
          end else if (instant) begin
            xtc_new_q[j][m] <= xtc_coef[j][m];
            xtc_old_q[j][m] <= xtc_new_q[j][m];
          end
        end
      end
    end
  end

  // expected state after the edge: frozen in a hold or unqualified, restored at a hold's rising
  // edge
  logic                held_q;
  logic                restore_q;
  logic                by_register_q[         NB] [TAPS];
  logic signed  [31:0] posteq_acc_q [POSTEQ_TAPS];
  logic signed  [31:0] xtc_acc_q    [         NB] [TAPS];
  posteq_coef_t        posteq_old_at[POSTEQ_TAPS];
  xtc_coef_t           xtc_old_at   [         NB] [TAPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      restore_q     <= 1'b0;
      by_register_q <= '{default: '0};
      posteq_acc_q  <= '{default: '0};
      xtc_acc_q     <= '{default: '0};
      posteq_old_at <= '{default: '0};
      xtc_old_at    <= '{default: '0};
    end else begin
      held_q        <= held;
      restore_q     <= restore;
      posteq_acc_q  <= u_posteq.acc_q;
      xtc_acc_q     <= u_xtc.acc_q;
      posteq_old_at <= posteq_old_q;
      xtc_old_at    <= xtc_old_q;
      for (int j = 0; j < NB; j++) begin
        for (int m = 0; m < TAPS; m++) by_register_q[j][m] <= written[j][m] || settle_q[j];
      end
    end
  end

  logic posteq_frozen, xtc_frozen, posteq_restored, xtc_restored;

  always_comb begin
    posteq_frozen   = 1'b1;
    posteq_restored = 1'b1;
    for (int i = 0; i < POSTEQ_TAPS; i++) begin
      if (u_posteq.acc_q[i] != posteq_acc_q[i]) posteq_frozen = 1'b0;
      if (posteq_coef[i] != posteq_old_at[i] || u_posteq.acc_q[i][15:0] != '0) begin
        posteq_restored = 1'b0;
      end
    end
    xtc_frozen   = 1'b1;
    xtc_restored = 1'b1;
    for (int j = 0; j < NB; j++) begin
      for (int m = 0; m < TAPS; m++) begin
        if (!by_register_q[j][m]) begin
          if (u_xtc.acc_q[j][m] != xtc_acc_q[j][m]) xtc_frozen = 1'b0;
          if (xtc_coef[j][m] != xtc_old_at[j][m] || u_xtc.acc_q[j][m][15:0] != '0) begin
            xtc_restored = 1'b0;
          end
        end
      end
    end
  end

  // the shadows above match the snapshot registers of both units
  logic shadows_match;

  always_comb begin
    shadows_match = u_posteq.snap_count_q == count_q && u_xtc.snap_count_q == count_q &&
        u_posteq.hold_q == hold_q && u_xtc.hold_q == hold_q && u_posteq.init_q == init_q;
    for (int i = 0; i < POSTEQ_TAPS; i++) begin
      if (u_posteq.snap_new_q[i] != posteq_new_q[i] || u_posteq.snap_old_q[i] != posteq_old_q[i])
        shadows_match = 1'b0;
    end
    for (int j = 0; j < NB; j++) begin
      if (u_xtc.neighbour_q[j].settle != settle_q[j]) shadows_match = 1'b0;
      for (int m = 0; m < TAPS; m++) begin
        if (u_xtc.snap_new_q[j][m] != xtc_new_q[j][m] || u_xtc.snap_old_q[j][m] != xtc_old_q[j][m])
          shadows_match = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      if (held_q) begin
        a_posteq_frozen : assert (posteq_frozen);
        a_xtc_frozen : assert (xtc_frozen);
      end
      if (restore_q) begin
        a_posteq_restored : assert (posteq_restored);
        a_xtc_restored : assert (xtc_restored);
      end
      a_shadows : assert (shadows_match);
    end
  end

endmodule
