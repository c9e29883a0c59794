`timescale 1ns / 1ps
module tb_calseq;
  import nrc_pkg::*;
  import nrc_shared_pkg::*;

  localparam int NB = 2;
  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic start = 0, abort = 0;
  cal_ctrl_t ctrl = '0;
  cal_cfg_t  cfg;
  osr_mode_e mode = MODE_4X;
  logic [NB-1:0] beam_en_reg = 2'b01, beam_en;
  cal_loop_en_t loop_reg = '{gain_en: 1, offset_en: 1, timing_en: 1, fd_en: 0, lms_en: 1};
  cal_loop_en_t [NB-1:0] loop_en;
  peq_coef_write_t [NB-1:0] wr_reg = '0, wr;
  peq_swap_t [NB-1:0] swap_reg = '0, swap;
  logic [2:0] sel_reg = 3'd1, sel;
  logic qm_start_reg = 0, qm_start;
  qm_status_t qm_status = '0;
  logic [15:0] qm_jitter = 0;

  // the real monitor, fed with synthetic phase errors, replaces the fake one on request
  bit use_real_monitor = 0;
  qm_status_t real_status;
  logic [15:0] real_jitter;
  qm_status_t monitor_status;
  logic [15:0] monitor_jitter;
  phase_error_t [NB-1:0] phase_error = '0;
  logic [NB-1:0] defect = '0;
  logic [23:0] unused_hist;
  logic [31:0] unused_bits, unused_errors, unused_events;

  assign monitor_status = use_real_monitor ? real_status : qm_status;
  assign monitor_jitter = use_real_monitor ? real_jitter : qm_jitter;

  nrc_qmon #(
      .NUM_BEAMS(NB)
  ) u_monitor (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(qm_start),
      .select_i(sel),
      .window_shift_i(4'd8),
      .pattern_en_i(1'b0),
      .sync_len_i(6'd32),
      .min_run3_i(1'b1),
      .phase_error_i(phase_error),
      .eq_sample_i('0),
      .beat_i('0),
      .defect_i(defect),
      .hist_bin_i(6'd0),
      .status_o(real_status),
      .jitter_o(real_jitter),
      .hist_count_o(unused_hist),
      .bits_o(unused_bits),
      .bit_errors_o(unused_errors),
      .error_events_o(unused_events)
  );
  fe_status_t [NB-1:0] fe_st = '0;
  timing_status_t [NB-1:0] tim_st = '0;
  frame_status_t [NB-1:0] frm_st = '0;
  peq_status_t [NB-1:0] peq_st = '0;
  logic [2:0] preset_index;
  logic [5:0] coef_index;
  peq_coef_t preset_coef;
  logic [3:0] preset_cutoff;
  cal_status_t status;
  cal_result_t [NB-1:0] result;
  cal_xtc_en_t [NB-1:0] xtc_reg = '0, xtc_en;
  logic xtc_set;

  // preset table, loaded through its register port
  logic tw = 0;
  logic [2:0] tp = 0;
  logic [5:0] tword = 0;
  logic [9:0] twd = 0;
  logic tmapped;
  logic [9:0] trd;
  nrc_preset_table u_table (
      .clk_i(clk),
      .rst_ni(rst_n),
      .write_i(tw),
      .preset_i(tp),
      .word_i(tword),
      .wdata_i(twd),
      .mapped_o(tmapped),
      .rdata_o(trd),
      .cal_preset_i(preset_index),
      .cal_index_i(coef_index),
      .cal_coef_o(preset_coef),
      .cal_cutoff_o(preset_cutoff)
  );

  nrc_calseq #(
      .NUM_BEAMS(NB)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .abort_i(abort),
      .ctrl_i(ctrl),
      .cfg_i(cfg),
      .mode_i(mode),
      .beam_enable_i(beam_en_reg),
      .beam_enable_o(beam_en),
      .loop_en_i(loop_reg),
      .loop_en_o(loop_en),
      .peq_coef_write_i(wr_reg),
      .peq_coef_write_o(wr),
      .peq_swap_i(swap_reg),
      .peq_swap_o(swap),
      .qm_select_i(sel_reg),
      .qm_select_o(sel),
      .qm_start_i(qm_start_reg),
      .qm_start_o(qm_start),
      .xtc_en_i(xtc_reg),
      .xtc_en_o(xtc_en),
      .xtc_set_o(xtc_set),
      .qm_status_i(monitor_status),
      .qm_jitter_i(monitor_jitter),
      .fe_status_i(fe_st),
      .timing_status_i(tim_st),
      .frame_status_i(frm_st),
      .peq_status_i(peq_st),
      .peq_active_coef_i(active_bank),
      .preset_index_o(preset_index),
      .coef_index_o(coef_index),
      .preset_coef_i(preset_coef),
      .preset_cutoff_i(preset_cutoff),
      .status_o(status),
      .result_o(result)
  );

  int failures = 0;
  task automatic check(string what, longint got, longint exp);
    if (got != exp) begin
      $error("%s: got %0d expected %0d", what, got, exp);
      failures++;
    end

  endtask

  // fake beams: lock after a delay from the enable, never when the delay is negative
  int gain_delay[NB], offset_delay[NB], freq_delay[NB], phase_delay[NB], sync_delay[NB];
  int gain_t[NB], offset_t[NB], freq_t[NB], phase_t[NB], sync_t[NB];
  int gain_rise[NB], offset_rise[NB], timing_rise[NB], fd_rise[NB], lms_rise[NB];
  logic [9:0] shadow[NB][33];
  peq_coef_t [NB-1:0][32:0] active_bank = '0;
  int active_id[NB], active_cutoff[NB], pending_left[NB];
  int swap_cycles[NB];
  int writes_while_pending = 0;

  always @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      if (!beam_en[b] || !loop_en[b].gain_en) gain_t[b] <= 0;
      else gain_t[b] <= gain_t[b] + 1;
      if (!beam_en[b] || !loop_en[b].offset_en) offset_t[b] <= 0;
      else offset_t[b] <= offset_t[b] + 1;
      if (!beam_en[b] || !loop_en[b].fd_en) freq_t[b] <= 0;
      else freq_t[b] <= freq_t[b] + 1;
      if (!tim_st[b].freq_lock) phase_t[b] <= 0;
      else phase_t[b] <= phase_t[b] + 1;
      if (!tim_st[b].phase_lock) sync_t[b] <= 0;
      else sync_t[b] <= sync_t[b] + 1;
      fe_st[b].gain_lock <= gain_delay[b] >= 0 && gain_t[b] >= gain_delay[b] && beam_en[b] && loop_en[b].gain_en;
      fe_st[b].offset_lock <= offset_delay[b] >= 0 && offset_t[b] >= offset_delay[b] && beam_en[b] && loop_en[b].offset_en;
      tim_st[b].freq_lock <= freq_delay[b] >= 0 && freq_t[b] >= freq_delay[b] && beam_en[b] && loop_en[b].fd_en;
      tim_st[b].phase_lock <= phase_delay[b] >= 0 && phase_t[b] >= phase_delay[b] && tim_st[b].freq_lock;
      frm_st[b].state <= (sync_delay[b] >= 0 && sync_t[b] >= sync_delay[b] && tim_st[b].phase_lock) ? SYNC_LOCKED : SYNC_SEARCH;
      // first rise of each enable in the run
      if (loop_en[b].gain_en && beam_en[b] && gain_rise[b] < 0) gain_rise[b] <= cycle;
      if (loop_en[b].offset_en && beam_en[b] && offset_rise[b] < 0) offset_rise[b] <= cycle;
      if (loop_en[b].timing_en && beam_en[b] && timing_rise[b] < 0) timing_rise[b] <= cycle;
      if (loop_en[b].fd_en && beam_en[b] && fd_rise[b] < 0) fd_rise[b] <= cycle;
      if (loop_en[b].lms_en && beam_en[b] && lms_rise[b] < 0) lms_rise[b] <= cycle;
      // pre-equalizer bank model
      if (wr[b].write) begin
        if (peq_st[b].swap_pending) writes_while_pending++;
        else shadow[b][wr[b].index] <= wr[b].value;
      end
      if (pending_left[b] > 0) begin
        pending_left[b] <= pending_left[b] - 1;
        if (pending_left[b] == 1) begin
          peq_st[b].swap_pending <= 0;
          active_id[b] <= int'(shadow[b][1]);
          for (int k = 0; k < 33; k++) active_bank[b][k] <= shadow[b][k];
        end
      end else if (swap[b].request) begin
        active_cutoff[b] <= int'(swap[b].cutoff);
        peq_st[b].cutoff <= swap[b].cutoff;
        if (int'(swap[b].cutoff) != active_cutoff[b]) begin
          pending_left[b] <= swap_cycles[b];
          peq_st[b].swap_pending <= 1;
        end else begin
          active_id[b] <= int'(shadow[b][1]);
          for (int k = 0; k < 33; k++) active_bank[b][k] <= shadow[b][k];
        end
      end
    end
  end

  // fake monitor: jitter from a table of (beam, preset, cutoff), done after a delay
  int jit_table[NB][8][16];
  int invalid_left[NB][8][16];
  int never_done[NB][8][16];
  int qm_starts = 0, qm_wait = -1;
  int started_beam, started_id, started_cutoff;
  int select_errors = 0;
  always @(posedge clk) begin
    if (qm_start) begin
      qm_starts++;
      qm_status <= '{busy: 1, done: 0, invalid: 0};
      qm_wait   <= 40;
      started_beam = int'(sel);
      started_id = active_id[started_beam];
      started_cutoff = active_cutoff[started_beam];
      if (peq_st[started_beam].swap_pending) select_errors++;
    end else if (qm_wait > 0) qm_wait <= qm_wait - 1;
    else if (qm_wait == 0) begin
      qm_wait <= -1;
      if (never_done[started_beam][started_id][started_cutoff] == 0) begin
        qm_status.busy <= 0;
        qm_status.done <= 1;
        qm_jitter <= 16'(jit_table[started_beam][started_id][started_cutoff]);
        if (invalid_left[started_beam][started_id][started_cutoff] > 0) begin
          qm_status.invalid <= 1;
          invalid_left[started_beam][started_id][started_cutoff]--;
        end
      end
    end
  end

  task automatic reset_beams();
    for (int b = 0; b < NB; b++) begin
      gain_rise[b] = -1;
      offset_rise[b] = -1;
      timing_rise[b] = -1;
      fd_rise[b] = -1;
      lms_rise[b] = -1;
    end
  endtask

  task automatic run(logic acquire, logic sweep, logic [7:0] mask);
    ctrl = '{acquire: acquire, sweep: sweep, beam_mask: mask};
    @(negedge clk) start = 1;
    @(negedge clk) start = 0;
    reset_beams();
  endtask

  int step_enter[8];
  logic [2:0] last_step = 0;
  always @(posedge clk) begin
    if (status.step != last_step) step_enter[status.step] <= cycle;
    last_step <= status.step;
  end

  // reference of the sweep choice
  task automatic ref_best(int b, logic [7:0] pmask, logic [15:0] cmask, int retries,
                          output int best_p, output int best_c, output int best_j,
                          output int starts);
    best_j = -1;
    starts = 0;
    for (int p = 0; p < 8; p++) begin
      for (int c = 0; c < 16; c++) begin
        int cut, inv;
        if (!pmask[p]) continue;
        if (cmask == 0 && c != 0) continue;
        if (cmask != 0 && !cmask[c]) continue;
        cut = (cmask == 0) ? p : c;
        inv = invalid_left[b][p][cut];
        if (never_done[b][p][cut] != 0) begin
          starts += retries + 1;
          continue;
        end
        if (inv > retries) begin
          starts += retries + 1;
          continue;
        end
        starts += inv + 1;
        if (best_j < 0 || jit_table[b][p][cut] < best_j) begin
          best_j = jit_table[b][p][cut];
          best_p = p;
          best_c = cut;
        end
      end
    end
  endtask

  // presets: coefficient 1 names the preset, cutoff code p
  task automatic load_presets();
    for (int p = 0; p < 8; p++) begin
      for (int k = 0; k < 37; k++) begin
        if (k > 32 && k != 36) continue;
        @(negedge clk) tw = 1;
        tp = 3'(p);
        tword = 6'(k);
        twd = (k == 36) ? 10'(p) : (k == 1) ? 10'(p) : 10'(p * 40 + k);
      end
    end
    @(negedge clk) tw = 0;
  endtask

  int bp, bc, bj, bs;
  string test;
  int seed;
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "acquire";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '{
        tmo_gain: 16'd50,
        tmo_offset: 16'd40,
        tmo_freq: 16'd60,
        tmo_phase: 16'd30,
        tmo_lms: 16'd100,
        tmo_measure: 16'd60,
        settle: 16'd5,
        preset_mask: 8'h01,
        cutoff_mask: 16'h0,
        retries: 4'd2
    };
    for (int b = 0; b < NB; b++) begin
      active_id[b] = 0;
      active_cutoff[b] = 8;
      pending_left[b] = 0;
      swap_cycles[b] = 10;
      for (int k = 0; k < 33; k++) shadow[b][k] = 0;
      gain_delay[b]   = 30;
      offset_delay[b] = 20;
      freq_delay[b]   = 70;
      phase_delay[b]  = 25;
      sync_delay[b]   = 60;
    end
    foreach (jit_table[b, p, c]) begin
      jit_table[b][p][c] = 1000 + ((b * 37 + p * 11 + c * 7) % 53) * 13;
      invalid_left[b][p][c] = 0;
      never_done[b][p][c] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1;
    load_presets();

    case (test)
      "acquire": begin
        // idle: owned fields pass through
        @(negedge clk);
        check("idle beam enable", beam_en, beam_en_reg);
        check("idle select", sel, sel_reg);

        // acquisition on two beams, beam 1 never reaches phase lock
        phase_delay[1] = -1;
        run(1, 0, 8'h03);
        wait (status.done || !status.busy);
        @(negedge clk);
        check("acq done", status.done, 1);
        check("acq fail", status.fail, 1);
        check("acq failed beams", status.failed, 2);
        check("beam 1 failed step", result[1].failed_step, 4);
        check("beam 0 failed step", result[0].failed_step, 0);
        check("fd with gain", fd_rise[0], gain_rise[0]);
        check("timing with gain", timing_rise[0], gain_rise[0]);
        check("offset after gain lock", offset_rise[0] > gain_rise[0], 1);
        check("lms after offset", lms_rise[0] > offset_rise[0], 1);
        check("phase step end (4x, limits 50 + 40 + 60 + 30 bits)", step_enter[5] - step_enter[1],
              4 + 2 * 180 + 1);
        check("returns to register enable", beam_en, beam_en_reg);
        phase_delay[1] = 25;

      end
      "sweep_presets": begin
        // sweep only, presets 0, 1, 3, 6 at their own cutoff, one beam, ties
        cfg.preset_mask = 8'b0100_1011;
        cfg.cutoff_mask = 16'h0;
        jit_table[0][1][1] = 500;
        jit_table[0][3][3] = 500;
        invalid_left[0][3][3] = 1;
        jit_table[0][6][6] = 400;
        invalid_left[0][6][6] = 3;
        ref_best(0, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
        qm_starts = 0;
        run(0, 1, 8'h01);
        wait (!status.busy);
        @(negedge clk);
        check("sweep valid", result[0].valid, 1);
        check("sweep preset", result[0].preset, bp);
        check("sweep cutoff", result[0].cutoff, bc);
        check("sweep jitter", result[0].jitter, bj);
        check("monitor starts with retries", qm_starts, bs);
        check("applied preset", active_id[0], bp);
        check("applied cutoff", active_cutoff[0], bc);

      end
      "sweep_grid": begin
        // acquisition and a sweep of cutoff codes on both beams, timeouts on beam 1
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0110;
        for (int p = 0; p < 8; p++) for (int c = 0; c < 16; c++) never_done[1][p][c] = 1;
        never_done[1][2][8]   = 0;
        invalid_left[0][2][4] = 2;
        run(1, 1, 8'h03);
        wait (!status.busy);
        @(negedge clk);
        for (int b = 0; b < NB; b++) begin
          ref_best(b, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
          check($sformatf("grid beam %0d preset", b), result[b].preset, bp);
          check($sformatf("grid beam %0d cutoff", b), result[b].cutoff, bc);
          check($sformatf("grid beam %0d jitter", b), result[b].jitter, bj);
          check($sformatf("grid beam %0d applied", b), active_id[b] * 16 + active_cutoff[b],
                bp * 16 + bc);
        end
        check("grid fail", status.fail, 0);

      end
      "no_valid_point": begin
        // no valid point: beam fails in the sweep
        for (int p = 0; p < 8; p++) for (int c = 0; c < 16; c++) never_done[1][p][c] = 1;
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0110;
        run(0, 1, 8'h02);
        wait (!status.busy);
        @(negedge clk);
        check("no point valid", result[1].valid, 0);
        check("no point failed step", result[1].failed_step, 6);
        check("no point fail", status.fail, 1);

      end
      "abort": begin
        // abort in the middle of a load
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0110;
        run(0, 1, 8'h02);
        wait (status.busy && wr[1].write && wr[1].index == 10);
        @(negedge clk) abort = 1;
        @(negedge clk) abort = 0;
        check("abort busy", status.busy, 0);
        check("abort fail", status.fail, 1);
        check("abort done", status.done, 0);
        check("abort enable", beam_en, beam_en_reg);
        check("abort loops", loop_en[1], loop_reg);
        check("abort select", sel, sel_reg);
        repeat (50) @(negedge clk);
        check("no write after abort", wr[1].write, 0);

      end
      "abort_restore": begin
        // abort in the second load of beam 1: the bank and code from before the sweep return
        int writes = 0;
        int starts_at_abort;
        int abort_cycle;
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0110;
        for (int k = 0; k < 33; k++) active_bank[1][k] = 10'(300 + k);
        active_cutoff[1] = 5;
        peq_st[1].cutoff = 4'd5;
        run(0, 1, 8'h02);
        wait (qm_starts == 1);
        wait (wr[1].write && wr[1].index == 6);
        @(negedge clk) abort = 1;
        abort_cycle = cycle;
        starts_at_abort = qm_starts;
        fork
          begin
            @(posedge clk);
            do begin
              @(posedge clk);
              if (wr[1].write) begin
                check("restore index", wr[1].index, writes);
                check("restore coefficient", wr[1].value, 10'(300 + writes));
                writes++;
              end
            end while (status.busy);
          end
        join_none
        @(negedge clk) abort = 0;
        check("restore busy", status.busy, 1);
        check("restore fail", status.fail, 1);
        check("restore done", status.done, 0);
        check("restore step", status.step, 6);
        check("restore write dropped", wr[1].write, 0);

        // a second abort does not cut the restore short
        repeat (3) @(negedge clk);
        abort = 1;
        @(negedge clk) abort = 0;
        check("abort during restore", status.busy, 1);
        while (status.busy) begin
          check("restore enable", beam_en[1], 1);
          @(negedge clk);
        end
        check("restore writes", writes, 33);
        check("restore length", cycle - abort_cycle < 64, 1);
        check("no start after abort", qm_starts, starts_at_abort);
        repeat (20) @(negedge clk);
        for (int k = 0; k < 33; k++)
        check($sformatf("restored active %0d", k), active_bank[1][k], 300 + k);
        check("restored cutoff", active_cutoff[1], 5);
        check("restored result", result[1].valid, 0);
        check("after restore enable", beam_en, beam_en_reg);
        check("after restore select", sel, sel_reg);

      end
      "mode_8x": begin
        // 8x waits are four cycles per bit
        mode = MODE_8X;
        cfg.tmo_gain = 16'd20;
        gain_delay[0] = -1;
        run(1, 0, 8'h01);
        wait (!status.busy);
        check("gain step length (8x, 20 bits)", step_enter[2] - step_enter[1], 4 + 4 * 20 + 1);
        // the offset lock of step 2 passes the gain step as well
        check("no gain lock, passed with the offset lock", result[0].failed_step, 0);
        check("no gain lock, run passes", status.fail, 0);

      end
      "late_lock": begin
        // frequency lock after the frequency step, phase lock before the end of the phase step
        int failed_in_phase_step;
        freq_delay[0] = 2 * 150 + 10;
        run(1, 0, 8'h01);
        wait (!status.busy);
        @(negedge clk);
        check("late frequency lock, failed step", result[0].failed_step, 0);
        check("late frequency lock, run passes", status.fail, 0);
        check("frequency step at its limit", step_enter[4] - step_enter[1], 4 + 2 * 150 + 1);
        check("phase step ends at phase lock", step_enter[5] - step_enter[1] < 4 + 2 * 180 + 1, 1);

        // a beam that never locks fails with step 1 at the end of the phase step
        gain_delay[1]   = -1;
        offset_delay[1] = -1;
        freq_delay[1]   = -1;
        run(1, 0, 8'h03);
        failed_in_phase_step = -1;
        while (status.busy) begin
          if (status.step == CAL_STEP_PHASE && failed_in_phase_step < 0)
            failed_in_phase_step = status.failed;
          @(negedge clk);
        end
        check("no failure before the phase step ends", failed_in_phase_step, 0);
        check("silent beam failed", status.failed, 2);
        check("silent beam failed step", result[1].failed_step, 1);
        check("late beam failed step", result[0].failed_step, 0);
        check("phase step at its limit", step_enter[5] - step_enter[1], 4 + 2 * 180 + 1);

      end
      "empty_mask": begin
        // flush, five steps of one cycle and the beam scan
        for (int sweep = 0; sweep < 2; sweep++) begin
          int busy_cycles;
          @(negedge clk) start = 1;
          ctrl = '{acquire: 1, sweep: 1'(sweep), beam_mask: 8'h00};
          @(negedge clk) start = 0;
          busy_cycles = 0;
          while (status.busy) begin
            busy_cycles++;
            @(negedge clk);
          end
          check($sformatf("busy cycles of an empty run, sweep %0d", sweep), busy_cycles,
                10 + sweep * NB);
          check("empty run done", status.done, 1);
        end
        @(negedge clk) start = 1;
        ctrl = '{acquire: 0, sweep: 0, beam_mask: 8'h03};
        @(negedge clk) start = 0;
        check("busy in the cycle after a start with nothing to do", status.busy, 1);
        @(negedge clk);
        check("idle in the second cycle", status.busy, 0);
      end
      "step_readout": begin
        // step of every busy cycle, empty mask: flush, five steps and the beam scan
        int expected[4][$] = '{
            '{1, 1, 1, 1, 1, 2, 3, 4, 5, 5},
            '{1, 1, 1, 1, 1, 2, 3, 4, 5, 6, 6, 6},
            '{0},
            '{6, 6, 6}
        };
        for (int run_kind = 0; run_kind < 4; run_kind++) begin
          int seen[$];
          seen.delete();
          @(negedge clk) start = 1;
          ctrl = '{acquire: run_kind < 2, sweep: 1'(run_kind % 2), beam_mask: 8'h00};
          @(negedge clk) start = 0;
          while (status.busy) begin
            seen.push_back(int'(status.step));
            @(negedge clk);
          end
          check($sformatf("busy cycles, run %0d", run_kind), seen.size(),
                expected[run_kind].size());
          foreach (seen[k])
          if (k < expected[run_kind].size())
            check($sformatf("step in busy cycle %0d, run %0d", k + 1, run_kind), seen[k],
                  expected[run_kind][k]);
          check($sformatf("step when idle, run %0d", run_kind), status.step, 0);
        end

        // acquisition without sweep on a locking beam never reads 6
        begin
          int last;
          last = 0;
          run(1, 0, 8'h01);
          while (status.busy) begin
            if (status.step == CAL_STEP_SWEEP) check("step 6 without sweep", status.step, last);
            if (int'(status.step) < last) check("step went back", status.step, last);
            last = int'(status.step);
            @(negedge clk);
          end
          check("last step of an acquisition without sweep", last, 5);
          check("acquisition without sweep passes", status.fail, 0);
        end
      end
      "with_monitor": begin
        // noise grows with the distance from preset 5 and cutoff 9
        int sigma_of[NB][8][16];
        int chosen_sigma;
        int defect_clock = 0;
        use_real_monitor = 1;
        cfg.preset_mask  = 8'b0110_0110;
        cfg.cutoff_mask  = 16'h0300;
        cfg.tmo_measure  = 16'd2000;
        foreach (sigma_of[b, p, c]) begin
          sigma_of[b][p][c] = 30 + 40 * ((p > 5) ? p - 5 : 5 - p) + 25 * ((c > 9) ? c - 9 : 9 - c);
        end
        fork
          forever begin
            @(negedge clk);
            for (int b = 0; b < NB; b++) begin
              phase_error[b].valid = (cycle % 3 == b);
              phase_error[b].error =
                  12'($dist_normal(seed, 0, sigma_of[b][active_id[b]][active_cutoff[b]]));
            end
            // one short defect on beam 1 during its first measurement of preset 5 at cutoff 9
            if ((active_id[1] == 5) && (active_cutoff[1] == 9) && real_status.busy && (sel == 1))
              defect_clock++;
            defect[1] = (defect_clock >= 100) && (defect_clock < 105);
          end
        join_none
        qm_starts = 0;
        run(1, 1, 8'h03);
        wait (!status.busy);
        @(negedge clk);
        for (int b = 0; b < NB; b++) begin
          check($sformatf("monitor beam %0d valid", b), result[b].valid, 1);
          check($sformatf("monitor beam %0d preset", b), result[b].preset, 5);
          check($sformatf("monitor beam %0d cutoff", b), result[b].cutoff, 9);
          // 256 crossings give the rms within a few percent
          chosen_sigma = sigma_of[b][5][9];
          if (result[b].jitter < chosen_sigma * 25 / 2 * 8 / 10 ||
              result[b].jitter > chosen_sigma * 25 / 2 * 12 / 10) begin
            $error("beam %0d jitter %0d far from sigma %0d", b, result[b].jitter, chosen_sigma);
            failures++;
          end
        end
        // eight points per beam and one retry after the defect
        check("monitor starts", qm_starts, 2 * 8 + 1);
        disable fork;
      end
      "reset_traffic": begin
        // core reset in the middle of a sweep
        cfg.preset_mask = 8'b0000_0011;
        run(1, 1, 8'h03);
        wait (status.step == CAL_STEP_SWEEP && qm_status.busy);
        @(negedge clk) rst_n = 0;
        @(negedge clk);
        check("busy in reset", status.busy, 0);
        check("results in reset", result, 0);
        rst_n = 1;
        @(negedge clk);
        check("enable after reset", beam_en, beam_en_reg);
        check("select after reset", sel, sel_reg);
        for (int b = 0; b < NB; b++) begin
          pending_left[b] = 0;
          peq_st[b].swap_pending = 0;
        end
        load_presets();
        run(0, 1, 8'h01);
        wait (!status.busy);
        @(negedge clk);
        ref_best(0, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
        check("sweep after reset preset", result[0].preset, bp);
        check("sweep after reset jitter", result[0].jitter, bj);
      end
      "swap_timeout": begin
        // beam 0 never finishes its first sweep swap, beam 1 sweeps as usual
        int request_cycle = -1;
        int failed_cycle = -1;
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0;
        swap_cycles[0]  = 1000;
        run(0, 1, 8'h03);
        while (status.busy) begin
          if (swap[0].request && request_cycle < 0) request_cycle = cycle;
          if (result[0].failed_step == CAL_STEP_SWEEP && failed_cycle < 0) failed_cycle = cycle;
          @(negedge clk);
        end
        @(negedge clk);
        check("timed out beam failed step", result[0].failed_step, 6);
        check("timed out beam valid", result[0].valid, 0);
        check("timed out beam jitter", result[0].jitter, 0);
        check("failed beams", status.failed, 1);
        check("run fail", status.fail, 1);
        check("run done", status.done, 1);
        check("failure 129 cycles after the request", failed_cycle - request_cycle, 129);
        ref_best(1, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
        check("next beam preset", result[1].preset, bp);
        check("next beam jitter", result[1].jitter, bj);
        check("next beam valid", result[1].valid, 1);

      end
      "restore_timeout": begin
        // the swap of a restore never finishes, so the restore ends at the swap wait limit
        int request_cycle = -1;
        int idle_cycle = -1;
        cfg.preset_mask  = 8'b0000_0110;
        cfg.cutoff_mask  = 16'h0110;
        active_cutoff[1] = 5;
        peq_st[1].cutoff = 4'd5;
        run(0, 1, 8'h02);
        wait (qm_starts == 1);
        wait (wr[1].write && wr[1].index == 6);
        @(negedge clk) abort = 1;
        swap_cycles[1] = 1000;
        @(negedge clk) abort = 0;
        check("restore busy", status.busy, 1);
        while (status.busy) begin
          if (swap[1].request && request_cycle < 0) request_cycle = cycle;
          @(negedge clk);
        end
        idle_cycle = cycle;
        check("restore swap requested", request_cycle >= 0, 1);
        check("restore ends 129 cycles after its request", idle_cycle - request_cycle, 129);
        check("restore still pending at the end", peq_st[1].swap_pending, 1);
        check("timed out restore fail", status.fail, 1);
        check("timed out restore done", status.done, 0);
        check("timed out restore result", result[1].valid, 0);
        check("enable after the restore", beam_en, beam_en_reg);
        check("select after the restore", sel, sel_reg);
        repeat (20) begin
          @(negedge clk);
          check("no write after the restore", wr[1].write, 0);
          check("no swap after the restore", swap[1].request, 0);
        end

      end
      "sweep_edges": begin
        // the last point of the grid alone, measured and applied
        int pending_fall = -1;
        int first_write = -1;
        int start_cycle;
        cfg.preset_mask = 8'h80;
        cfg.cutoff_mask = 16'h8000;
        ref_best(0, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
        run(0, 1, 8'h01);
        wait (!status.busy);
        @(negedge clk);
        check("last point valid", result[0].valid, 1);
        check("last point preset", result[0].preset, 7);
        check("last point cutoff", result[0].cutoff, 15);
        check("last point jitter", result[0].jitter, bj);
        check("last point applied", active_id[0] * 16 + active_cutoff[0], 7 * 16 + 15);

        // a register swap still pending at the start holds back the first load
        cfg.preset_mask = 8'b0000_0110;
        cfg.cutoff_mask = 16'h0;
        swap_cycles[0]  = 60;
        @(negedge clk) swap_reg[0] = '{request: 1'b1, cutoff: 4'd11};
        @(negedge clk) swap_reg[0] = '0;
        start_cycle = cycle;
        run(0, 1, 8'h01);
        while (status.busy) begin
          if (!peq_st[0].swap_pending && pending_fall < 0) pending_fall = cycle;
          if (wr[0].write && first_write < 0) first_write = cycle;
          @(negedge clk);
        end
        @(negedge clk);
        check("register swap pending at the start", pending_fall - start_cycle > 50, 1);
        check("first load after the register swap", first_write > pending_fall, 1);
        ref_best(0, cfg.preset_mask, cfg.cutoff_mask, 2, bp, bc, bj, bs);
        check("sweep after the wait, preset", result[0].preset, bp);
        check("sweep after the wait, jitter", result[0].jitter, bj);

        // one that outlasts the limit fails the beam before any load
        swap_cycles[0] = 1000;
        first_write = -1;
        @(negedge clk) swap_reg[0] = '{request: 1'b1, cutoff: 4'd12};
        @(negedge clk) swap_reg[0] = '0;
        run(0, 1, 8'h01);
        while (status.busy) begin
          if (wr[0].write && first_write < 0) first_write = cycle;
          @(negedge clk);
        end
        @(negedge clk);
        check("no load behind a stuck swap", first_write, -1);
        check("stuck swap failed step", result[0].failed_step, 6);
        check("stuck swap fail", status.fail, 1);

      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    check("writes while pending", writes_while_pending, 0);
    check("canceller enable errors", xtc_errors, 0);
    if (test == "acquire") check("canceller sets after one run", xtc_sets, 1);
    if (test == "abort") check("canceller sets after an abort", xtc_sets, 0);
    check("monitor start while pending", select_errors, 0);
    if (failures != 0) $fatal(1, "TEST FAILED with %0d errors", failures);
    $display("TEST PASSED");
    $finish;
  end

  // canceller enables: held at 0 while busy, passed through while idle, and set once in the
  // last busy cycle of a run that ends done and not aborted
  int xtc_sets = 0;
  int xtc_errors = 0;
  bit busy_before = 0;
  bit set_before = 0;

  always @(negedge clk) xtc_reg <= cal_xtc_en_t'($urandom);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NB; b++) begin
        if (xtc_en[b] !== (status.busy ? 2'b00 : xtc_reg[b])) begin
          $error("cycle %0d: beam %0d canceller enables %b, busy %b, registers %b", cycle, b,
                 xtc_en[b], status.busy, xtc_reg[b]);
          xtc_errors++;
        end
      end
      if (xtc_set === 1'b1 && !status.busy) begin
        $error("cycle %0d: canceller set while idle", cycle);
        xtc_errors++;
      end
      if (busy_before && !status.busy && (set_before != status.done)) begin
        $error("cycle %0d: run ended with done %b and canceller set %b", cycle, status.done,
               set_before);
        xtc_errors++;
      end
      if (set_before && status.busy) begin
        $error("cycle %0d: still busy after the canceller set", cycle);
        xtc_errors++;
      end
      if (xtc_set === 1'b1) xtc_sets++;
      busy_before = status.busy;
      set_before  = (xtc_set === 1'b1);
    end else begin
      busy_before = 0;
      set_before  = 0;
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 200000) $fatal(1, "watchdog: test ran past 200000 cycles");
  end
endmodule
