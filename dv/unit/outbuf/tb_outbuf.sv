module tb_outbuf;

  import nrc_pkg::*;
  import nrc_frame_pkg::*;

  localparam int unsigned DEPTH = OUTBUF_DEPTH;

  typedef struct packed {
    logic [TUSER_W-1:0] user;
    logic last;
    logic [TDATA_W-1:0] data;
  } entry_t;

  logic clk;
  logic rst_n;
  beat_t beat;
  logic tvalid;
  logic tready;
  logic [TDATA_W-1:0] tdata;
  logic [TUSER_W-1:0] tuser;
  logic tlast;
  outbuf_status_t status;

  nrc_outbuf u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .beat_i         (beat),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .status_o       (status)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // reference model of the specification
  entry_t ram[$];
  entry_t out[$];
  entry_t in_flight;
  bit in_flight_valid;
  bit discard;
  bit expect_overflow;
  bit expect_lost;

  // scoreboard counts
  int errors;
  int cycle;
  int beats_sent;
  int beats_accepted;
  int beats_lost;
  int marks;
  int boundary_drops;
  int whole_frame_drops;
  int overflow_flags_seen;
  int max_level;

  // stimulus state
  int frame_beats;
  int beat_index;
  int gap_count;
  int beat_gap_min;
  int beat_gap_max;
  int next_gap;
  bit frame_slip;
  bit frame_unsync;
  bit sending;
  int frames_sent;
  int ready_percent;
  int stall_left;
  int run_left;
  int stall_min;
  int stall_max;
  int run_min;
  int run_max;
  int min_beats;
  int max_beats;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void model_reset();
    ram.delete();
    out.delete();
    in_flight_valid = 0;
    discard = 0;
    expect_overflow = 0;
    expect_lost = 0;
  endfunction

  // one clock edge of the specified behaviour with the inputs of this cycle
  function automatic void model_step(beat_t b, logic ready);
    bit pop;
    bit full;
    bit start;
    bit write;
    bit read;
    int owned;
    entry_t e;

    pop = (out.size() > 0) && ready;
    full = (ram.size() == DEPTH);
    start = b.user[TUSER_FRAME_START];
    write = b.valid && !full && (!discard || start);
    owned = out.size() + int'(in_flight_valid) - int'(pop);
    read = !write && (ram.size() > 0) && (owned <= 1);

    expect_overflow = b.valid && full;
    expect_lost = b.valid && !write;

    if (b.valid && full) begin
      if (!discard && !start) begin
        ram[$].last = 1'b1;
        ram[$].user[TUSER_TRUNCATED] = 1'b1;
        marks++;
      end
      if (!discard && start) begin
        boundary_drops++;
      end
      if (discard && start) begin
        whole_frame_drops++;
      end
    end
    if (expect_lost) begin
      beats_lost++;
    end

    if (pop) begin
      e = out.pop_front();
      accepted_count++;
      if (e.user[TUSER_OVERFLOW]) overflow_flags_seen++;
    end
    if (in_flight_valid) begin
      out.push_back(in_flight);
    end
    in_flight_valid = read;
    if (read) begin
      in_flight = ram.pop_front();
    end

    if (write) begin
      e.data = b.data;
      e.user = b.user;
      e.last = b.last;
      if (discard) begin
        e.user[TUSER_OVERFLOW] = 1'b1;
      end
      ram.push_back(e);
      beats_accepted++;
    end
    if (b.valid && full) begin
      discard = 1;
    end else if (write) begin
      discard = 0;
    end
  endfunction

  function automatic int model_level();
    return ram.size() + int'(in_flight_valid) + out.size();
  endfunction

  // compare the outputs after a clock edge with the model
  function automatic void check_outputs();
    if (tvalid !== (out.size() > 0)) begin
      fail($sformatf("tvalid %b, model holds %0d", tvalid, out.size()));
    end else if (tvalid) begin
      if (tdata !== out[0].data) fail($sformatf("tdata %h, expected %h", tdata, out[0].data));
      if (tuser !== out[0].user) fail($sformatf("tuser %h, expected %h", tuser, out[0].user));
      if (tlast !== out[0].last) fail($sformatf("tlast %b, expected %b", tlast, out[0].last));
    end
    if (status.level !== 9'(model_level())) begin
      fail($sformatf("level %0d, expected %0d", status.level, model_level()));
    end
    if (status.overflow !== expect_overflow) begin
      fail($sformatf("overflow %b, expected %b", status.overflow, expect_overflow));
    end
    if (status.lost_beat !== expect_lost) begin
      fail($sformatf("lost_beat %b, expected %b", status.lost_beat, expect_lost));
    end
    if (model_level() > max_level) max_level = model_level();
  endfunction

  // frame source, one beat at most every beat_gap_min cycles
  function automatic beat_t next_beat();
    beat_t b;
    b = '0;
    if (!sending) return b;
    if (gap_count < next_gap) begin
      gap_count++;
      return b;
    end
    gap_count                 = 1;
    next_gap                  = beat_gap_min + ($urandom % (beat_gap_max - beat_gap_min + 1));
    b.valid                   = 1'b1;
    b.data                    = {$urandom, $urandom, $urandom, $urandom};
    b.user                    = '0;
    b.user[TUSER_FRAME_START] = (beat_index == 0);
    b.user[TUSER_SLIP]        = frame_slip;
    b.user[TUSER_UNSYNC]      = frame_unsync;
    b.last                    = (beat_index == frame_beats - 1);
    beats_sent++;
    beat_index++;
    if (b.last) begin
      frames_sent++;
      beat_index   = 0;
      frame_beats  = min_beats + ($urandom % (max_beats - min_beats + 1));
      frame_slip   = ($urandom % 8) == 0;
      frame_unsync = ($urandom % 8) == 0;
    end
    return b;
  endfunction

  function automatic logic next_ready();
    if (stall_left > 0) begin
      stall_left--;
      if (stall_left == 0) run_left = run_min + ($urandom % (run_max - run_min + 1));
      return 1'b0;
    end
    if (run_left > 0) begin
      run_left--;
      if (run_left == 0 && stall_max > 0) begin
        stall_left = stall_min + ($urandom % (stall_max - stall_min + 1));
      end
    end
    return (($urandom % 100) < ready_percent);
  endfunction

  // frame-boundary case: stall with the last two beats of A in the output register
  int boundary_phase;
  int accepted_count;
  int frame_of_accept[$];
  bit hold_low;

  task automatic run_cycles(int count, bit directed);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      beat   = next_beat();
      tready = hold_low ? 1'b0 : (directed ? 1'b1 : next_ready());
      model_step(beat, tready);
    end
  endtask

  task automatic drain();
    int bound;
    sending = 0;
    hold_low = 0;
    stall_max = 0;
    stall_left = 0;
    ready_percent = 100;
    bound = 0;
    while (model_level() > 0 || tvalid) begin
      run_cycles(1, 0);
      bound++;
      if (bound > 2000) begin
        fail("buffer does not drain");
        break;
      end
    end
    run_cycles(4, 0);
  endtask

  task automatic do_reset();
    rst_n  = 1'b0;
    beat   = '0;
    tready = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    model_step(beat, tready);
  endtask

  // a reset in mid-traffic, with a frame start in the first cycle after it
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    beat  = '0;
    model_reset();
    repeat (2) @(negedge clk);
    cycle += 3;
    rst_n = 1'b1;
    beat_index = 0;
    gap_count = next_gap;
    frame_beats = 40;
    beat = next_beat();
    tready = next_ready();
    model_step(beat, tready);
  endtask

  string test;
  int seed;
  int watchdog_limit;

  initial begin
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test)) test = "random_stall";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    beat_gap_min = BEAT_GAP;
    beat_gap_max = 24;
    min_beats = FRAME_BEATS_MIN;
    max_beats = FRAME_BEATS_MAX;
    frame_beats = max_beats;
    ready_percent = 70;
    stall_min = 0;
    stall_max = 0;
    run_min = 1;
    run_max = 1;
    sending = 1;
    hold_low = 0;
    next_gap = BEAT_GAP;
    gap_count = BEAT_GAP;
    watchdog_limit = 400000;

    do_reset();

    case (test)
      "random_stall": begin
        ready_percent = 60;
        stall_min = 10;
        stall_max = 600;
        run_min = 50;
        run_max = 800;
        run_left = 100;
        run_cycles(60000, 0);
        drain();
        if (beats_lost != 0) fail("random_stall overflowed, stimulus too slow");
      end

      "long_stall": begin
        beat_gap_min = BEAT_GAP;
        beat_gap_max = BEAT_GAP;
        ready_percent = 100;
        stall_min = 200;
        stall_max = 1900;
        run_min = 300;
        run_max = 2000;
        run_left = 10;
        run_cycles(80000, 0);
        drain();
        if (max_level < 200) fail("long_stall never came close to full");
      end

      "overflow": begin
        beat_gap_min = BEAT_GAP;
        beat_gap_max = 12;
        ready_percent = 90;
        stall_min = 2500;
        stall_max = 4000;
        run_min = 3000;
        run_max = 6000;
        run_left = 500;
        run_cycles(60000, 0);
        drain();
        if (marks == 0) fail("no overflow inside a frame");
        if (overflow_flags_seen == 0) fail("no overflow flag delivered");
      end

      "overflow_repeat": begin
        beat_gap_min = BEAT_GAP;
        beat_gap_max = BEAT_GAP;
        min_beats = 32;
        max_beats = 40;
        frame_beats = 32;
        hold_low = 1;
        run_cycles(2048 + 8 * 32 * 6, 0);
        hold_low = 0;
        ready_percent = 100;
        run_cycles(3000, 0);
        drain();
        if (whole_frame_drops < 3) fail("fewer than three frames dropped whole");
        if (overflow_flags_seen != 1) fail("expected exactly one overflow flag");
      end

      "boundary_overflow": begin
        int expect_lost_beats;
        min_beats = 128;
        max_beats = 128;
        frame_beats = 128;
        beat_gap_min = BEAT_GAP;
        beat_gap_max = BEAT_GAP;
        // A passes until its beat 125 is accepted
        while (accepted_count < 126) run_cycles(1, 1);
        hold_low = 1;
        // B and C fill the ram, D finds it full
        while (frames_sent < 4) run_cycles(1, 0);
        if (boundary_drops != 1 || marks != 0)
          fail("frame D did not meet a full buffer at its start");
        if (ram.size() != DEPTH) fail("ram not full after C");
        if (out.size() != 2 || !out[1].last) fail("last two beats of A not in the output register");
        expect_lost_beats = 128;
        if (beats_lost != expect_lost_beats)
          fail($sformatf("lost %0d beats, expected 128", beats_lost));
        hold_low = 0;
        run_cycles(8 * 140, 1);
        drain();
        if (beats_lost != expect_lost_beats) fail("beats of E were lost");
        if (overflow_flags_seen != 1) fail("frame E did not carry the overflow flag");
      end

      "reset_traffic": begin
        ready_percent = 50;
        run_cycles(3000, 0);
        reset_in_traffic();
        if (tvalid !== 1'b0) fail("tvalid high after reset");
        run_cycles(3000, 0);
        drain();
      end

      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase

    if (beats_accepted + beats_lost != beats_sent && test != "reset_traffic") begin
      fail($sformatf("sent %0d, written %0d, lost %0d", beats_sent, beats_accepted, beats_lost));
    end
    if (accepted_count == 0) fail("no beat delivered");
    if (accepted_count != beats_accepted && test != "reset_traffic") begin
      fail($sformatf("written %0d, delivered %0d", beats_accepted, accepted_count));
    end

    $display("%s: sent %0d, lost %0d, delivered %0d, marks %0d, boundary drops %0d, max level %0d",
             test, beats_sent, beats_lost, accepted_count, marks, boundary_drops, max_level);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test ran past %0d cycles", watchdog_limit);
  end

endmodule
