`timescale 1ns / 1ps
module tb_head_freq;
  import nrc_pkg::*;
  import nrc_timing_pkg::*;

  localparam int NB = 4;
  localparam int FRAME_STROBES = 512;
  localparam longint PULL_IN_LIMIT = longint'(PULL_IN_RANGE) << ACC_FRAC;
  localparam int ANGLE_CYCLES = 37;
  localparam longint SUM_LIMIT = longint'(1) << 23;
  localparam real TWO_PI = 6.283185307179586;
  localparam int CordicStep[16] = '{
      131072,
      77376,
      40884,
      20753,
      10417,
      5213,
      2607,
      1304,
      652,
      326,
      163,
      81,
      41,
      20,
      10,
      5
  };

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
  int wild_rate;
  int zero_rate;
  int pull_write_rate;
  int skip_rate;
  int disable_rate;
  bit aligned;
  int scratch_rate;
  int failures = 0;
  bit trace;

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

  // phasor sums of each member: strobes of the window and results on their way out
  int phasor_strobes[NB];
  int phasor_due[NB][$];
  longint phasor_re[NB][$];
  longint phasor_im[NB][$];

  function automatic longint clip(input longint value, input longint low, input longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int chance(input int one_in);
    return one_in > 0 && ($urandom % one_in) == 0;
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  // a window's product sum as a member on this track would give it. Its angle is the drift of
  // the track against S over one block of 2^b strobes, one turn being 2^(35-b) integrator LSB.
  // Some windows are noise with any angle, and some give no product at all.
  task automatic phasor_result(input int b, output longint re, output longint im);
    int  block = int'(aid[b].block);
    int  window = int'(aid[b].window);
    int  products = window > block ? 1 << (window - block) : 1;
    real turns;
    real magnitude;
    if (chance(zero_rate)) begin
      re = 0;
      im = 0;
      return;
    end
    turns = real'(rate[b] - longint'(aid[b].shared)) / real'(longint'(1) << (35 - block));
    turns += (uniform() - 0.5) * 0.02;
    magnitude = real'(products) * 2.0 * 1048.0 * 1048.0 * uniform() * uniform();
    if (chance(6)) magnitude = real'(products) * 2.0 * 1048.0 * 1048.0 * 0.999;
    if (chance(8)) magnitude = uniform() * 300.0;
    if (chance(wild_rate)) begin
      turns = uniform();
      magnitude = real'(products) * 2.0 * 1048.0 * 1048.0 * 0.999;
    end
    re = longint'($floor(magnitude * $cos(TWO_PI * turns)));
    im = longint'($floor(magnitude * $sin(TWO_PI * turns)));
    re = clip(re, -(longint'(1) << 32), (longint'(1) << 32) - 1);
    im = clip(im, -(longint'(1) << 32), (longint'(1) << 32) - 1);
  endtask

  task automatic drive_beam(input int b);
    hf_beam_t out;
    hf_frame_t events;
    bit aided;
    bit live;
    bit strobe;
    longint step;
    out = '0;
    events = '0;
    aided = aid[b].aid && aid[b].valid;
    // a strobe every other cycle, and now and then one cycle early or late as the NCO slips
    // against the lanes
    strobe_phase[b] = chance(skip_rate) ? strobe_phase[b] : !strobe_phase[b];
    strobe = enabled[b] && strobe_phase[b];

    // phasor sums of this cycle, from the state and orders before the loop acts on them
    live = aid[b].pull && state[b] == LOOP_PULL_IN && enabled[b] && !aid[b].start;
    if (!live) begin
      phasor_strobes[b] = 0;
      phasor_due[b].delete();
      phasor_re[b].delete();
      phasor_im[b].delete();
    end else if (!held[b] && strobe) begin
      if (++phasor_strobes[b] == 1 << int'(aid[b].window)) begin
        longint re, im;
        phasor_strobes[b] = 0;
        phasor_result(b, re, im);
        phasor_due[b].push_back(cycle + 5);
        phasor_re[b].push_back(re);
        phasor_im[b].push_back(im);
      end
    end
    if (phasor_due[b].size() > 0 && phasor_due[b][0] <= cycle) begin
      void'(phasor_due[b].pop_front());
      out.phasor = 1'b1;
      out.phasor_re = PH_SUM_W'(phasor_re[b].pop_front());
      out.phasor_im = PH_SUM_W'(phasor_im[b].pop_front());
    end

    // enable and hold spans
    if (!enabled[b]) begin
      if (--off_left[b] <= 0) enabled[b] = 1;
    end else if (chance(disable_rate)) begin
      enabled[b]  = 0;
      off_left[b] = 50 + $urandom % 400;
    end
    if (held[b]) begin
      if (--hold_left[b] <= 0) held[b] = 0;
    end else if (scratch_left > 0) begin
      held[b] = 1;
      hold_left[b] = scratch_left;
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

    // run-length results in PULL_IN, which the unit ignores, and phase updates after it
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
    events.active = enabled[b];
    events.strobe = strobe;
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

  // a shot sum brought within 24 bits, and a small one raised to at least 2^22, one step of
  // the sixteen at a time
  function automatic void normalize(inout longint tr, inout longint ti);
    for (int i = 0; i < 16; i++) begin
      if (tr < -SUM_LIMIT || tr >= SUM_LIMIT || ti < -SUM_LIMIT || ti >= SUM_LIMIT) begin
        tr = tr >>> 1;
        ti = ti >>> 1;
      end else if (tr >= -(SUM_LIMIT / 2) && tr < SUM_LIMIT / 2 && ti >= -(SUM_LIMIT / 2) &&
                   ti < SUM_LIMIT / 2) begin
        tr = tr <<< 1;
        ti = ti <<< 1;
      end
    end
  endfunction

  // angle of a shot sum as the unit takes it: the sum normalized, half a turn folded in,
  // sixteen vectoring steps on 2^-20 turn and the rounding to 2^-16 turn
  function automatic int shot_angle(input longint tr, input longint ti);
    longint x, y, x_next;
    int z;
    normalize(tr, ti);
    if (tr == 0 && ti == 0) return 0;
    x = tr < 0 ? -tr : tr;
    y = tr < 0 ? -ti : ti;
    z = tr < 0 ? 1 << 19 : 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + CordicStep[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - CordicStep[i];
      end
      x = x_next;
    end
    z = (z + 8) & 32'hF_FFFF;
    return int'($signed(16'(z >> 4)));
  endfunction

  // the same angle from floating point, in 2^-16 turn
  function automatic real float_angle(input longint tr, input longint ti);
    return $atan2(real'(ti), real'(tr)) / TWO_PI * 65536.0;
  endfunction

  // allowed distance to the floating-point angle: half a step for the final rounding, half a
  // step for the sixteen table entries rounded to 2^-20 turn, a third for what is left after the
  // last step, and the truncated shifts of the sum and of the steps, at most 40 LSB of the
  // normalized vector
  function automatic real angle_tolerance(input longint tr, input longint ti);
    real magnitude;
    normalize(tr, ti);
    magnitude = $sqrt(real'(tr) * real'(tr) + real'(ti) * real'(ti));
    return 1.34 + 65536.0 * 40.0 / (TWO_PI * magnitude);
  endfunction

  function automatic real wrapped(input real turns_16);
    while (turns_16 >= 32768.0) turns_16 -= 65536.0;
    while (turns_16 < -32768.0) turns_16 += 65536.0;
    return turns_16;
  endfunction


  // copies of the cycle before, whose inputs and status the reference steps over
  hf_cfg_t cfg_prev, cfg_prev2;
  hf_status_t status_prev;
  hf_beam_t [NB-1:0] beam_prev;
  hf_frame_t [NB-1:0] frame_prev;
  int copies = 0;

  // reference of the shots, S and the provisional H, from the rules of the document
  bit known;
  int known_cycles;
  int shot;
  int shot_block;
  int shot_window;
  bit gathering;
  int gathered;
  longint sum_re, sum_im;
  bit angle_busy;
  int move_cycle;
  longint angle_re, angle_im;
  int angle_block;
  longint shared;
  bit start_one, start_two;

  // counts of what the run reached
  int shots_ended = 0, moves = 0, out_of_range = 0, extra_results = 0, counted_results = 0;
  int ignored_second = 0;
  int ignored_in_angle = 0, ignored_after_start = 0, zero_sums = 0, empty_restarts = 0;
  int aid_restarts = 0, angles_dropped = 0, provisional = 0, wide_sums = 0;
  real widest_angle_error = 0.0;

  // the orders of a drop and what the unit reached otherwise
  logic [NB-1:0] expect_restart, expect_kept;
  bit order_check_pending;
  int order_check_cycle;
  int drops = 0, confirmed_h = 0, parked_keeps = 0, lost_orders = 0, steps = 0;

  function automatic int effective(input int value);
    return value == 0 ? 1 : value;
  endfunction

  function automatic int block_of(input hf_cfg_t fields, input int index);
    int value = int'(fields.block[index]);
    return value < int'(HF_BLOCK_MIN) ? int'(HF_BLOCK_MIN) : value;
  endfunction

  function automatic int window_of(input hf_cfg_t fields);
    int value = int'(fields.win_shift);
    return value > int'(HF_WINDOW_MAX) ? int'(HF_WINDOW_MAX) : value;
  endfunction

  // the move of a shot: the stepped angle against floating point, then the moved S
  task automatic moved_value(input bit report, output longint value);
    int theta = shot_angle(angle_re, angle_im);
    longint target = shared + (longint'(theta) <<< (19 - angle_block));
    if (report) begin
      moves++;
      if (angle_re == 0 && angle_im == 0) zero_sums++;
      else begin
        real error = wrapped(real'(theta) - float_angle(angle_re, angle_im));
        real allowed = angle_tolerance(angle_re, angle_im);
        if (error < 0.0) error = -error;
        if (allowed < 2.0) begin
          wide_sums++;
          if (error > widest_angle_error) widest_angle_error = error;
        end
        if (error > allowed)
          fail($sformatf(
               "shot sum (%0d, %0d): angle %0d, floating point %f, allowed %f",
               angle_re,
               angle_im,
               theta,
               float_angle(
                   angle_re, angle_im
               ),
               allowed
               ));
      end
      if (target > PULL_IN_LIMIT || target < -PULL_IN_LIMIT) out_of_range++;
    end
    value = clip(target, -PULL_IN_LIMIT, PULL_IN_LIMIT);
  endtask

  function automatic logic [NB-1:0] members_of(input hf_cfg_t fields, input hf_status_t shown,
                                               input hf_beam_t [NB-1:0] beams,
                                               input hf_frame_t [NB-1:0] frames);
    logic [NB-1:0] set = '0;
    for (int b = 0; b < NB; b++) begin
      set[b] = fields.aid_en && !shown.valid && !shown.alone_set[b] && frames[b].active &&
          beams[b].pull_in && !beams[b].held;
    end
    return set;
  endfunction

  function automatic logic [NB-1:0] parked_of(input hf_cfg_t fields, input hf_status_t shown,
                                              input hf_beam_t [NB-1:0] beams,
                                              input hf_frame_t [NB-1:0] frames);
    logic [NB-1:0] parked = '0;
    for (int b = 0; b < NB; b++) begin
      parked[b] = fields.aid_en && !shown.valid && !shown.alone_set[b] && frames[b].active &&
          beams[b].state == LOOP_PULL_IN && beams[b].held;
    end
    return parked;
  endfunction

  // one step of the reference over cycle t (the copies), checked against the status of t + 1
  // and the orders of t + 1
  task automatic reference_step();
    logic [NB-1:0] members;
    int results = 0;
    longint cycle_re = 0;
    longint cycle_im = 0;
    int limit;
    int shots = effective(int'(cfg_prev.shots));
    bit drop = status_prev.valid && !status.valid;
    bit move;
    bit start;
    bit may_count;
    bit last = 1'b0;
    bit last_shot = 1'b0;
    longint moved = 0;
    bit check = known && known_cycles >= 3;

    members = members_of(cfg_prev, status_prev, beam_prev, frame_prev);
    limit   = effective(int'(cfg_prev.shot_results)) * effective($countones(members));
    if (status.shared_set[NB-1:0] != members)
      fail($sformatf("shared set %b, expected %b", status.shared_set[NB-1:0], members));
    for (int b = 0; b < NB; b++) begin
      if (!beam_prev[b].phasor) continue;
      results++;
      cycle_re += longint'(beam_prev[b].phasor_re);
      cycle_im += longint'(beam_prev[b].phasor_im);
    end

    // orders that a start two cycles back and S of the cycle before give now
    if (check) begin
      for (int b = 0; b < NB; b++) begin
        if (aid[b].start != start_one)
          fail($sformatf(
               "beam %0d: aid start %0d, a start %0sissued two cycles back",
               b,
               aid[b].start,
               start_one ? "" : "not "
               ));
        if (int'(aid[b].block) != shot_block || int'(aid[b].window) != shot_window)
          fail($sformatf(
               "beam %0d: aid b %0d and w %0d, expected %0d and %0d",
               b,
               aid[b].block,
               aid[b].window,
               shot_block,
               shot_window
               ));
        if (longint'(aid[b].shared) != shared)
          fail($sformatf("beam %0d: aid shared %0d, S %0d", b, aid[b].shared, shared));
        if (cfg_prev.aid_en == cfg_prev2.aid_en &&
            aid[b].pull != (cfg_prev.aid_en && !status_prev.valid && !status_prev.alone_set[b]))
          fail($sformatf("beam %0d: aid pull %0d", b, aid[b].pull));
      end
    end

    // the start and the counting of cycle t
    move = angle_busy && cycle - 1 == move_cycle;
    start = members == '0 || move;
    may_count = gathering && !start_one && !start_two;
    if (!may_count && angle_busy) ignored_in_angle += results;
    else if (!may_count) ignored_after_start += results;
    if (gathering && start_two && !start_one) ignored_second += results;
    if (may_count && !start && gathered + results >= limit) begin
      last = 1'b1;
      shots_ended++;
      counted_results += results;
      if (gathered + results > limit) extra_results++;
      angle_busy = 1'b1;
      move_cycle = cycle - 1 + ANGLE_CYCLES;
      angle_re = sum_re + cycle_re;
      angle_im = sum_im + cycle_im;
      angle_block = shot_block;
      gathering = 1'b0;
      gathered = 0;
      if (trace)
        $display("[%0d] shot sum (%0d, %0d) of b %0d", cycle - 1, angle_re, angle_im, angle_block);
    end else if (may_count && !start) begin
      gathered += results;
      counted_results += results;
      sum_re += cycle_re;
      sum_im += cycle_im;
    end
    if (members == '0 && angle_busy && !move) angles_dropped++;
    if (members == '0 && cfg_prev.aid_en && !status_prev.valid && known &&
        (gathered != 0 || angle_busy || shot != 0))
      empty_restarts++;

    // S at the end of t
    if (!cfg_prev.aid_en || drop) begin
      if (!cfg_prev.aid_en && cfg_prev2.aid_en && !status_prev.valid &&
          (gathered != 0 || angle_busy || shot != 0))
        aid_restarts++;
      shared = 0;
    end else
    if (status_prev.valid) begin
    end else if (members == '0) begin
      if (parked_of(cfg_prev, status_prev, beam_prev, frame_prev) == '0) shared = 0;
      else if (shared != 0) parked_keeps++;
    end else if (move) begin
      moved_value(1'b1, moved);
      shared = moved;
      last_shot = shot + 1 >= shots;
    end
    if (check && longint'($signed(status.shared_freq)) <<< ACC_FRAC != shared) begin
      fail($sformatf(
           "S %0d at the end of a cycle, expected %0d%0s",
           longint'($signed(
               status.shared_freq
           )) <<< ACC_FRAC,
           shared,
           move ? " after a move" : ""
           ));
      shared = longint'($signed(status.shared_freq)) <<< ACC_FRAC;
    end

    // H provisional after the move of the last shot and never otherwise
    if (check && last_shot) begin
      if (!status.valid) fail("H not valid after the move of the last shot");
      else if (!status.confirmed && longint'($signed(status.freq)) <<< ACC_FRAC != moved)
        fail($sformatf(
             "provisional H %0d, expected the moved S %0d", status.freq, moved >>> ACC_FRAC));
      else if (!status.confirmed) provisional++;
    end else if (check && !status_prev.valid && status.valid && !status.confirmed) begin
      fail("H provisional with no move of a last shot");
    end

    if (trace && (results != 0 || start != start_one || last || move))
      $display(
          "[%0d] n %b results %0d may_count %0d start %0d last %0d move %0d gathered %0d/%0d shot %0d S %0d status S %0d shot %0d",
          cycle - 1,
          members,
          results,
          may_count,
          start,
          last,
          move,
          gathered,
          limit,
          shot,
          shared,
          longint'($signed(
              status.shared_freq
          )) <<< ACC_FRAC,
          status.shot
      );

    // the start of t and the shot number it leaves
    start_two = start_one;
    start_one = start;
    if (start) begin
      shot = members == '0 || last_shot ? 0 : shot + 1;
      shot_block = block_of(cfg_prev, shot);
      shot_window = window_of(cfg_prev);
      gathering = 1'b1;
      gathered = 0;
      sum_re = 0;
      sum_im = 0;
      angle_busy = 1'b0;
      if (!known) known_cycles = 0;
      known = 1'b1;
    end
    if (known) known_cycles++;
    if (check && status.shot != 2'(shot))
      fail($sformatf("HF_STATUS shot %0d, expected %0d", status.shot, shot));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      copies <= 0;
      known  = 1'b0;
      shared = 0;
    end else begin
      if (copies >= 2) reference_step();

      // each aided beam sees H valid, and a provisional H is the value of S
      for (int b = 0; b < NB; b++)
      if (aid[b].aid && !aid[b].valid) fail($sformatf("beam %0d aided without H", b));
      if (status.valid && !status.confirmed && status.freq != status.shared_freq)
        fail("provisional H differs from S");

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
      if (copies >= 1 && status_prev.valid && !status.valid) begin
        drops++;
        if (cfg_prev.aid_en) begin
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
      if (copies >= 1 && !status_prev.confirmed && status.confirmed) confirmed_h++;
      if (copies >= 1 && status_prev.confirmed && status.confirmed && status.freq != status_prev.freq)
        steps++;

      cfg_prev2 <= cfg_prev;
      cfg_prev <= cfg;
      status_prev <= status;
      beam_prev <= beam;
      frame_prev <= frame;
      copies <= copies + 1;
    end
  end

  // a shot's fields drawn at random, each at times outside its range of effect
  function automatic hf_cfg_t draw_pull(input hf_cfg_t fields);
    for (int s = 0; s < 3; s++) fields.block[s] = 3'($urandom % 8);
    if (chance(3)) fields.block[0] = 3'(2 + $urandom % 2);
    fields.shots = 2'($urandom % 4);
    fields.shot_results = chance(4) ? 5'($urandom % 32) : 5'($urandom % 3);
    fields.win_shift = chance(10) ? 4'(8 + $urandom % 8) : 4'($urandom % 7);
    return fields;
  endfunction

  // stimulus, with a scratch that holds every beam at once now and then
  int scratch_left = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      hf_cfg_t next;
      next = cfg;
      scratch_left = chance(scratch_rate) ? 20 + $urandom % 200 : 0;
      for (int b = 0; b < NB; b++) drive_beam(b);
      if (cfg.aid_en && chance(aid_off_rate)) next.aid_en = 1'b0;
      else if (!cfg.aid_en && (chance(300) || cycle == 16)) next.aid_en = 1'b1;
      if (chance(30000)) next.window = 8'(20 + $urandom % 200);
      if (chance(30000)) next.step_shift = 4'($urandom % 16);
      if (chance(pull_write_rate)) next = draw_pull(next);
      cfg <= next;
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
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    hold_rate = 4000;
    lost_rate = 12;
    aid_off_rate = 150000;
    good_rate = 6;
    wild_rate = 12;
    zero_rate = 200;
    pull_write_rate = 60000;
    skip_rate = 60;
    disable_rate = 40000;
    aligned = 0;
    scratch_rate = 0;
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
      "shots": begin
        hold_rate = 6000;
        lost_rate = 3;
        wild_rate = 4;
        zero_rate = 3;
        pull_write_rate = 3000;
        skip_rate = 40;
        aid_off_rate = 4000;
        scratch_rate = 6000;
      end
      // every beam on one strobe pattern, so that marks, losses and confirmations of
      // several beams meet in one cycle
      "aligned": begin
        lost_rate = 5;
        skip_rate = 0;
        disable_rate = 0;
        aligned = 1;
      end
      default:  $fatal(1, "unknown test %s", test);
    endcase

    // aid_en starts clear, as HF_CTRL does, so the first cycles issue starts
    cfg = '{
        aid_en: 1'b0,
        step_shift: 4'(4 + $urandom % 9),
        confirm_frames: 4'(1 + $urandom % 3),
        window: 8'(60 + $urandom % 120),
        aided_limit: 8'(4 + $urandom % 8),
        block: '{3'd6, 3'd5, 3'd3},
        shots: 2'd3,
        shot_results: 5'd1,
        win_shift: 4'd7
    };
    if (test == "shots" || test == "drops" || seed % 2 == 0) cfg = draw_pull(cfg);
    if (test == "holds") begin
      cfg.shot_results = 5'd1;
      cfg.win_shift = 4'd6;
    end
    $display("HF_PULL fields: block %0d %0d %0d, shots %0d, shot_results %0d, win_shift %0d",
             cfg.block[0], cfg.block[1], cfg.block[2], cfg.shots, cfg.shot_results, cfg.win_shift);
    frame_beats = 8'(FRAME_STROBES / BEAT_BITS);
    head_rate   = longint'($urandom % 400001) - 200000;
    for (int b = 0; b < NB; b++) begin
      rate[b] = (head_rate + longint'($urandom % 1601) - 800) <<< ACC_FRAC;
      state[b] = LOOP_PULL_IN;
      acc[b] = 0;
      held[b] = 0;
      enabled[b] = 1;
      return_pending[b] = 0;
      at_window_edge[b] = 0;
      window_count[b] = $urandom % 48;
      strobe_count[b] = aligned ? 0 : $urandom % FRAME_STROBES;
      strobe_phase[b] = 0;
      state_age[b] = 0;
      phasor_strobes[b] = 0;
    end
    beam = '0;
    frame = '0;
    order_check_pending = 0;
    start_one = 0;
    start_two = 0;
    angle_busy = 0;
    gathering = 0;

    repeat (5) @(posedge clk);
    rst_n = 1;
    wait (cycle >= cycles);
    @(posedge clk);

    $display(
        "drops %0d, provisional %0d, confirmed %0d, steps %0d, held empty sets %0d, lost beams ordered back %0d",
        drops, provisional, confirmed_h, steps, parked_keeps, lost_orders);
    $display(
        "shots %0d, moves %0d (%0d out of range, %0d of a zero sum), results %0d counted, %0d during an angle, %0d after a start",
        shots_ended, moves, out_of_range, zero_sums, counted_results, ignored_in_angle,
        ignored_after_start);
    $display("results two cycles after a lone start %0d", ignored_second);
    $display(
        "shots past shot_results %0d, restarts by an empty set %0d and by aid_en %0d, angles dropped %0d, widest angle error %f of 2^-16 turn over %0d sums",
        extra_results, empty_restarts, aid_restarts, angles_dropped, widest_angle_error, wide_sums);
    if (drops == 0) fail("no drop of H");
    if (provisional == 0) fail("no provisional H");
    if (confirmed_h == 0) fail("no confirmed H");
    if (steps == 0) fail("no step of a confirmed H");
    if (lost_orders == 0) fail("no confirmed beam lost at a drop");
    if (test == "holds" && parked_keeps == 0) fail("no shared set emptied by holds");
    if (moves == 0 || wide_sums == 0) fail("no move of S checked against floating point");
    if (ignored_in_angle == 0) fail("no result offered during an angle");
    if (test == "shots") begin
      if (out_of_range == 0) fail("no move out of the pull-in range");
      if (extra_results == 0) fail("no shot ended past shot_results");
      if (empty_restarts == 0) fail("no shot restarted by an empty set");
      if (aid_restarts == 0) fail("no shot restarted by aid_en cleared");
      if (zero_sums == 0) fail("no shot of a zero sum");
      if (angles_dropped == 0) fail("no angle dropped by an empty set");
      if (ignored_second == 0) fail("no result two cycles after a start");
    end
    if (failures != 0) $fatal(1, "TEST FAILED with %0d errors", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
