// included in tb_nrc_rdc1

// accesses executed at the register bank, the observation point of the specification
typedef struct {
  longint unsigned cycle;
  bit write;
  logic [15:0] addr;
  bit error;
} stress_exec_t;

stress_exec_t stress_queue[$];
stress_exec_t stress_last;
int unsigned stress_executed = 0;
bit stress_watch = 1'b0;
bit stress_toggle = 1'b0;

always @(posedge clk) begin
  if (rst_n !== 1'b1) stress_queue.delete();
  else begin
    if (`NRC_TB_REGBANK_PORT(u_dut, access_i) === 1'b1) begin
      stress_exec_t entry;
      entry.cycle = cycle;
      entry.write = `NRC_TB_REGBANK_PORT(u_dut, write_i);
      entry.addr  = 16'(`NRC_TB_REGBANK_PORT(u_dut, addr_i));
      entry.error = 1'b0;
      stress_queue.push_back(entry);
    end
    if (`NRC_TB_REGBANK_PORT(u_dut, done_o) === 1'b1 && stress_queue.size() > 0) begin
      stress_last = stress_queue.pop_front();
      stress_last.error = `NRC_TB_REGBANK_PORT(u_dut, error_o) === 1'b1;
      stress_executed++;
    end
  end
end

// no unknown output once the resets have run
always @(posedge clk) begin
  if (stress_watch && $isunknown({gain_code, offset_code, cutoff_code, defect, axis.tvalid, irq}))
    fail($sformatf(
         "unknown output: codes %h %h %h defect %b tvalid %b irq %b",
         gain_code,
         offset_code,
         cutoff_code,
         defect,
         axis.tvalid,
         irq
         ));
  if (stress_toggle) sink.hold = !sink.hold;
end

always @(posedge pclk)
  if (stress_watch && $isunknown({apb.pready, apb.pslverr}))
    fail($sformatf("unknown pready %b or pslverr %b", apb.pready, apb.pslverr));

// a write that ends with its bus status and the core cycle that executed it
task automatic stress_write(input logic [15:0] addr, input logic [31:0] data, output bit error,
                            output longint unsigned at, input logic [3:0] strb = 4'hf);
  apb_status_e status;
  int unsigned executed = stress_executed;
  bus.write(addr, data, status, strb);
  error = status == APB_SLVERR;
  at = stress_last.cycle;
  if (status != APB_OKAY && status != APB_SLVERR)
    fail($sformatf("write of %h to %h ended %s", data, addr, status.name()));
  else if (stress_executed != executed + 1 || stress_last.addr !== addr || !stress_last.write)
    fail($sformatf(
         "write to %h executed %0d times at the register bank", addr, stress_executed - executed));
  else if (stress_last.error != error)
    fail($sformatf("write to %h: bank error %b, pslverr %b", addr, stress_last.error, error));
endtask

int unsigned stress_refusals = 0;

function automatic void stress_expect(string what, bit error, bit expected, longint unsigned at);
  if (expected) stress_refusals++;
  if (error != expected)
    fail($sformatf(
         "%s executed in cycle %0d ended %s, expected %s",
         what,
         at,
         error ? "PSLVERR" : "OKAY",
         expected ? "PSLVERR" : "OKAY"
         ));
endfunction

// recovery after an enable or a flush: the first sync within 3,000 bits, then the framer
// delay, the detection latency and one beat, at 2 cycles per bit
localparam int unsigned StressRecovery = 2 * (3000 + FramerDelay + DetectLatency + 16) + 64;

// A frame start accepted within 222 cycles of the mark (framer delay and detection latency)
// was buffered before it, so it does not count.
longint unsigned stress_mark_cycle;
longint unsigned stress_mark_sink;
int unsigned stress_mark_beat;

function automatic void stress_mark();
  stress_mark_cycle = cycle;
  stress_mark_sink  = sink.cycle;
  stress_mark_beat  = sink.beats.size();
endfunction

task automatic stress_wait_frame(string what);
  int unsigned seen = stress_mark_beat;
  forever begin
    while (sink.beats.size() > seen) begin
      if (sink.beats[seen].user[0] &&
          sink.beats[seen].cycle > stress_mark_sink + 2 * (FramerDelay + DetectLatency)) begin
        $display("%s: first frame %0d cycles after cycle %0d", what,
                 sink.beats[seen].cycle - stress_mark_sink, stress_mark_cycle);
        return;
      end
      seen++;
    end
    if (cycle > stress_mark_cycle + StressRecovery) begin
      fail($sformatf(
           "%s: no frame within %0d cycles of cycle %0d", what, StressRecovery, stress_mark_cycle));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic stress_wait_drained(string what);
  int unsigned count = 0;
  while (axis.tvalid !== 1'b0 && count < 4000) begin
    @(posedge clk);
    count++;
  end
  if (axis.tvalid !== 1'b0) fail($sformatf("%s: tvalid still high 4,000 cycles on", what));
endtask

// frames of the whole run against the transmitted bits: every frame starts where the beats
// before it end, unless it carries the overflow flag, and the beats missing at the overflow
// flags add up to CNT_LOST_BEATS. A frame cut to fewer than 5 beats can hold too few bits
// that are not erased to be placed, so it counts with the gap.
task automatic stress_check_continuity(nrc_stream_checker frames, nrc_ber_meter meter,
                                       output int unsigned lost);
  int last = -1;
  lost = 0;
  for (int f = 0; f < frames.first_beat_of.size(); f++) begin
    int beat = frames.first_beat_of[f];
    int stop = f + 1 < frames.first_beat_of.size() ? frames.first_beat_of[f+1] : sink.beats.size();
    longint gap;
    int beats_between;
    if (meter.frame_position[f] < 0) begin
      if (stop - beat >= 5)
        fail($sformatf("frame %0d of %0d beats does not match the transmitted bits", f, stop - beat
             ));
      continue;
    end
    if (last >= 0) begin
      gap = meter.frame_position[f] - meter.frame_position[last];
      beats_between = beat - frames.first_beat_of[last];
      if (sink.beats[beat].user[4]) begin
        if (gap % (16 * frame_beats) != 0)
          fail($sformatf("overflow frame %0d off the grid by %0d bits", f, gap % (16 * frame_beats)
               ));
        lost += int'(gap / 16) - beats_between;
      end else if (!sink.beats[beat].user[1] && gap != longint'(16 * beats_between)) begin
        fail($sformatf(
             "frame %0d starts %0d bits after frame %0d, %0d beats earlier, without an overflow flag",
             f,
             gap,
             last,
             beats_between
             ));
      end
    end
    last = f;
  end
endtask

// random backpressure phases, long stalls with and without overflow
task automatic test_stress_backpressure();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  logic [31:0] lost_before;
  int unsigned lost_by_bits;
  int unsigned overflow_stalls = 0;
  int unsigned quiet_stalls = 0;
  int unsigned edge_phases = 0;
  int unsigned phases = 0;
  start_read_traffic("stress_bp", 0, 32);
  stress_watch = 1'b1;
  wait_beats(2 * frame_beats, 20000, "stress_bp before the first phase");

  // the longest phase ends before the source does
  while (u_afe.lines + 20000 < stress_source_lines()) begin
    int unsigned kind = $urandom_range(6);
    int unsigned length;
    phases++;
    case (kind)
      0: begin
        sink.ready_percent = 100;
        core_clocks(200 + $urandom_range(2000));
      end
      1: begin
        sink.ready_percent = 5 + $urandom_range(90);
        core_clocks(500 + $urandom_range(4000));
        sink.ready_percent = 100;
      end
      2: begin
        stress_toggle = 1'b1;
        core_clocks(200 + $urandom_range(3000));
        stress_toggle = 1'b0;
        sink.hold = 1'b0;
      end
      3: begin
        repeat (5 + $urandom_range(
            40
        )) begin
          sink.hold = 1'b1;
          core_clocks(1 + $urandom_range(60));
          sink.hold = 1'b0;
          core_clocks(1 + $urandom_range(20));
        end
      end
      4: begin
        // a stall to just short of full, then tready in 2 to 5 % of cycles, so the buffer
        // sits at the full mark and drops beats now and then
        sink.ready_percent = 100;
        core_clocks(600);
        edge_phases++;
        sink.hold = 1'b1;
        core_clocks(7800 + $urandom_range(600));
        sink.ready_percent = 2 + $urandom_range(3);
        sink.hold = 1'b0;
        core_clocks(2000 + $urandom_range(4000));
        sink.ready_percent = 100;
      end
      default: begin
        // The buffer is drained first, so a stall of 7,500 cycles (234 beats) cannot fill it
        // and one of 9,200 cycles or more must. Lengths in between are not drawn. The drain
        // also waits out one frame (1,024 cycles), because after an overflow the rest of the
        // frame is discarded and counted as lost even once tready is back.
        sink.ready_percent = 100;
        core_clocks(1700);
        read_beam("CNT_LOST_BEATS", lost_before);
        if ($urandom_range(1)) length = 300 + $urandom_range(7200);
        else length = 9200 + $urandom_range(6800);
        sink.hold = 1'b1;
        core_clocks(length);
        // The level counts the beats in flight and in the output register beside the 256 of
        // the RAM (output buffer unit specification), so a full buffer reads 256 to 258.
        read_beam("OUTBUF_LEVEL", value);
        if (value > 258) fail($sformatf("OUTBUF_LEVEL %0d, over 258 beats", value));
        if (length >= 9200 && value < 256)
          fail($sformatf("OUTBUF_LEVEL %0d after a stall of %0d cycles", value, length));
        read_beam("CNT_LOST_BEATS", value);
        sink.hold = 1'b0;
        $display("stress_bp: stall of %0d cycles, %0d beats lost", length, value - lost_before);
        if (length >= 9200) begin
          overflow_stalls++;
          if (value == lost_before)
            fail($sformatf("no beat lost in a stall of %0d cycles", length));
        end else begin
          quiet_stalls++;
          if (value != lost_before)
            fail($sformatf("%0d beats lost in a stall of %0d cycles", value - lost_before, length));
        end
      end
    endcase
  end
  sink.ready_percent = 100;
  core_clocks(1200);

  frames = check_stream();
  meter  = measure_ber(frames);
  stress_check_continuity(frames, meter, lost_by_bits);
  $display("stress_bp: %0d phases, %0d stalls with overflow, %0d without, %0d at the full mark",
           phases, overflow_stalls, quiet_stalls, edge_phases);
  if (edge_phases == 0 ? frames.overflows != overflow_stalls : frames.overflows < overflow_stalls)
    fail($sformatf(
         "%0d frames flagged overflow after %0d overflowing stalls",
         frames.overflows,
         overflow_stalls
         ));
  read_beam("CNT_LOST_BEATS", value);
  if (value != lost_by_bits)
    fail($sformatf(
         "CNT_LOST_BEATS %0d, %0d beats missing by the transmitted bits", value, lost_by_bits));
  read_beam("EVENT", value);
  if (value[0] != (lost_by_bits != 0))
    fail($sformatf("EVENT.overflow %b after %0d lost beats", value[0], lost_by_bits));
  bittrue_compare();
endtask

// input lines of the channel, 2 per bit at 4x
function automatic longint unsigned stress_source_lines();
  nrc_ber_meter source = new();
  if (!source.load({run_dir, "/channel.bits"})) $fatal(1, "transmitted bits not readable");
  return 2 * longint'(source.tx.size());
endfunction

// register writes of firmware under traffic
bit stress_enabled;
logic [3:0] stress_cutoff;
longint unsigned stress_swap_from;
longint unsigned stress_swap_until;
logic [31:0] stress_lms;
logic [31:0] stress_fe_ctrl;
logic [31:0] stress_settle;
logic [31:0] stress_event_en;

localparam logic [31:0] StressCalStart = 32'h0000_0105;
localparam logic [31:0] StressCalAbort = 32'h0000_0002;
localparam logic [31:0] StressQmStart = 32'h0000_0A01;
localparam int unsigned StressAfeLatency = 24;

function automatic bit stress_swap_pending(longint unsigned at);
  return at >= stress_swap_from && at <= stress_swap_until;
endfunction

// RW-I writes carry the values in force, so an accepted one leaves the read unchanged
task automatic stress_held_write(bit expected);
  bit error;
  longint unsigned at;
  logic [31:0] value;
  case ($urandom_range(
      3
  ))
    0: begin
      stress_write(global_addr("SYNC_PATTERN"), SyncPattern, error, at);
      stress_expect("SYNC_PATTERN write", error, expected, at);
    end
    1: begin
      stress_write(global_addr("FRAME_LEN"), frame_beats, error, at);
      stress_expect("FRAME_LEN write", error, expected, at);
    end
    2: begin
      stress_write(global_addr("SOVA"), reset_of("SOVA"), error, at, 4'($urandom));
      stress_expect("SOVA write", error, expected, at);
    end
    default: begin
      stress_write(global_addr("FE_QUIET"), reset_of("FE_QUIET"), error, at);
      stress_expect("FE_QUIET write", error, expected, at);
    end
  endcase
  read_reg("FRAME_LEN", value);
  if (value !== frame_beats) fail($sformatf("FRAME_LEN reads %h", value));
endtask

task automatic stress_swap();
  bit error;
  longint unsigned at;
  logic [3:0] cutoff = 4'(8 + $urandom_range(1));
  int tap = $urandom_range(1) ? 0 : int'($urandom_range(12)) - 6;
  logic [31:0] coefficient = 32'(10'(tap));
  bit pending;

  stress_write(beam_addr("PEQ_SHADOW", 1), coefficient, error, at);
  stress_expect("PEQ_SHADOW[1] write", error, stress_swap_pending(at), at);
  stress_write(beam_addr("PEQ_SWAP"), {20'h0, cutoff, 8'h01}, error, at);
  pending = stress_swap_pending(at);
  stress_expect("PEQ_SWAP write", error, pending, at);
  if (!error) begin
    int unsigned delay = cutoff != stress_cutoff ? StressAfeLatency : 0;
    stress_swap_from  = at + 2;
    stress_swap_until = at + 1 + delay;
    stress_cutoff     = cutoff;
  end

  // a second write soon after lands inside or outside the pending swap
  stress_write(beam_addr("PEQ_SHADOW", 1), 32'h0, error, at);
  stress_expect("PEQ_SHADOW[1] write after a swap", error, stress_swap_pending(at), at);
endtask

int unsigned stress_full_flushes = 0;

// a quarter of the flushes come with the stream stalled long enough to fill the buffer
task automatic stress_flush();
  bit error;
  longint unsigned at;
  int unsigned closed;
  bit full = $urandom_range(3) == 0;
  if (full) begin
    stress_full_flushes++;
    sink.hold = 1'b1;
    core_clocks(8000 + $urandom_range(4000));
  end
  stress_write(global_addr("CTRL"), 32'h0, error, at);
  stress_expect("CTRL write clearing beam_en", error, 1'b0, at);
  stress_enabled = 1'b0;
  if (full) begin
    core_clocks($urandom_range(300));
    sink.hold = 1'b0;
  end

  // the beat that closes the open frame leaves the framer some cycles after the write
  core_clocks(200);
  stress_wait_drained("flush");
  closed = sink.beats.size();
  if (closed > 0 && !sink.beats[closed-1].last) fail("stream left open after the disable");
  if ($urandom_range(1)) stress_held_write(1'b0);
  if ($urandom_range(2) == 0) begin
    stress_write(global_addr("FRAME_CTRL"), reset_of("FRAME_CTRL") & ~32'h1, error, at);
    stress_expect("FRAME_CTRL write while disabled", error, 1'b0, at);
    stress_write(global_addr("FRAME_CTRL"), reset_of("FRAME_CTRL"), error, at);
    stress_expect("FRAME_CTRL write while disabled", error, 1'b0, at);
  end
  core_clocks($urandom_range(1500));
  if (sink.beats.size() != closed)
    fail($sformatf("%0d beats while the beam was disabled", sink.beats.size() - closed));
  stress_mark();
  stress_write(global_addr("CTRL"), 32'h0000_0100, error, at);
  stress_expect("CTRL write setting beam_en", error, 1'b0, at);
  stress_enabled = 1'b1;
  stress_wait_frame("enable after a flush");
endtask

// owned writes while the sequencer runs; they are judged once the abort shows whether the
// run was still busy
task automatic stress_calibration();
  bit error;
  longint unsigned started;
  longint unsigned at;
  logic [31:0] value;
  bit outcomes[$];
  string names[$];
  bit accepted_seen = 1'b0;

  stress_mark();
  stress_write(global_addr("CAL_CTRL"), StressCalStart, error, started);
  stress_expect("CAL_CTRL start", error, 1'b0, started);
  repeat (1 + $urandom_range(
      4
  )) begin
    core_clocks(20 + $urandom_range(600));
    case ($urandom_range(
        5
    ))
      0: begin
        stress_write(global_addr("LMS"), stress_lms & ~32'h1, error, at);
        names.push_back("LMS");
      end
      1: begin
        stress_write(global_addr("FE_CTRL"), stress_fe_ctrl & ~32'h3, error, at);
        names.push_back("FE_CTRL");
      end
      2: begin
        stress_write(global_addr("CTRL"), 32'h0, error, at);
        names.push_back("CTRL");
      end
      3: begin
        stress_write(beam_addr("PEQ_SHADOW", 2), 32'h4, error, at);
        names.push_back("PEQ_SHADOW[2]");
      end
      4: begin
        stress_write(global_addr("CAL_SETTLE"), stress_settle ^ 32'h1, error, at);
        names.push_back("CAL_SETTLE");
      end
      default: begin
        stress_write(global_addr("QM_CTRL"), StressQmStart, error, at);
        names.push_back("QM_CTRL");
      end
    endcase
    outcomes.push_back(error);
    if ($urandom_range(3) == 0) begin
      stress_write(global_addr("CAL_CTRL"), 32'h0000_0104, error, at);
      stress_expect("CAL_CTRL write without an action bit", error, 1'b0, at);
    end
  end
  stress_write(global_addr("CAL_CTRL"), StressCalAbort, error, at);
  stress_expect("CAL_CTRL abort", error, 1'b0, at);

  // An acquisition run has nothing to restore, so busy falls in the cycle after the abort
  // pulse. A run that ended on its own reads done.
  read_reg("CAL_STATUS", value);
  $display("calibration: CAL_STATUS %h after the abort, %0d cycles after the start", value,
           at - started);
  if (value[0]) fail($sformatf("CAL_STATUS %h, busy after an abort without restore", value));
  if (!value[1] && !value[2]) fail($sformatf("CAL_STATUS %h, neither done nor fail", value));
  foreach (outcomes[i]) begin
    if (!value[1] && !outcomes[i])
      fail($sformatf("%s write accepted while the sequencer was busy", names[i]));
    if (accepted_seen && outcomes[i])
      fail($sformatf("%s write refused after an earlier owned write was accepted", names[i]));
    if (!outcomes[i]) begin
      accepted_seen = 1'b1;
      if (names[i] == "LMS") stress_lms = stress_lms & ~32'h1;
      if (names[i] == "FE_CTRL") stress_fe_ctrl = stress_fe_ctrl & ~32'h3;
      if (names[i] == "CTRL") stress_enabled = 1'b0;
      if (names[i] == "CAL_SETTLE") stress_settle = stress_settle ^ 32'h1;
    end
  end

  // refused writes changed nothing
  read_reg("LMS", value);
  if (value !== stress_lms) fail($sformatf("LMS reads %h, expected %h", value, stress_lms));
  read_reg("FE_CTRL", value);
  if (value !== stress_fe_ctrl)
    fail($sformatf("FE_CTRL reads %h, expected %h", value, stress_fe_ctrl));
  read_reg("CAL_SETTLE", value);
  if (value !== stress_settle)
    fail($sformatf("CAL_SETTLE reads %h, expected %h", value, stress_settle));
  read_reg("CTRL", value);
  if (value !== (stress_enabled ? 32'h100 : 32'h0))
    fail($sformatf("CTRL reads %h with the beam %s", value, stress_enabled ? "on" : "off"));

  // back to a running beam with every loop on
  stress_write(global_addr("LMS"), reset_of("LMS"), error, at);
  stress_expect("LMS write after the run", error, 1'b0, at);
  stress_lms = reset_of("LMS");
  stress_write(global_addr("FE_CTRL"), reset_of("FE_CTRL"), error, at);
  stress_expect("FE_CTRL write after the run", error, 1'b0, at);
  stress_fe_ctrl = reset_of("FE_CTRL");
  if (!stress_enabled) begin
    core_clocks(200);
    stress_wait_drained("disable after the run");
    stress_mark();
    stress_write(global_addr("CTRL"), 32'h0000_0100, error, at);
    stress_expect("CTRL write after the run", error, 1'b0, at);
    stress_enabled = 1'b1;
  end
  stress_wait_frame("calibration run");
endtask

// irq_o and IRQ_STATUS against EVENT and EVENT_EN. Events are only set between the two
// reads of EVENT, so a bit in the first read must raise the interrupt and none in the
// second must keep it low.
task automatic stress_check_irq();
  logic [31:0] first;
  logic [31:0] second;
  logic [31:0] status;
  logic pin;
  read_beam("EVENT", first);
  read_reg("IRQ_STATUS", status);
  bus_clocks(4);
  core_clocks(2);
  pin = irq;
  read_beam("EVENT", second);
  if ((first & stress_event_en) != 0 && (status[0] !== 1'b1 || pin !== 1'b1))
    fail($sformatf(
         "EVENT %h EVENT_EN %h: IRQ_STATUS %h irq_o %b", first, stress_event_en, status, pin));
  if ((second & stress_event_en) == 0 && (status !== 32'h0 || pin !== 1'b0))
    fail($sformatf(
         "EVENT %h EVENT_EN %h: IRQ_STATUS %h irq_o %b", second, stress_event_en, status, pin));
  if ((first & ~second) != 0)
    fail($sformatf("EVENT bits %h cleared without a write", first & ~second));
endtask

task automatic test_stress_registers();
  nrc_stream_checker frames;
  bit error;
  longint unsigned at;
  logic [31:0] value;
  int unsigned operations = plusarg_int("operations", 10);
  bit calibration = plusarg_int("calibration", 1) != 0;
  int unsigned done_count = 0;
  longint unsigned source_lines;
  start_read_traffic("stress_regs", 0, 32);
  stress_watch      = 1'b1;
  stress_enabled    = 1'b1;
  stress_cutoff     = 4'd8;
  stress_swap_from  = 0;
  stress_swap_until = 0;
  stress_lms        = reset_of("LMS");
  stress_fe_ctrl    = reset_of("FE_CTRL");
  stress_event_en   = 32'h0;
  read_reg("CAL_SETTLE", stress_settle);
  sink.ready_percent = 70 + $urandom_range(30);
  stress_mark();
  stress_wait_frame("start");
  source_lines = stress_source_lines();

  // an operation with its recovery takes up to about 16,000 cycles
  while (u_afe.lines + 16000 < source_lines) begin
    // the held writes and the swaps are drawn twice as often, for their refusals
    int unsigned kind = $urandom_range(11);
    if (kind >= 10) kind -= 9;
    done_count++;
    case (kind)
      0: stress_flush();
      1: stress_held_write(stress_enabled);
      2: stress_swap();
      3: begin
        stress_write(global_addr("LMS"), stress_lms & ~32'h1, error, at);
        stress_expect("LMS write", error, 1'b0, at);
        core_clocks($urandom_range(3000));
        stress_write(global_addr("LMS"), stress_lms, error, at);
        stress_expect("LMS write", error, 1'b0, at);
      end
      4: begin
        logic [31:0] loops = stress_fe_ctrl & ~32'($urandom_range(1, 3));
        stress_write(global_addr("FE_CTRL"), loops, error, at);
        stress_expect("FE_CTRL write", error, 1'b0, at);
        core_clocks($urandom_range(2000));
        stress_write(global_addr("FE_CTRL"), stress_fe_ctrl, error, at);
        stress_expect("FE_CTRL write", error, 1'b0, at);
      end
      5: begin
        stress_write(global_addr("QM_CTRL"), StressQmStart, error, at);
        stress_expect("QM_CTRL start", error, 1'b0, at);
      end
      6: begin
        if (calibration) stress_calibration();
        else stress_flush();
      end
      7: begin
        stress_event_en = $urandom & 32'h3F;
        stress_write(beam_addr("EVENT_EN"), stress_event_en, error, at);
        stress_expect("EVENT_EN write", error, 1'b0, at);
        stress_write(beam_addr("EVENT"), $urandom & 32'h3F, error, at, 4'($urandom));
        stress_expect("EVENT write", error, 1'b0, at);
      end
      8: begin
        stress_write(beam_addr("CNT_CLEAR"), $urandom & 32'h3F, error, at);
        stress_expect("CNT_CLEAR write", error, 1'b0, at);
      end
      default: begin
        stress_write(16'h0F94 + 16'(4 * $urandom_range(26)), $urandom, error, at);
        stress_expect("write of an unmapped preset address", error, 1'b1, at);
      end
    endcase
    stress_check_irq();
    core_clocks($urandom_range(1000));
  end
  $display("stress_regs: %0d operations, %0d writes refused as expected, stream at %0d beats",
           done_count, stress_refusals, sink.beats.size());
  if (done_count < operations)
    fail($sformatf("%0d operations, fewer than %0d before the channel ended", done_count, operations
         ));

  // the last frames after every operation
  stress_mark();
  stress_wait_frame("end");
  read_beam("STATUS", value);
  if (value[3] !== 1'b1) fail($sformatf("STATUS %h, no phase lock at the end", value));
  wait_channel_end();
  frames = check_stream();
  $display("stress_regs: %0d flushes with a full buffer", stress_full_flushes);
  if (frames.overflows != 0 && stress_full_flushes == 0) fail("overflow under register traffic");
  bittrue_compare();
endtask

// core and bus resets at random cycles under traffic and accesses
bit stress_traffic_stop;
bit stress_traffic_done;
bit stress_init_writes;
int unsigned stress_traffic_okay;
int unsigned stress_traffic_refused;
logic [31:0] stress_init_values[$];

// FE_INIT may end with the value of the last OKAY write or of a write abandoned after it
task automatic stress_bus_traffic();
  apb_status_e status;
  logic [31:0] value;
  stress_traffic_done = 1'b0;
  while (!stress_traffic_stop) begin
    if (!presetn) begin
      wait (presetn || stress_traffic_stop);
      continue;
    end
    case ($urandom_range(
        3
    ))
      0: begin
        if (stress_init_writes) begin
          value = $urandom & 32'hFFFF;
          bus.write(beam_addr("FE_INIT"), value, status);
          if (status == APB_OKAY) stress_init_values = '{value};
          else if (status == APB_ABANDONED) stress_init_values.push_back(value);
        end else bus.read(beam_addr("FE_INIT"), value, status);
      end
      1: bus.write(beam_addr("EVENT_EN"), $urandom & 32'h3F, status);
      2: begin
        bus.read(global_addr("ID"), value, status);
        if (status == APB_OKAY && value !== IdValue) fail($sformatf("ID reads %h", value));
        if (status == APB_SLVERR && value !== '0)
          fail($sformatf("PSLVERR read returned %h", value));
      end
      default: begin
        bus.read(beam_addr("STATUS"), value, status);
        if (status == APB_SLVERR && value !== '0)
          fail($sformatf("PSLVERR read returned %h", value));
      end
    endcase
    if (status == APB_OKAY) stress_traffic_okay++;
    else if (status == APB_SLVERR) stress_traffic_refused++;
    else if (status != APB_ABANDONED) fail($sformatf("traffic access ended %s", status.name()));
  end
  stress_traffic_done = 1'b1;
endtask

function automatic bit stress_init_expected(logic [31:0] value);
  foreach (stress_init_values[i]) if (value === stress_init_values[i]) return 1'b1;
  return 1'b0;
endfunction

task automatic test_stress_resets();
  nrc_stream_checker frames;
  logic [31:0] value;
  int unsigned resets = plusarg_int("resets", 4);
  int unsigned core_resets = 0;
  int unsigned bus_resets = 0;
  int first_after = 0;
  start_read_traffic("stress_reset", 0, 32);
  stress_watch = 1'b1;
  sink.ready_percent = 60 + $urandom_range(40);
  stress_mark();
  stress_wait_frame("start");

  for (int i = 0; i < resets; i++) begin
    // each kind at least once
    bit core = i == 0 ? $urandom_range(
        1
    ) : i == resets - 1 ? core_resets == 0 :
        i == resets - 2 && bus_resets == 0 ? 1'b0 : $urandom_range(
        1
    );
    int unsigned length;
    int unsigned beats_before;
    logic [31:0] value_before;
    stress_traffic_stop = 1'b0;
    stress_init_writes  = 1'b1;
    read_beam("FE_INIT", value_before);
    stress_init_values = '{value_before};
    fork
      stress_bus_traffic();
    join_none
    core_clocks(200 + $urandom_range(3000));

    // half the core resets meet a stalled stream, some with the buffer full and dropping
    if (core && $urandom_range(1)) begin
      sink.hold = 1'b1;
      core_clocks($urandom_range(10000));
    end
    beats_before = sink.beats.size();
    if (core) begin
      length = $urandom_range(3) == 0 ? 0 : 1 + $urandom_range(40);
      $display("stress_reset: core reset of %0d cycles at cycle %0d, stream %s", length, cycle,
               sink.hold ? "stalled" : "running");
      stress_init_writes = 1'b0;
      assert_core_reset();

      // every event register clears, and the disabled beam raises no new event
      fork
        begin
          #(ClkPeriod + 3 * pclk_period + 10);
          if (irq !== 1'b0) fail("irq_o high one core and three bus clocks into a core reset");
        end
      join_none
      if (length == 0) #(ClkPeriod / 3);
      else core_clocks(length);
      restart_traces();
      sink.hold = 1'b0;
      release_core_reset();
      core_resets++;
    end else begin
      length = $urandom_range(3) == 0 ? 0 : 1 + $urandom_range(12);
      $display("stress_reset: bus reset of %0d bus cycles at cycle %0d", length, cycle);
      assert_bus_reset();
      if (length == 0) #(pclk_period / 3);
      else bus_clocks(length);
      release_bus_reset();
      bus_resets++;
    end
    core_clocks(50 + $urandom_range(300));
    stress_traffic_stop = 1'b1;
    wait (stress_traffic_done);

    // first access right after the traffic, retried while the reset epoch refuses it
    if (core) begin
      apb_status_e status;
      int unsigned tries = 0;
      do begin
        bus.read(global_addr("CTRL"), value, status);
        tries++;
      end while (status == APB_SLVERR && tries < 4);
      if (status != APB_OKAY || value !== 32'h0)
        fail($sformatf("CTRL after a core reset ended %s with %h", status.name(), value));
      read_beam("FE_INIT", value);
      if (value !== reset_of("FE_INIT")) fail($sformatf("FE_INIT %h after a core reset", value));
      first_after = sink.beats.size();
      stress_mark();
      configure_read(0, 32);
      stress_wait_frame("restart after a core reset");
    end else begin
      read_reg("CTRL", value);
      if (value !== 32'h100) fail($sformatf("CTRL %h after a bus reset", value));
      read_reg("SYNC_PATTERN", value);
      if (value !== SyncPattern) fail($sformatf("SYNC_PATTERN %h after a bus reset", value));
      read_beam("FE_INIT", value);
      if (!stress_init_expected(value))
        fail($sformatf("FE_INIT %h after a bus reset, not the last accepted write", value));
      write_beam("FE_INIT", reset_of("FE_INIT"));
      if (sink.beats.size() <= beats_before) begin
        int unsigned count = 0;
        while (sink.beats.size() <= beats_before && count < 2000) begin
          core_clocks(1);
          count++;
        end
        if (sink.beats.size() <= beats_before) fail("the stream stopped at a bus reset");
      end
    end
  end
  $display("stress_reset: %0d core and %0d bus resets, %0d accesses OKAY, %0d PSLVERR",
           core_resets, bus_resets, stress_traffic_okay, stress_traffic_refused);

  // the read after the last core reset runs to the end and passes the replay
  wait_channel_end();
  frames = check_stream(first_after);
  if (frames.full_frames < 4) fail("fewer than 4 frames after the last core reset");
  if (frames.overflows != 0 || frames.unsynced != 0 || frames.truncated != 0)
    fail("overflow, truncated or unsynchronized frames after the last core reset");
  bittrue_compare();
endtask

task automatic run_stress_test(string name);
  case (name)
    "stress_bp": test_stress_backpressure();
    "stress_regs": test_stress_registers();
    default: test_stress_resets();
  endcase
endtask
