`include "nrc_assert.svh"

module nrc_preeq_ctrl
  import nrc_pkg::*;
  import nrc_preeq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  peq_cfg_t                       cfg_i,
    input  osr_mode_e                      mode_req_i,
    input  peq_coef_write_t                coef_write_i,
    input  peq_swap_t                      swap_i,
    output osr_mode_e                      mode_o,
    output logic                           mode_clear_o,
    output logic            [CUTOFF_W-1:0] cutoff_code_o,
    output logic                           settle_o,
    output logic                           mode_flush_o,
    output peq_coef_t                      shadow_coef_o[PEQ_TAPS],
    output peq_coef_t                      active_coef_o[PEQ_TAPS],
    output peq_status_t                    status_o
);

  localparam int unsigned LATENCY_W = $bits(cfg_i.afe_latency);
  localparam int unsigned SPAN_W = $bits(cfg_i.settle_span);

  peq_coef_t [1:0][PEQ_TAPS-1:0] bank_q;
  logic bank_sel_q;
  osr_mode_e mode_q;
  logic [CUTOFF_W-1:0] cutoff_q;
  logic pending_q;
  logic [LATENCY_W-1:0] count_q;
  logic [SPAN_W-1:0] settle_q;
  logic [PEQ_LATENCY-1:0] swap_mark_q;
  logic [PEQ_LATENCY:0] mode_mark_q;

  logic request;
  logic cutoff_change;
  logic wait_afe;
  logic swap_now;
  logic mode_change;
  logic index_valid;
  logic write_shadow;

  // swap scheduling
  assign request = swap_i.request && !pending_q;
  assign cutoff_change = swap_i.cutoff != cutoff_q;
  assign wait_afe = cutoff_change && (cfg_i.afe_latency != '0);
  assign swap_now = (request && !wait_afe) || (pending_q && (count_q == '0));
  assign mode_change = swap_now && (mode_req_i != mode_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
      cutoff_q  <= CUTOFF_CODE_RESET;
    end else begin
      if (request) begin
        cutoff_q <= swap_i.cutoff;
      end

      if (request && wait_afe) begin
        pending_q <= 1'b1;
        count_q   <= cfg_i.afe_latency - LATENCY_W'(1);
      end else if (pending_q) begin
        if (count_q == '0) begin
          pending_q <= 1'b0;
        end else begin
          count_q <= count_q - LATENCY_W'(1);
        end
      end
    end
  end

  // bank pointer and active mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_sel_q <= 1'b0;
      mode_q <= MODE_4X;
    end else if (swap_now) begin
      bank_sel_q <= !bank_sel_q;
      mode_q <= mode_req_i;
    end
  end

  // shadow writes
  assign index_valid  = coef_write_i.index < PEQ_TAP_IDX_W'(PEQ_TAPS);
  assign write_shadow = coef_write_i.write && !pending_q && index_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int tap = 0; tap < PEQ_TAPS; tap++) begin
          bank_q[bank][tap] <= (tap == 0) ? PEQ_UNITY : '0;
        end
      end
    end else if (write_shadow) begin
      bank_q[!bank_sel_q][coef_write_i.index] <= coef_write_i.value;
    end
  end

  // settle and flush markers follow the first slot of the new bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_mark_q <= '0;
      mode_mark_q <= '0;
      settle_q <= '0;
    end else begin
      swap_mark_q <= {swap_mark_q[PEQ_LATENCY-2:0], swap_now};
      mode_mark_q <= {mode_mark_q[PEQ_LATENCY-1:0], mode_change};
      if (swap_mark_q[PEQ_LATENCY-1]) begin
        settle_q <= cfg_i.settle_span;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SPAN_W'(1);
      end
    end
  end

  // outputs
  for (genvar tap = 0; tap < PEQ_TAPS; tap++) begin : g_coef
    assign shadow_coef_o[tap] = bank_q[!bank_sel_q][tap];
    assign active_coef_o[tap] = bank_q[bank_sel_q][tap];
  end

  assign mode_o = mode_q;
  assign mode_clear_o = mode_change;
  assign cutoff_code_o = cutoff_q;
  assign settle_o = settle_q != '0;
  assign mode_flush_o = mode_mark_q[PEQ_LATENCY];

  assign status_o.bank = bank_sel_q;
  assign status_o.mode = mode_q;
  assign status_o.swap_pending = pending_q;
  assign status_o.cutoff = cutoff_q;

  // invariants
  `NRC_ASSERT(bank_only_at_swap, (bank_sel_q != $past(bank_sel_q)) |-> $past(swap_now), clk_i,
              rst_ni)
  `NRC_ASSERT(mode_only_at_swap, (mode_q != $past(mode_q)) |-> $past(swap_now), clk_i, rst_ni)
  `NRC_ASSERT(banks_frozen_while_pending, pending_q |=> (bank_q == $past(bank_q)), clk_i, rst_ni)
  `NRC_ASSERT(cutoff_only_on_request, (cutoff_q != $past(cutoff_q)) |-> $past(request), clk_i,
              rst_ni)
  `NRC_ASSERT(settle_only_after_swap, (settle_o && !$past(settle_o)) |-> $past
                                      (swap_mark_q[PEQ_LATENCY-1]), clk_i, rst_ni)
  `NRC_ASSERT(pending_has_cutoff_change, (request && wait_afe) |=> (cutoff_q != $past(cutoff_q)),
              clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(status_known, status_o, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(settle_known, settle_o, clk_i, rst_ni)

  `NRC_COVER(write_while_pending, coef_write_i.write && pending_q, clk_i, rst_ni)
  `NRC_COVER(request_while_pending, swap_i.request && pending_q, clk_i, rst_ni)
  `NRC_COVER(swap_with_mode_change, mode_change, clk_i, rst_ni)

endmodule
