`include "nrc_assert.svh"

module nrc_calseq
  import nrc_pkg::*;
  import nrc_shared_pkg::*;
#(
    parameter int unsigned NUM_BEAMS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // commands and settings
    input logic      start_i,
    input logic      abort_i,
    input cal_ctrl_t ctrl_i,
    input cal_cfg_t  cfg_i,
    input osr_mode_e mode_i,

    // owned fields, register values in and effective values out
    input  logic            [  NUM_BEAMS-1:0] beam_enable_i,
    output logic            [  NUM_BEAMS-1:0] beam_enable_o,
    input  cal_loop_en_t                      loop_en_i,
    output cal_loop_en_t    [  NUM_BEAMS-1:0] loop_en_o,
    input  peq_coef_write_t [  NUM_BEAMS-1:0] peq_coef_write_i,
    output peq_coef_write_t [  NUM_BEAMS-1:0] peq_coef_write_o,
    input  peq_swap_t       [  NUM_BEAMS-1:0] peq_swap_i,
    output peq_swap_t       [  NUM_BEAMS-1:0] peq_swap_o,
    input  logic            [QM_SELECT_W-1:0] qm_select_i,
    output logic            [QM_SELECT_W-1:0] qm_select_o,
    input  logic                              qm_start_i,
    output logic                              qm_start_o,
    input  cal_xtc_en_t     [  NUM_BEAMS-1:0] xtc_en_i,
    output cal_xtc_en_t     [  NUM_BEAMS-1:0] xtc_en_o,
    output logic                              xtc_set_o,

    // quality monitor
    input qm_status_t                   qm_status_i,
    input logic       [QM_JITTER_W-1:0] qm_jitter_i,

    // beam status
    input fe_status_t     [NUM_BEAMS-1:0]               fe_status_i,
    input timing_status_t [NUM_BEAMS-1:0]               timing_status_i,
    input frame_status_t  [NUM_BEAMS-1:0]               frame_status_i,
    input peq_status_t    [NUM_BEAMS-1:0]               peq_status_i,
    input peq_coef_t      [NUM_BEAMS-1:0][PEQ_TAPS-1:0] peq_active_coef_i,

    // preset table
    output logic      [PRESET_INDEX_W-1:0] preset_index_o,
    output logic      [ PEQ_TAP_IDX_W-1:0] coef_index_o,
    input  peq_coef_t                      preset_coef_i,
    input  logic      [      CUTOFF_W-1:0] preset_cutoff_i,

    // status
    output cal_status_t                 status_o,
    output cal_result_t [NUM_BEAMS-1:0] result_o
);

  localparam int unsigned BEAM_W = QM_SELECT_W + 1;
  localparam int unsigned CYCLE_W = $clog2(CAL_SWAP_TIMEOUT + 1);
  localparam int unsigned ACQ_W = CAL_TMO_W + 3;
  localparam logic [CAL_POINT_W-1:0] LAST_POINT = '1;

  typedef enum logic [3:0] {
    CS_IDLE,
    CS_FLUSH,
    CS_ACQUIRE,
    CS_BEAM,
    CS_POINT,
    CS_PRELOAD,
    CS_LOAD,
    CS_SWAP,
    CS_SWAP_HOLD,
    CS_SWAP_WAIT,
    CS_SETTLE,
    CS_MEASURE_START,
    CS_MEASURE_HOLD,
    CS_MEASURE_WAIT,
    CS_NEXT,
    CS_APPLY
  } cal_state_e;

  cal_state_e state_q, state_d;
  cal_step_e step_q, step_d;
  logic [NUM_BEAMS-1:0] mask_q, mask_d;
  logic sweep_q, sweep_d;
  logic done_q, done_d;
  logic fail_q, fail_d;
  logic [NUM_BEAMS-1:0] failed_q, failed_d;
  cal_step_e [NUM_BEAMS-1:0] reached_q, reached_d;
  cal_result_t [NUM_BEAMS-1:0] result_q, result_d;

  logic [1:0] phase_q;
  logic [CAL_TMO_W-1:0] bits_q;
  logic [CYCLE_W-1:0] cycles_q;

  logic [BEAM_W-1:0] beam_q, beam_d;
  logic [CAL_POINT_W-1:0] point_q, point_d;
  logic [CAL_RETRY_W-1:0] attempts_q, attempts_d;
  logic [PEQ_TAP_IDX_W-1:0] coef_q, coef_d;
  logic [PEQ_TAP_IDX_W-1:0] load_index;
  logic applying_q, applying_d;
  logic best_valid_q, best_valid_d;
  logic [CAL_POINT_W-1:0] best_point_q, best_point_d;
  logic [QM_JITTER_W-1:0] best_jitter_q, best_jitter_d;

  peq_coef_write_t [NUM_BEAMS-1:0] write_q, write_d;
  peq_swap_t [NUM_BEAMS-1:0] swap_q, swap_d;
  logic qm_start_q, qm_start_d;

  // pre-sweep bank of the beam under sweep, put back by an abort
  logic swapped_q, swapped_d;
  logic restoring_q, restoring_d;
  peq_coef_t [PEQ_TAPS-1:0] saved_coef_q;
  logic [CUTOFF_W-1:0] saved_cutoff_q;
  logic save_bank;

  logic busy;
  assign busy = (state_q != CS_IDLE);

  // bit length and wait limits
  logic [1:0] last_phase;
  logic [CAL_TMO_W-1:0] next_step_limit;
  logic [CAL_TMO_W-1:0] bit_limit;
  logic [1:0] acq_phase_q;
  logic [ACQ_W-1:0] acq_bits_q;
  logic [ACQ_W-1:0] deadline_q;
  logic bit_limit_reached;
  logic cycle_limit_reached;

  assign last_phase = (mode_i == MODE_8X) ? 2'd3 : 2'd1;

  always_comb begin
    unique case (step_q)
      CAL_STEP_GAIN:   next_step_limit = cfg_i.tmo_offset;
      CAL_STEP_OFFSET: next_step_limit = cfg_i.tmo_freq;
      CAL_STEP_FREQ:   next_step_limit = cfg_i.tmo_phase;
      default:         next_step_limit = cfg_i.tmo_lms;
    endcase
    bit_limit = (state_q == CS_MEASURE_WAIT) ? cfg_i.tmo_measure : cfg_i.settle;
  end

  // acquisition steps time out on the sum of their limits, counted from the first step
  assign bit_limit_reached = (state_q == CS_ACQUIRE) ? (acq_bits_q >= deadline_q) :
      (bits_q == bit_limit);
  assign cycle_limit_reached = (cycles_q == CYCLE_W'(CAL_SWAP_TIMEOUT));

  // highest step up to the current one whose lock indication is high
  logic [NUM_BEAMS-1:0][CAL_STEP_LMS:CAL_STEP_GAIN] locks;
  cal_step_e [NUM_BEAMS-1:0] reached_now;
  logic [NUM_BEAMS-1:0] active;
  logic [NUM_BEAMS-1:0] passed_now;
  logic all_passed;

  always_comb begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      locks[beam] = {
        frame_status_i[beam].state == SYNC_LOCKED,
        timing_status_i[beam].phase_lock,
        timing_status_i[beam].freq_lock,
        fe_status_i[beam].offset_lock,
        fe_status_i[beam].gain_lock
      };
      reached_now[beam] = reached_q[beam];
      for (int step = int'(CAL_STEP_GAIN); step <= int'(CAL_STEP_LMS); step++) begin
        if (locks[beam][step] && (cal_step_e'(step) <= step_q) &&
            (cal_step_e'(step) > reached_now[beam])) begin
          reached_now[beam] = cal_step_e'(step);
        end
      end
      passed_now[beam] = (reached_now[beam] >= step_q);
    end
  end

  assign active = mask_q & ~failed_q;
  assign all_passed = &(passed_now | ~active);

  // beam and point under sweep
  logic beam_in_range;
  logic beam_selected;
  logic swap_pending;
  logic [PRESET_INDEX_W-1:0] point_preset;
  logic [CUTOFF_W-1:0] point_code;
  logic [CUTOFF_W-1:0] point_cutoff;
  logic point_valid;
  logic [PRESET_INDEX_W-1:0] read_preset;

  peq_coef_t [PEQ_TAPS-1:0] beam_active_coef;
  logic [CUTOFF_W-1:0] beam_cutoff;

  always_comb begin
    beam_selected = 1'b0;
    swap_pending = 1'b0;
    beam_active_coef = '0;
    beam_cutoff = '0;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (beam_q == BEAM_W'(beam)) begin
        beam_selected = active[beam];
        swap_pending = peq_status_i[beam].swap_pending;
        beam_active_coef = peq_active_coef_i[beam];
        beam_cutoff = peq_status_i[beam].cutoff;
      end
    end
  end

  assign beam_in_range = (beam_q < BEAM_W'(NUM_BEAMS));
  assign point_preset = point_q[CAL_POINT_W-1-:PRESET_INDEX_W];
  assign point_code = point_q[CUTOFF_W-1:0];
  assign point_cutoff = (cfg_i.cutoff_mask == '0) ? preset_cutoff_i : point_code;
  assign point_valid = cfg_i.preset_mask[point_preset] &&
      ((cfg_i.cutoff_mask == '0) ? (point_code == preset_cutoff_i) : cfg_i.cutoff_mask[point_code]);

  // The table answers a cycle after the address, so the scan reads ahead to the preset of the
  // point it judges next, whose own cutoff code is then on preset_cutoff_i.
  always_comb begin
    read_preset = point_preset;
    if (state_q == CS_BEAM) begin
      read_preset = '0;
    end else if ((state_q == CS_POINT) || (state_q == CS_NEXT)) begin
      read_preset = PRESET_INDEX_W'((point_q + 1'b1) >> CUTOFF_W);
    end
  end

  assign preset_index_o = read_preset;
  assign coef_index_o = coef_q;
  assign load_index = coef_q - 1'b1;

  // sequence
  always_comb begin
    state_d = state_q;
    step_d = step_q;
    mask_d = mask_q;
    sweep_d = sweep_q;
    done_d = done_q;
    fail_d = fail_q;
    failed_d = failed_q;
    reached_d = reached_q;
    result_d = result_q;
    beam_d = beam_q;
    point_d = point_q;
    attempts_d = attempts_q;
    coef_d = coef_q;
    applying_d = applying_q;
    best_valid_d = best_valid_q;
    best_point_d = best_point_q;
    best_jitter_d = best_jitter_q;
    write_d = '0;
    swap_d = '0;
    qm_start_d = 1'b0;
    swapped_d = swapped_q;
    restoring_d = restoring_q;

    unique case (state_q)
      CS_IDLE: begin
        if (start_i && !abort_i) begin
          mask_d = ctrl_i.beam_mask[NUM_BEAMS-1:0];
          sweep_d = ctrl_i.sweep;
          done_d = 1'b0;
          fail_d = 1'b0;
          failed_d = '0;
          reached_d = '0;
          result_d = '0;
          beam_d = '0;
          swapped_d = 1'b0;
          restoring_d = 1'b0;
          if (ctrl_i.acquire) begin
            state_d = CS_FLUSH;
            step_d  = CAL_STEP_GAIN;
          end else if (ctrl_i.sweep) begin
            state_d = CS_BEAM;
            step_d  = CAL_STEP_SWEEP;
          end else begin
            state_d = CS_BEAM;
            beam_d  = BEAM_W'(NUM_BEAMS);
          end
        end
      end

      CS_FLUSH: begin
        if (cycles_q == CYCLE_W'(CAL_FLUSH_CYCLES - 1)) begin
          state_d = CS_ACQUIRE;
        end
      end

      CS_ACQUIRE: begin
        reached_d = reached_now;
        if (all_passed || bit_limit_reached) begin
          // a beam late in an earlier step can still reach phase lock in time, so only the
          // phase and LMS steps fail the beams that have not passed them
          if (!all_passed && (step_q >= CAL_STEP_PHASE)) begin
            for (int beam = 0; beam < NUM_BEAMS; beam++) begin
              if (active[beam] && !passed_now[beam]) begin
                failed_d[beam] = 1'b1;
                result_d[beam].failed_step = cal_step_e'(reached_now[beam] + 1'b1);
              end
            end
          end
          // a run without sweep keeps step 5 in its last beam scan cycle
          if ((step_q == CAL_STEP_LMS) && sweep_q) begin
            state_d = CS_BEAM;
            step_d  = CAL_STEP_SWEEP;
          end else if (step_q == CAL_STEP_LMS) begin
            state_d = CS_BEAM;
            beam_d  = BEAM_W'(NUM_BEAMS);
          end else begin
            step_d = cal_step_e'(step_q + 1'b1);
          end
        end
      end

      CS_BEAM: begin
        if (!beam_in_range) begin
          state_d = CS_IDLE;
          step_d  = CAL_STEP_IDLE;
          done_d  = 1'b1;
          fail_d  = |failed_q;
        end else if (beam_selected) begin
          state_d = CS_POINT;
          point_d = '0;
          applying_d = 1'b0;
          best_valid_d = 1'b0;
        end else begin
          beam_d = beam_q + 1'b1;
        end
      end

      CS_POINT: begin
        if (point_valid) begin
          state_d = CS_PRELOAD;
          attempts_d = '0;
        end else if (point_q == LAST_POINT) begin
          state_d = CS_APPLY;
        end else begin
          point_d = point_q + 1'b1;
        end
      end

      CS_PRELOAD: begin
        if (!swap_pending) begin
          state_d = CS_LOAD;
          coef_d  = '0;
        end
      end

      // the table answers a cycle after the address, so coefficient k is written at k + 1
      CS_LOAD: begin
        if (coef_q != '0) begin
          for (int beam = 0; beam < NUM_BEAMS; beam++) begin
            if (beam_q == BEAM_W'(beam)) begin
              write_d[beam] = '{
                  write: 1'b1,
                  index: load_index,
                  value: restoring_q ? saved_coef_q[load_index] : preset_coef_i
              };
            end
          end
        end
        coef_d = coef_q + 1'b1;
        if (coef_q == PEQ_TAP_IDX_W'(PEQ_TAPS)) begin
          state_d = CS_SWAP;
        end
      end

      CS_SWAP: begin
        for (int beam = 0; beam < NUM_BEAMS; beam++) begin
          if (beam_q == BEAM_W'(beam)) begin
            swap_d[beam] = '{request: 1'b1, cutoff: restoring_q ? saved_cutoff_q : point_cutoff};
          end
        end
        swapped_d = 1'b1;
        state_d   = CS_SWAP_HOLD;
      end

      CS_SWAP_HOLD: state_d = CS_SWAP_WAIT;

      CS_SWAP_WAIT: begin
        if (!swap_pending) begin
          if (restoring_q) begin
            state_d = CS_IDLE;
            step_d  = CAL_STEP_IDLE;
          end else if (applying_q) begin
            for (int beam = 0; beam < NUM_BEAMS; beam++) begin
              if (beam_q == BEAM_W'(beam)) begin
                result_d[beam] = '{
                    jitter: best_jitter_q,
                    cutoff: point_cutoff,
                    failed_step: CAL_STEP_IDLE,
                    valid: 1'b1,
                    preset: point_preset
                };
              end
            end
            state_d = CS_BEAM;
            beam_d  = beam_q + 1'b1;
          end else begin
            state_d = CS_SETTLE;
          end
        end
      end

      CS_SETTLE: begin
        if (bit_limit_reached) begin
          state_d = CS_MEASURE_START;
        end
      end

      CS_MEASURE_START: begin
        qm_start_d = 1'b1;
        state_d = CS_MEASURE_HOLD;
      end

      CS_MEASURE_HOLD: state_d = CS_MEASURE_WAIT;

      CS_MEASURE_WAIT: begin
        if (qm_status_i.done && !qm_status_i.invalid) begin
          if (!best_valid_q || (qm_jitter_i < best_jitter_q)) begin
            best_valid_d  = 1'b1;
            best_point_d  = point_q;
            best_jitter_d = qm_jitter_i;
          end
          state_d = CS_NEXT;
        end else if (qm_status_i.done || bit_limit_reached) begin
          if (attempts_q < cfg_i.retries) begin
            attempts_d = attempts_q + 1'b1;
            state_d = CS_SETTLE;
          end else begin
            state_d = CS_NEXT;
          end
        end
      end

      CS_NEXT: begin
        if (point_q == LAST_POINT) begin
          state_d = CS_APPLY;
        end else begin
          point_d = point_q + 1'b1;
          state_d = CS_POINT;
        end
      end

      CS_APPLY: begin
        if (best_valid_q) begin
          point_d = best_point_q;
          applying_d = 1'b1;
          state_d = CS_PRELOAD;
        end else begin
          for (int beam = 0; beam < NUM_BEAMS; beam++) begin
            if (beam_q == BEAM_W'(beam)) begin
              failed_d[beam] = 1'b1;
              result_d[beam].failed_step = CAL_STEP_SWEEP;
            end
          end
          state_d = CS_BEAM;
          beam_d  = beam_q + 1'b1;
        end
      end

      default: state_d = CS_IDLE;
    endcase

    // a swap that never completes ends the sweep of this beam, or the restore
    if (((state_q == CS_PRELOAD) || (state_q == CS_SWAP_WAIT)) && swap_pending &&
        cycle_limit_reached) begin
      if (restoring_q) begin
        state_d = CS_IDLE;
        step_d  = CAL_STEP_IDLE;
      end else begin
        for (int beam = 0; beam < NUM_BEAMS; beam++) begin
          if (beam_q == BEAM_W'(beam)) begin
            failed_d[beam] = 1'b1;
            result_d[beam] = '0;
            result_d[beam].failed_step = CAL_STEP_SWEEP;
          end
        end
        state_d = CS_BEAM;
        beam_d  = beam_q + 1'b1;
      end
    end

    if (state_d == CS_BEAM) begin
      swapped_d = 1'b0;
    end

    // a swept beam whose sweep has not ended gets its saved bank back
    if (abort_i && busy && !restoring_q) begin
      if (swapped_q && (state_d != CS_BEAM)) begin
        state_d = CS_PRELOAD;
        restoring_d = 1'b1;
      end else begin
        state_d = CS_IDLE;
        step_d  = CAL_STEP_IDLE;
      end
      swapped_d = swapped_q;
      done_d = 1'b0;
      fail_d = 1'b1;
      write_d = '0;
      swap_d = '0;
      qm_start_d = 1'b0;
    end

    if (state_d == CS_IDLE) begin
      restoring_d = 1'b0;
    end
  end

  assign save_bank = (state_q == CS_PRELOAD) && !swap_pending && !swapped_q && !restoring_q &&
      !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_coef_q   <= '0;
      saved_cutoff_q <= '0;
    end else if (save_bank) begin
      saved_coef_q   <= beam_active_coef;
      saved_cutoff_q <= beam_cutoff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CS_IDLE;
      step_q <= CAL_STEP_IDLE;
      mask_q <= '0;
      sweep_q <= 1'b0;
      done_q <= 1'b0;
      fail_q <= 1'b0;
      failed_q <= '0;
      reached_q <= '0;
      result_q <= '0;
      beam_q <= '0;
      point_q <= '0;
      attempts_q <= '0;
      coef_q <= '0;
      applying_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_point_q <= '0;
      best_jitter_q <= '0;
      write_q <= '0;
      swap_q <= '0;
      qm_start_q <= 1'b0;
      swapped_q <= 1'b0;
      restoring_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q <= step_d;
      mask_q <= mask_d;
      sweep_q <= sweep_d;
      done_q <= done_d;
      fail_q <= fail_d;
      failed_q <= failed_d;
      reached_q <= reached_d;
      result_q <= result_d;
      beam_q <= beam_d;
      point_q <= point_d;
      attempts_q <= attempts_d;
      coef_q <= coef_d;
      applying_q <= applying_d;
      best_valid_q <= best_valid_d;
      best_point_q <= best_point_d;
      best_jitter_q <= best_jitter_d;
      write_q <= write_d;
      swap_q <= swap_d;
      qm_start_q <= qm_start_d;
      swapped_q <= swapped_d;
      restoring_q <= restoring_d;
    end
  end

  // wait counters restart with every state, step or restore
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      bits_q   <= '0;
      cycles_q <= '0;
    end else if ((state_d != state_q) || (step_d != step_q) || (restoring_d != restoring_q)) begin
      phase_q  <= '0;
      bits_q   <= '0;
      cycles_q <= '0;
    end else begin
      if (phase_q == last_phase) begin
        phase_q <= '0;
        bits_q  <= bits_q + 1'b1;
      end else begin
        phase_q <= phase_q + 1'b1;
      end
      if (!cycle_limit_reached) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_phase_q <= '0;
      acq_bits_q  <= '0;
    end else if (state_q != CS_ACQUIRE) begin
      acq_phase_q <= '0;
      acq_bits_q  <= '0;
    end else if (acq_phase_q == last_phase) begin
      acq_phase_q <= '0;
      acq_bits_q  <= acq_bits_q + 1'b1;
    end else begin
      acq_phase_q <= acq_phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_q <= '0;
    end else if (state_q == CS_IDLE) begin
      deadline_q <= ACQ_W'(cfg_i.tmo_gain);
    end else if ((state_q == CS_ACQUIRE) && (step_d != step_q)) begin
      deadline_q <= deadline_q + ACQ_W'(next_step_limit);
    end
  end

  // effective owned fields
  cal_loop_en_t loop_on;

  always_comb begin
    loop_on = '1;
    if (state_q == CS_FLUSH) begin
      loop_on = '0;
    end else if (state_q == CS_ACQUIRE) begin
      loop_on.offset_en = (step_q != CAL_STEP_GAIN);
      loop_on.lms_en = (step_q == CAL_STEP_LMS);
    end
  end

  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_owned
    logic owned;
    assign owned = busy && mask_q[beam];
    assign beam_enable_o[beam] = owned ? (state_q != CS_FLUSH) : beam_enable_i[beam];
    assign loop_en_o[beam] = owned ? loop_on : loop_en_i;
    assign peq_coef_write_o[beam] = busy ? write_q[beam] : peq_coef_write_i[beam];
    assign peq_swap_o[beam] = busy ? swap_q[beam] : peq_swap_i[beam];

    `NRC_ASSERT(a_idle_enable, !busy |-> (beam_enable_o[beam] == beam_enable_i[beam]), clk_i,
                rst_ni)
    `NRC_ASSERT(a_idle_loops, !busy |-> (loop_en_o[beam] == loop_en_i), clk_i, rst_ni)
    `NRC_ASSERT(a_idle_write, !busy |-> (peq_coef_write_o[beam] == peq_coef_write_i[beam]), clk_i,
                rst_ni)
    `NRC_ASSERT(a_idle_swap, !busy |-> (peq_swap_o[beam] == peq_swap_i[beam]), clk_i, rst_ni)
    `NRC_ASSERT(a_write_not_pending,
                (busy && write_q[beam].write) |-> !peq_status_i[beam].swap_pending, clk_i, rst_ni)
  end

  // cancellers stay off through the run and are switched on as it ends, so that no beam learns
  // a neighbour's sweep point
  for (genvar beam = 0; beam < NUM_BEAMS; beam++) begin : g_xtc_owned
    assign xtc_en_o[beam] = busy ? '0 : xtc_en_i[beam];
  end

  assign xtc_set_o = busy && (state_d == CS_IDLE) && done_d;

  assign qm_select_o = ((step_q == CAL_STEP_SWEEP) && beam_in_range) ?
      QM_SELECT_W'(beam_q) : qm_select_i;
  assign qm_start_o = busy ? qm_start_q : qm_start_i;

  assign status_o = '{
          busy: busy,
          done: done_q,
          fail: fail_q,
          step: step_q,
          failed: MAX_BEAMS'(failed_q)
      };
  assign result_o = result_q;

  // status fields the sequencer does not read
  logic unused_status;
  always_comb begin
    unused_status = ^ctrl_i.beam_mask;
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      unused_status = unused_status ^ (^fe_status_i[beam]) ^ (^timing_status_i[beam]) ^
          (^frame_status_i[beam]) ^ (^peq_status_i[beam]);
    end
  end

  logic [NUM_BEAMS-1:0] write_requests;
  logic [NUM_BEAMS-1:0] swap_requests;
  always_comb begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      write_requests[beam] = write_q[beam].write;
      swap_requests[beam]  = swap_q[beam].request;
    end
  end

  `NRC_ASSERT(a_one_write, $onehot0(write_requests), clk_i, rst_ni)
  `NRC_ASSERT(a_one_swap, $onehot0(swap_requests), clk_i, rst_ni)
  `NRC_ASSERT(a_write_or_swap, !((|write_requests) && (|swap_requests)), clk_i, rst_ni)
  `NRC_ASSERT(a_busy_done, !(busy && done_q), clk_i, rst_ni)
  `NRC_ASSERT(a_sweep_step, (step_q == CAL_STEP_SWEEP) |-> (busy && sweep_q), clk_i, rst_ni)
  `NRC_ASSERT(a_restore_in_sweep,
              restoring_q |-> (busy && (step_q == CAL_STEP_SWEEP) && swapped_q), clk_i, rst_ni)
  `NRC_ASSERT(a_bit_wait_bounded,
              ((state_q == CS_SETTLE) || (state_q == CS_MEASURE_WAIT)) |-> (bits_q <= bit_limit),
              clk_i, rst_ni)
  `NRC_ASSERT(a_fail_at_phase_or_lms,
              ((state_q == CS_ACQUIRE) && (failed_d != failed_q)) |-> (step_q >= CAL_STEP_PHASE),
              clk_i, rst_ni)
  `NRC_ASSERT(a_step_deadline, (state_q == CS_ACQUIRE) |-> (acq_bits_q <= deadline_q), clk_i,
              rst_ni)
  `NRC_ASSERT(a_preload_bounded, $rose(state_q == CS_PRELOAD)
                                 |-> ##[1:CAL_SWAP_TIMEOUT+1] (state_q != CS_PRELOAD), clk_i,
              rst_ni)
  `NRC_ASSERT(a_swap_wait_bounded, $rose(state_q == CS_SWAP_WAIT)
                                   |-> ##[1:CAL_SWAP_TIMEOUT+1] (state_q != CS_SWAP_WAIT), clk_i,
              rst_ni)
  `NRC_ASSERT(a_start_not_pending, (busy && qm_start_q) |-> !swap_pending, clk_i, rst_ni)
  `NRC_ASSERT(a_monitor_started, ((state_q == CS_MEASURE_HOLD) && !abort_i) |=> qm_status_i.busy,
              clk_i, rst_ni)
  `NRC_ASSERT(a_owned_beams_held, (busy && $past(busy)) |-> (mask_q == $past(mask_q)), clk_i,
              rst_ni)
  `NRC_ASSERT(a_xtc_set_ends_run, xtc_set_o |=> !busy && done_q, clk_i, rst_ni)
  `NRC_ASSERT(a_xtc_set_not_aborted, xtc_set_o |-> !abort_i, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_command_known, {start_i, abort_i}, clk_i, rst_ni)
  `NRC_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
