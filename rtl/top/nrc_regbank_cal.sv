`include "nrc_assert.svh"

module nrc_regbank_cal
  import nrc_pkg::*;
  import nrc_reg_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // access to the global window
    input  logic                                    access_i,
    input  logic                                    write_i,
    input  logic [nrc_reg_pkg::WINDOW_OFFSET_W-3:0] word_i,
    input  logic [                       REG_W-1:0] wdata_i,
    input  logic [                     REG_W/8-1:0] strb_i,
    output logic                                    hit_o,
    output logic [                       REG_W-1:0] rdata_o,
    output logic                                    error_o,

    // shared units
    output nrc_shared_pkg::shared_settings_t shared_o,
    input  nrc_shared_pkg::shared_status_t   shared_i
);

  localparam int unsigned WORD_W = WINDOW_OFFSET_W - 2;
  localparam logic [WORD_W-1:0] WORD_CAL_CTRL = WORD_W'(ADDR_CAL_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_STATUS = WORD_W'(ADDR_CAL_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_TMO_GAIN = WORD_W'(ADDR_CAL_TMO_GAIN >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_TMO_TIMING = WORD_W'(ADDR_CAL_TMO_TIMING >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_TMO_LMS = WORD_W'(ADDR_CAL_TMO_LMS >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_SETTLE = WORD_W'(ADDR_CAL_SETTLE >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_SWEEP = WORD_W'(ADDR_CAL_SWEEP >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_RESULT = WORD_W'(ADDR_CAL_RESULT >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_CTRL = WORD_W'(ADDR_QM_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_STATUS = WORD_W'(ADDR_QM_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_JITTER = WORD_W'(ADDR_QM_JITTER >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_HIST_SEL = WORD_W'(ADDR_QM_HIST_SEL >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_HIST_DATA = WORD_W'(ADDR_QM_HIST_DATA >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_BIT_ERRORS = WORD_W'(ADDR_QM_BIT_ERRORS >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_ERROR_EVENTS = WORD_W'(ADDR_QM_ERROR_EVENTS >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_BITS = WORD_W'(ADDR_QM_BITS >> 2);
  localparam logic [WORD_W-1:0] WORD_CAL_FIRST = WORD_W'(ADDR_CAL_BASE >> 2);
  localparam logic [WORD_W-1:0] WORD_QM_LAST = WORD_W'(ADDR_QM_LAST >> 2);
  localparam logic [WORD_W-1:0] WORD_PRESET_FIRST = WORD_W'(ADDR_PRESET_BASE >> 2);
  localparam int unsigned PRESET_WORD_W = nrc_shared_pkg::PRESET_WORD_W;
  localparam int unsigned PRESET_INDEX_W = nrc_shared_pkg::PRESET_INDEX_W;
  localparam logic [REG_W-1:0] CAL_CTRL_WRITABLE = (REG_W'(1) << CAL_CTRL_ACQUIRE_LSB) |
      (REG_W'(1) << CAL_CTRL_SWEEP_LSB) | (REG_W'((1 << NUM_BEAMS) - 1) << CAL_CTRL_BEAM_MASK_LSB);

  logic [REG_W-1:0] cal_ctrl_q;
  logic [REG_W-1:0] cal_tmo_gain_q;
  logic [REG_W-1:0] cal_tmo_timing_q;
  logic [REG_W-1:0] cal_tmo_lms_q;
  logic [REG_W-1:0] cal_settle_q;
  logic [REG_W-1:0] cal_sweep_q;
  logic [REG_W-1:0] qm_ctrl_q;
  logic [REG_W-1:0] qm_hist_sel_q;
  logic cal_start_q;
  logic cal_abort_q;
  logic qm_start_q;

  // decode
  logic in_cal;
  logic in_preset;
  logic [PRESET_INDEX_W-1:0] preset;
  logic [PRESET_WORD_W-1:0] preset_word;
  logic [2:0] result_index;
  logic in_result;

  assign in_cal = (word_i >= WORD_CAL_FIRST) && (word_i <= WORD_QM_LAST);
  assign in_preset = (word_i >= WORD_PRESET_FIRST);
  assign hit_o = in_cal || in_preset;
  assign preset = word_i[PRESET_WORD_W+:PRESET_INDEX_W];
  assign preset_word = word_i[PRESET_WORD_W-1:0];
  assign result_index = word_i[2:0];
  assign in_result = (word_i[WORD_W-1:3] == WORD_CAL_RESULT[WORD_W-1:3]);

  // preset table
  logic preset_mapped;
  logic [PEQ_COEF_W-1:0] preset_rdata;
  logic preset_write;
  logic [PEQ_COEF_W-1:0] preset_wdata;

  nrc_preset_table u_preset_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (preset_write),
      .preset_i    (preset),
      .word_i      (preset_word),
      .wdata_i     (preset_wdata),
      .mapped_o    (preset_mapped),
      .rdata_o     (preset_rdata),
      .cal_preset_i(shared_i.preset_index),
      .cal_index_i (shared_i.coef_index),
      .cal_coef_o  (shared_o.preset_coef),
      .cal_cutoff_o(shared_o.preset_cutoff)
  );

  // read mux and error decision
  logic [REG_W-1:0] read_value;
  logic mapped;
  logic read_only;
  logic owned;
  logic [REG_W-1:0] result_value;

  always_comb begin
    result_value = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (result_index == 3'(beam)) begin
        result_value[CAL_RESULT_PRESET_LSB+:CAL_RESULT_PRESET_W] = shared_i.cal_result[beam].preset;
        result_value[CAL_RESULT_VALID_LSB] = shared_i.cal_result[beam].valid;
        result_value[CAL_RESULT_FAILED_STEP_LSB+:CAL_RESULT_FAILED_STEP_W] =
            shared_i.cal_result[beam].failed_step;
        result_value[CAL_RESULT_CUTOFF_LSB+:CAL_RESULT_CUTOFF_W] = shared_i.cal_result[beam].cutoff;
        result_value[CAL_RESULT_JITTER_LSB+:CAL_RESULT_JITTER_W] = shared_i.cal_result[beam].jitter;
      end
    end
  end

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    owned = 1'b0;
    if (in_preset) begin
      read_value = REG_W'(preset_rdata);
      mapped = preset_mapped;
      owned = 1'b1;
    end else if (in_result) begin
      read_value = result_value;
      read_only  = 1'b1;
    end else begin
      unique case (word_i)
        WORD_CAL_CTRL: read_value = cal_ctrl_q;
        WORD_CAL_STATUS: begin
          read_value[CAL_STATUS_BUSY_LSB] = shared_i.cal_status.busy;
          read_value[CAL_STATUS_DONE_LSB] = shared_i.cal_status.done;
          read_value[CAL_STATUS_FAIL_LSB] = shared_i.cal_status.fail;
          read_value[CAL_STATUS_STEP_LSB+:CAL_STATUS_STEP_W] = shared_i.cal_status.step;
          read_value[CAL_STATUS_FAILED_LSB+:CAL_STATUS_FAILED_W] = shared_i.cal_status.failed;
          read_only = 1'b1;
        end
        WORD_CAL_TMO_GAIN: begin
          read_value = cal_tmo_gain_q;
          owned = 1'b1;
        end
        WORD_CAL_TMO_TIMING: begin
          read_value = cal_tmo_timing_q;
          owned = 1'b1;
        end
        WORD_CAL_TMO_LMS: begin
          read_value = cal_tmo_lms_q;
          owned = 1'b1;
        end
        WORD_CAL_SETTLE: begin
          read_value = cal_settle_q;
          owned = 1'b1;
        end
        WORD_CAL_SWEEP: begin
          read_value = cal_sweep_q;
          owned = 1'b1;
        end
        WORD_QM_CTRL: begin
          read_value = qm_ctrl_q;
          owned = 1'b1;
        end
        WORD_QM_STATUS: begin
          read_value[QM_STATUS_DONE_LSB] = shared_i.qm_status.done;
          read_value[QM_STATUS_INVALID_LSB] = shared_i.qm_status.invalid;
          read_value[QM_STATUS_BUSY_LSB] = shared_i.qm_status.busy;
          read_only = 1'b1;
        end
        WORD_QM_JITTER: begin
          read_value = REG_W'(shared_i.qm_jitter);
          read_only  = 1'b1;
        end
        WORD_QM_HIST_SEL: read_value = qm_hist_sel_q;
        WORD_QM_HIST_DATA: begin
          read_value = REG_W'(shared_i.qm_hist_count);
          read_only  = 1'b1;
        end
        WORD_QM_BIT_ERRORS: begin
          read_value = shared_i.qm_bit_errors;
          read_only  = 1'b1;
        end
        WORD_QM_ERROR_EVENTS: begin
          read_value = shared_i.qm_error_events;
          read_only  = 1'b1;
        end
        WORD_QM_BITS: begin
          read_value = shared_i.qm_bits;
          read_only  = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  assign error_o = !mapped || (write_i && (read_only || (owned && shared_i.cal_status.busy)));
  assign rdata_o = error_o ? '0 : read_value;

  // writes
  logic write_ok;

  assign write_ok = access_i && write_i && hit_o && !error_o;
  assign preset_wdata = {
    strb_i[1] ? wdata_i[PEQ_COEF_W-1:8] : preset_rdata[PEQ_COEF_W-1:8],
    strb_i[0] ? wdata_i[7:0] : preset_rdata[7:0]
  };
  assign preset_write = write_ok && in_preset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_ctrl_q <= CAL_CTRL_RESET;
      cal_tmo_gain_q <= CAL_TMO_GAIN_RESET;
      cal_tmo_timing_q <= CAL_TMO_TIMING_RESET;
      cal_tmo_lms_q <= CAL_TMO_LMS_RESET;
      cal_settle_q <= CAL_SETTLE_RESET;
      cal_sweep_q <= CAL_SWEEP_RESET;
      qm_ctrl_q <= QM_CTRL_RESET;
      qm_hist_sel_q <= QM_HIST_SEL_RESET;
      cal_start_q <= 1'b0;
      cal_abort_q <= 1'b0;
      qm_start_q <= 1'b0;
    end else begin
      cal_start_q <= 1'b0;
      cal_abort_q <= 1'b0;
      qm_start_q  <= 1'b0;
      if (write_ok) begin
        unique case (word_i)
          WORD_CAL_CTRL: begin
            // while busy the write only acts through its abort bit
            if (!shared_i.cal_status.busy) begin
              cal_ctrl_q  <= merge_write(cal_ctrl_q, wdata_i, strb_i, CAL_CTRL_WRITABLE);
              cal_start_q <= strb_i[0] && wdata_i[CAL_CTRL_START_LSB];
            end
            cal_abort_q <= strb_i[0] && wdata_i[CAL_CTRL_ABORT_LSB];
          end
          WORD_CAL_TMO_GAIN:
          cal_tmo_gain_q <= merge_write(cal_tmo_gain_q, wdata_i, strb_i, CAL_TMO_MASK);
          WORD_CAL_TMO_TIMING:
          cal_tmo_timing_q <= merge_write(cal_tmo_timing_q, wdata_i, strb_i, CAL_TMO_MASK);
          WORD_CAL_TMO_LMS:
          cal_tmo_lms_q <= merge_write(cal_tmo_lms_q, wdata_i, strb_i, CAL_TMO_MASK);
          WORD_CAL_SETTLE:
          cal_settle_q <= merge_write(cal_settle_q, wdata_i, strb_i, CAL_SETTLE_MASK);
          WORD_CAL_SWEEP: cal_sweep_q <= merge_write(cal_sweep_q, wdata_i, strb_i, CAL_SWEEP_MASK);
          WORD_QM_CTRL: begin
            qm_ctrl_q  <= merge_write(qm_ctrl_q, wdata_i, strb_i, QM_CTRL_MASK);
            qm_start_q <= strb_i[0] && wdata_i[QM_CTRL_START_LSB];
          end
          WORD_QM_HIST_SEL:
          qm_hist_sel_q <= merge_write(qm_hist_sel_q, wdata_i, strb_i, QM_HIST_SEL_MASK);
          default: ;
        endcase
      end
    end
  end

  // settings
  assign shared_o.cal_start = cal_start_q;
  assign shared_o.cal_abort = cal_abort_q;
  assign shared_o.cal_ctrl = '{
          acquire: cal_ctrl_q[CAL_CTRL_ACQUIRE_LSB],
          sweep: cal_ctrl_q[CAL_CTRL_SWEEP_LSB],
          beam_mask: cal_ctrl_q[CAL_CTRL_BEAM_MASK_LSB+:CAL_CTRL_BEAM_MASK_W]
      };
  assign shared_o.cal_cfg = '{
          tmo_gain: cal_tmo_gain_q[CAL_TMO_LOW_LSB+:CAL_TMO_W],
          tmo_offset: cal_tmo_gain_q[CAL_TMO_HIGH_LSB+:CAL_TMO_W],
          tmo_freq: cal_tmo_timing_q[CAL_TMO_LOW_LSB+:CAL_TMO_W],
          tmo_phase: cal_tmo_timing_q[CAL_TMO_HIGH_LSB+:CAL_TMO_W],
          tmo_lms: cal_tmo_lms_q[CAL_TMO_LOW_LSB+:CAL_TMO_W],
          tmo_measure: cal_tmo_lms_q[CAL_TMO_HIGH_LSB+:CAL_TMO_W],
          settle: cal_settle_q[CAL_TMO_LOW_LSB+:CAL_TMO_W],
          preset_mask: cal_sweep_q[CAL_SWEEP_PRESET_MASK_LSB+:CAL_SWEEP_PRESET_MASK_W],
          cutoff_mask: cal_sweep_q[CAL_SWEEP_CUTOFF_MASK_LSB+:CAL_SWEEP_CUTOFF_MASK_W],
          retries: cal_sweep_q[CAL_SWEEP_RETRIES_LSB+:CAL_SWEEP_RETRIES_W]
      };
  assign shared_o.qm_start = qm_start_q;
  assign shared_o.qm_select = qm_ctrl_q[QM_CTRL_SELECT_LSB+:QM_CTRL_SELECT_W];
  assign shared_o.qm_shift = qm_ctrl_q[QM_CTRL_SHIFT_LSB+:QM_CTRL_SHIFT_W];
  assign shared_o.qm_pattern_en = qm_ctrl_q[QM_CTRL_PATTERN_EN_LSB];
  assign shared_o.qm_hist_bin = qm_hist_sel_q[QM_HIST_SEL_W-1:0];

  // results of beams that are not built read 0
  logic unused_results;
  assign unused_results = ^shared_i.cal_result;

  `NRC_ASSERT(a_no_owned_write_busy, (write_ok && shared_i.cal_status.busy) |-> !owned, clk_i,
              rst_ni)
  `NRC_ASSERT_KNOWN(a_access_known, access_i, clk_i, rst_ni)

endmodule
