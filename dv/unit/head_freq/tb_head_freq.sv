`timescale 1ns / 1ps
module tb_head_freq;
  import nrc_pkg::*;
  import nrc_timing_pkg::*;

  localparam int NB = 4;
  localparam int FRAME_STROBES = 512;
  localparam longint PULL_IN_LIMIT = longint'(PULL_IN_RANGE) << ACC_FRAC;

  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  int cycle = 0;

  hf_cfg_t cfg;
  logic [FRAME_BEATS_W-1:0] frame_beats;
  hf_beam_t [NB-1:0] beam;
  hf_frame_t [NB-1:0] frame;
  hf_aid_t [NB-1:0] aid;
  hf_status_t status;

  nrc_head_freq #(
      .NUM_BEAMS(NB)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .frame_beats_i(frame_beats),
      .beam_i       (beam),
      .frame_i      (frame),
      .aid_o        (aid),
      .status_o     (status)
  );

  // settings
  string test;
  int unsigned seed;
  int cycles;
  int hold_rate;
  int lost_rate;
  int aid_off_rate;
  int good_rate;
  int failures = 0;

  task automatic fail(input string what);
    failures++;
    if (failures <= 20) $display("[%0d] ERROR: %s", cycle, what);
  endtask

  // port-level model of each timing loop
  loop_state_e state[NB];
  longint acc[NB];
  longint rate[NB];
  longint head_rate;
  bit held[NB];
  int hold_left[NB];
  bit enabled[NB];
  int off_left[NB];
  bit return_pending[NB];
  bit at_window_edge[NB];
  int window_count[NB];
  int state_age[NB];
  int strobe_count[NB];
  bit strobe_phase[NB];

  function automatic longint clip(input longint value, input longint low, input longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int chance(input int one_in);
    return one_in > 0 && ($urandom % one_in) == 0;
  endfunction

  task automatic drive_beam(input int b);
    hf_beam_t out;
    hf_frame_t events;
    bit aided;
    longint step;
    out = '0;
    events = '0;
    aided = aid[b].aid && aid[b].valid;

    // enable and hold spans
    if (!enabled[b]) begin
      if (--off_left[b] <= 0) enabled[b] = 1;
    end else if (chance(40000)) begin
      enabled[b]  = 0;
      off_left[b] = 50 + $urandom % 400;
    end
    if (held[b]) begin
      if (--hold_left[b] <= 0) held[b] = 0;
    end else if (chance(hold_rate)) begin
      held[b] = 1;
      hold_left[b] = 20 + $urandom % 3000;
    end

    // loop orders, none in a hold
    if (!enabled[b]) begin
      state[b] = LOOP_PULL_IN;
      acc[b] = 0;
      at_window_edge[b] = 0;
      return_pending[b] = 0;
      window_count[b] = 0;
      state_age[b] = 0;
    end else if (held[b]) begin
      if (aid[b].restart) return_pending[b] = 1;
    end else if (aid[b].restart || return_pending[b]) begin
      return_pending[b] = 0;
      state[b] = LOOP_PULL_IN;
      at_window_edge[b] = 0;
      window_count[b] = 0;
      state_age[b] = 0;
    end else if (aided && state[b] == LOOP_PULL_IN) begin
      acc[b] = aid[b].freq;
      state[b] = LOOP_ACQUIRE;
      at_window_edge[b] = 0;
      state_age[b] = 0;
    end else if (aid[b].member && state[b] == LOOP_PULL_IN) begin
      acc[b] = aid[b].shared;
    end

    // window results in PULL_IN, phase updates after it
    if (enabled[b] && !held[b]) begin
      state_age[b]++;
      if (state[b] == LOOP_PULL_IN) begin
        if (++window_count[b] == 48) begin
          window_count[b] = 0;
          step = clip(
              ((rate[b] - acc[b]) >>> (ACC_FRAC + 1)) + longint'($urandom % 8001) - 4000,
              -(longint'(1) << (FD_STEP_W - 1)),
              (longint'(1) << (FD_STEP_W - 1)) - 1
          );
          out.result = 1;
          out.result_good = chance(good_rate);
          out.step = FD_STEP_W'(step);
          if (!aid[b].member) begin
            acc[b] = clip(acc[b] + (step <<< ACC_FRAC), -PULL_IN_LIMIT, PULL_IN_LIMIT);
            if (out.result_good) begin
              state[b] = LOOP_ACQUIRE;
              state_age[b] = 0;
            end
          end
        end
      end else if (chance(8)) begin
        acc[b] = acc[b] + ((rate[b] - acc[b]) >>> 6) + longint'($urandom % 2001) - 1000;
        at_window_edge[b] = 0;
        if (aided) begin
          if (acc[b] > aid[b].high) begin
            acc[b] = aid[b].high;
            at_window_edge[b] = 1;
          end else if (acc[b] < aid[b].low) begin
            acc[b] = aid[b].low;
            at_window_edge[b] = 1;
          end
        end
        if (state[b] == LOOP_ACQUIRE && state_age[b] > 300 + $urandom % 2000) begin
          state[b] = LOOP_TRACK;
          state_age[b] = 0;
        end else if (state[b] == LOOP_TRACK && chance(60000)) begin
          state[b] = LOOP_ACQUIRE;
          state_age[b] = 0;
          if (aided) acc[b] = aid[b].freq;
        end
      end
    end

    // framer events on the beam's own strobes
    events.active   = enabled[b];
    strobe_phase[b] = !strobe_phase[b];
    events.strobe   = enabled[b] && strobe_phase[b];
    if (events.strobe && ++strobe_count[b] == FRAME_STROBES) begin
      strobe_count[b] = 0;
      if (state[b] == LOOP_TRACK) begin
        if (chance(lost_rate)) events.lost = 1;
        else if (!held[b]) events.mark = 1;
      end
    end

    out.pull_in = enabled[b] && state[b] == LOOP_PULL_IN && !held[b];
    out.held = held[b];
    out.at_edge = at_window_edge[b];
    out.state = state[b];
    out.acc = ACC_W'(acc[b]);
    beam[b]  <= out;
    frame[b] <= events;
  endtask

  // spec checks at the ports
  hf_status_t status_prev;
  logic [NB-1:0] shared_seen[5];
  bit drop_seen;
  logic [NB-1:0] expect_restart, expect_kept, expect_at;
  bit order_check_pending;
  int order_check_cycle;
  int drops = 0, provisional = 0, confirmed_h = 0, parked_keeps = 0, lost_orders = 0;
  int steps = 0;

  function automatic logic [NB-1:0] parked_now();
    logic [NB-1:0] parked = '0;
    for (int b = 0; b < NB; b++) begin
      parked[b] = cfg.aid_en && !status.valid && !status.alone_set[b] && frame[b].active &&
          beam[b].state == LOOP_PULL_IN && beam[b].held;
    end
    return parked;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NB-1:0] parked;
      bit set_empty;
      parked = parked_now();
      // the set of four cycles back feeds S now, and the set of now decides its keep
      set_empty = shared_seen[3] == '0 && status.shared_set == '0;

      // each aided beam sees H valid, and a provisional H is the value of S
      for (int b = 0; b < NB; b++)
      if (aid[b].aid && !aid[b].valid) fail($sformatf("beam %0d aided without H", b));
      if (status.valid && !status.confirmed && status.freq != status.shared_freq)
        fail("provisional H differs from S");

      // a held beam is no member in the next cycle
      for (int b = 0; b < NB; b++) begin
        if (status.shared_set[b] && beam_prev_held[b])
          fail($sformatf("held beam %0d shown in the shared set", b));
      end

      // S stays while the set is empty by holds only, and is zero otherwise
      if (set_empty && parked_prev != '0 && aid_en_prev && !status_prev.valid &&
          status.shared_freq != status_prev.shared_freq) begin
        fail("S moved while every member was held");
      end
      if (set_empty && parked_prev != '0 && aid_en_prev && !status_prev.valid &&
          status_prev.shared_freq != '0)
        parked_keeps++;
      if (set_empty && parked_prev == '0 && aid_en_prev && !status.valid &&
          status.shared_freq != '0) begin
        fail("S not zero with an empty set and no held member");
      end

      // orders after a drop decided two cycles back
      if (order_check_pending && cycle == order_check_cycle) begin
        order_check_pending = 0;
        for (int b = 0; b < NB; b++) begin
          if (expect_restart[b] && !aid[b].restart)
            fail($sformatf("beam %0d not ordered back after the drop", b));
          if (expect_kept[b] && aid[b].restart)
            fail($sformatf("kept beam %0d ordered back after the drop", b));
        end
      end
      if (status_prev.valid && !status.valid) begin
        drops++;
        if (aid_en_prev) begin
          order_check_pending = 1;
          order_check_cycle = cycle + 1;
          expect_restart = '0;
          expect_kept = '0;
          for (int b = 0; b < NB; b++) begin
            bit loses;
            loses = status_prev.confirmed_set[b] &&
                (frame_prev[b].lost || beam_prev[b].state != LOOP_TRACK || !frame_prev[b].active);
            if (loses && frame_prev[b].active) lost_orders++;
            if (frame_prev[b].active && (!status_prev.confirmed_set[b] || loses))
              expect_restart[b] = 1;
            if (status_prev.confirmed_set[b] && !loses && !beam_prev[b].at_edge) expect_kept[b] = 1;
          end
        end
      end
      if (!status_prev.valid && status.valid && !status.confirmed) provisional++;
      if (!status_prev.confirmed && status.confirmed) confirmed_h++;
      if (status_prev.confirmed && status.confirmed && status.freq != status_prev.freq) steps++;
    end
  end

  // previous-cycle copies for the checks above
  hf_beam_t  [NB-1:0] beam_prev;
  hf_frame_t [NB-1:0] frame_prev;
  logic [NB-1:0] beam_prev_held, parked_prev;
  bit aid_en_prev;

  always @(posedge clk) begin
    status_prev <= status;
    beam_prev   <= beam;
    frame_prev  <= frame;
    aid_en_prev <= cfg.aid_en;
    parked_prev <= parked_now();
    for (int b = 0; b < NB; b++) beam_prev_held[b] <= beam[b].held;
    for (int i = 4; i > 0; i--) shared_seen[i] <= shared_seen[i-1];
    shared_seen[0] <= status.shared_set[NB-1:0];
  end

  // stimulus
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int b = 0; b < NB; b++) drive_beam(b);
      if (cfg.aid_en && chance(aid_off_rate)) cfg.aid_en <= 1'b0;
      else if (!cfg.aid_en && chance(300)) cfg.aid_en <= 1'b1;
      if (chance(30000)) cfg.window <= 8'(20 + $urandom % 200);
      if (chance(30000)) cfg.step_shift <= 4'($urandom % 16);
      if (chance(50000)) begin
        head_rate = longint'($urandom % 400001) - 200000;
        for (int b = 0; b < NB; b++)
        rate[b] = (head_rate + longint'($urandom % 1601) - 800) <<< ACC_FRAC;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400000;
    void'($urandom(seed));
    hold_rate = 4000;
    lost_rate = 12;
    aid_off_rate = 150000;
    good_rate = 6;
    case (test)
      "random": ;
      "holds": begin
        hold_rate = 600;
        lost_rate = 30;
        good_rate = 40;
      end
      "drops": begin
        hold_rate = 20000;
        lost_rate = 4;
        aid_off_rate = 40000;
      end
      default:  $fatal(1, "unknown test %s", test);
    endcase

    cfg = '{
        aid_en: 1'b1,
        step_shift: 4'(4 + $urandom % 9),
        confirm_frames: 4'(1 + $urandom % 3),
        window: 8'(60 + $urandom % 120),
        aided_limit: 8'(4 + $urandom % 8)
    };
    frame_beats = 8'(FRAME_STROBES / BEAT_BITS);
    head_rate = longint'($urandom % 400001) - 200000;
    for (int b = 0; b < NB; b++) begin
      rate[b] = (head_rate + longint'($urandom % 1601) - 800) <<< ACC_FRAC;
      state[b] = LOOP_PULL_IN;
      acc[b] = 0;
      held[b] = 0;
      enabled[b] = 1;
      return_pending[b] = 0;
      at_window_edge[b] = 0;
      window_count[b] = $urandom % 48;
      strobe_count[b] = $urandom % FRAME_STROBES;
      strobe_phase[b] = 0;
      state_age[b] = 0;
    end
    beam  = '0;
    frame = '0;
    for (int i = 0; i < 5; i++) shared_seen[i] = '0;
    order_check_pending = 0;

    repeat (5) @(posedge clk);
    rst_n = 1;
    wait (cycle >= cycles);
    @(posedge clk);

    $display(
        "drops %0d, provisional %0d, confirmed %0d, steps %0d, held empty sets %0d, lost beams ordered back %0d",
        drops, provisional, confirmed_h, steps, parked_keeps, lost_orders);
    if (drops == 0) fail("no drop of H");
    if (provisional == 0) fail("no provisional H");
    if (confirmed_h == 0) fail("no confirmed H");
    if (steps == 0) fail("no step of a confirmed H");
    if (lost_orders == 0) fail("no confirmed beam lost at a drop");
    if (test == "holds" && parked_keeps == 0) fail("no shared set emptied by holds");
    if (failures != 0) $fatal(1, "TEST FAILED with %0d errors", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
