`include "nrc_assert.svh"

// Simulation form of the hold_xtc proof, bound into every beam of nrc_rdc4: at the rising edge
// of a defect hold the post-equalizer and the canceller restore the snapshot of one instant.
module nrc_beam_snapshot_checker
  import nrc_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input hold_t                                             hold,
    input logic                                              datapath_flush,
    input lms_cfg_t                                          lms_cfg_i,
    input posteq_coef_t   [   POSTEQ_TAPS-1:0]               posteq_coef_o,
    input xtc_coef_t      [XTC_NEIGHBOURS-1:0][XTC_TAPS-1:0] xtc_coef_o,
    input xtc_tap_write_t                                    xtc_tap_write_i,
    input xtc_neighbour_t [XTC_NEIGHBOURS-1:0]               xtc_neighbour_i
);

  localparam int unsigned SNAP_W = 7;

  // snapshot instants of the beam
  logic init_q;
  logic hold_q;
  logic [SNAP_W-1:0] count_q;
  logic instant;
  logic restore;

  assign instant = (count_q == '1) && !hold.defect && !hold_q && !datapath_flush && !init_q;
  assign restore = hold.defect && !hold_q && !datapath_flush && !init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q  <= 1'b1;
      hold_q  <= 1'b0;
      count_q <= '0;
    end else begin
      init_q <= 1'b0;
      if (datapath_flush) begin
        hold_q  <= 1'b0;
        count_q <= '0;
      end else begin
        hold_q  <= hold.defect;
        count_q <= count_q + SNAP_W'(1);
      end
    end
  end

  // post-equalizer snapshots
  posteq_coef_t [POSTEQ_TAPS-1:0] posteq_new_q;
  posteq_coef_t [POSTEQ_TAPS-1:0] posteq_old_q;
  posteq_coef_t [POSTEQ_TAPS-1:0] posteq_expect_q;
  logic restore_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posteq_new_q    <= '0;
      posteq_old_q    <= '0;
      posteq_expect_q <= '0;
      restore_q       <= 1'b0;
    end else begin
      restore_q       <= restore;
      posteq_expect_q <= posteq_old_q;
      if (datapath_flush || init_q) begin
        posteq_new_q <= lms_cfg_i.coef_init;
        posteq_old_q <= lms_cfg_i.coef_init;
      end else if (instant) begin
        posteq_new_q <= posteq_coef_o;
        posteq_old_q <= posteq_new_q;
      end
    end
  end

  `NRC_ASSERT(a_posteq_restored, !restore_q || (posteq_coef_o == posteq_expect_q), clk_i, rst_ni)

  // canceller snapshots, loaded by a tap write and cleared by the neighbour's swap
  for (genvar j = 0; j < XTC_NEIGHBOURS; j++) begin : gen_neighbour
    logic settle_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        settle_q <= 1'b0;
      end else begin
        settle_q <= xtc_neighbour_i[j].settle;
      end
    end

    for (genvar m = 0; m < XTC_TAPS; m++) begin : gen_tap
      logic written;
      logic checked_q;
      xtc_coef_t new_q;
      xtc_coef_t old_q;
      xtc_coef_t expect_q;

      assign written = xtc_tap_write_i.write &&
          (xtc_tap_write_i.neighbour == XTC_NEIGHBOUR_IDX_W'(j)) &&
          (xtc_tap_write_i.index == XTC_TAP_IDX_W'(m));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          new_q     <= '0;
          old_q     <= '0;
          expect_q  <= '0;
          checked_q <= 1'b0;
        end else begin
          expect_q  <= old_q;
          checked_q <= restore && !written && !settle_q;
          if (settle_q) begin
            new_q <= '0;
            old_q <= '0;
          end else if (written) begin
            new_q <= xtc_tap_write_i.value;
            old_q <= xtc_tap_write_i.value;
          end else if (instant) begin
            new_q <= xtc_coef_o[j][m];
            old_q <= new_q;
          end
        end
      end

      `NRC_ASSERT(a_xtc_restored, !checked_q || (xtc_coef_o[j][m] == expect_q), clk_i, rst_ni)
    end
  end

endmodule

bind nrc_beam nrc_beam_snapshot_checker u_snapshot_checker (.*);
