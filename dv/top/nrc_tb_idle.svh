// included in the top-level testbenches after nrc_tb_reset.svh and the build's beam_strobe,
// beam_outputs_idle and beam_outputs_text functions

localparam logic [31:0] IdleCodes = 32'h0008_0080;

// outputs of the beams in idle_mask, watched while idle_watch is set
bit idle_watch = 1'b0;
logic [7:0] idle_mask;
int unsigned idle_faults;
longint unsigned strobe_count[ResetBeams];

always @(posedge clk) begin
  for (int b = 0; b < ResetBeams; b++) begin
    if (beam_strobe(b) === 1'b1) strobe_count[b]++;
    if (idle_watch && idle_mask[b] && rst_n === 1'b1 && !beam_outputs_idle(b)) begin
      idle_faults++;
      if (idle_faults <= 4) fail($sformatf("idle beam %0d: %s", b, beam_outputs_text(b)));
    end
  end
end

task automatic read_idle_counts(int beam, output logic [31:0] counts[$]);
  logic [31:0] value;
  counts.delete();
  bus.read_ok(16'(reg_addr("EVENT", 0, beam)), value);
  counts.push_back(value);
  foreach (counter_names[i]) begin
    bus.read_ok(16'(reg_addr(counter_names[i], 0, beam)), value);
    counts.push_back(value);
  end
endtask

// The beams in mask stay idle for span core cycles while adc_i carries the channel, then show
// their idle registers. EVENT and the counters must not move, and read 0 after a core reset.
task automatic check_idle_beams(string when, logic [7:0] mask, bit after_core_reset,
                                int unsigned span = 3000);
  logic [31:0] value;
  logic [31:0] earlier[ResetBeams][$];
  logic [31:0] after[$];
  for (int b = 0; b < ResetBeams; b++) if (mask[b]) read_idle_counts(b, earlier[b]);

  idle_mask   = mask;
  idle_faults = 0;
  idle_watch  = 1'b1;
  core_clocks(span);
  idle_watch = 1'b0;
  if (idle_faults != 0)
    fail($sformatf("%s: %0d beam cycles not idle in %0d cycles", when, idle_faults, span));

  bus.read_ok(16'(reg_addr("CTRL", 0)), value);
  if ((value[15:8] & mask) != 0 || (after_core_reset && value !== '0))
    fail($sformatf("%s: CTRL reads %h", when, value));
  for (int b = 0; b < ResetBeams; b++) begin
    if (!mask[b]) continue;
    bus.read_ok(16'(reg_addr("STATUS", 0, b)), value);
    if (value[9:0] != 0) fail($sformatf("%s: idle beam %0d STATUS %h", when, b, value));
    bus.read_ok(16'(reg_addr("CODES", 0, b)), value);
    if (value !== IdleCodes) fail($sformatf("%s: idle beam %0d CODES %h", when, b, value));
    bus.read_ok(16'(reg_addr("OUTBUF_LEVEL", 0, b)), value);
    if (value !== '0) fail($sformatf("%s: idle beam %0d OUTBUF_LEVEL %0d", when, b, value));
    read_idle_counts(b, after);
    foreach (after[i]) begin
      if (after[i] !== earlier[b][i] || (after_core_reset && after[i] !== '0))
        fail($sformatf(
             "%s: idle beam %0d %s reads %h, %h before the idle span",
             when,
             b,
             i == 0 ? "EVENT" : counter_names[i-1],
             after[i],
             earlier[b][i]
             ));
    end
  end
  $display("%s: beams %b idle for %0d cycles", when, mask, span);
endtask

// outcome of the first access after a reset, a write of an RW-I setting
task automatic check_held_write(string when, string name, logic [31:0] data, apb_status_e status,
                                apb_status_e expected, logic [31:0] earlier);
  logic [31:0] value;
  bus.read_ok(16'(reg_addr(name, 0)), value);
  $display("%s: write of %s as the first access ended %s, reads %h", when, name, status.name(),
           value);
  if (status != expected)
    fail($sformatf(
         "%s: write of %s ended %s, expected %s", when, name, status.name(), expected.name()));
  if (value !== (expected == APB_OKAY ? data : earlier))
    fail($sformatf("%s: %s reads %h after the write of %h", when, name, value, data));
endtask

// the beams in mask enabled; each must strobe and stream again
task automatic run_beams(string when, logic [7:0] mask, int unsigned limit = 16000);
  longint unsigned strobes[ResetBeams];
  int unsigned beats[ResetBeams];
  longint unsigned start = cycle;
  bit short;
  for (int b = 0; b < ResetBeams; b++) begin
    strobes[b] = strobe_count[b];
    beats[b]   = beat_count(b);
  end
  bus.write_ok(16'(reg_addr("CTRL", 0)), {16'h0, mask, 8'h00});
  do begin
    @(posedge clk);
    short = 1'b0;
    for (int b = 0; b < ResetBeams; b++) if (mask[b] && beat_count(b) < beats[b] + 8) short = 1'b1;
  end while (short && cycle - start < limit);
  $display("%s: beams %b enabled, 8 beats each after %0d cycles", when, mask, cycle - start);
  for (int b = 0; b < ResetBeams; b++) begin
    if (!mask[b]) continue;
    if (strobe_count[b] == strobes[b]) fail($sformatf("%s: beam %0d made no strobe", when, b));
    if (beat_count(b) < beats[b] + 8)
      fail($sformatf(
           "%s: beam %0d gave %0d beats in %0d cycles", when, b, beat_count(b) - beats[b], limit));
  end
endtask

// A core reset, a bus reset or both while the enabled beams stream and writes run on the bus
task automatic idle_reset(bit core, bit bus_side, logic [15:0] traffic_addr);
  reset_traffic_stop = 1'b0;
  fork
    reset_write_traffic(traffic_addr, 32'h3F);
  join_none
  bus_clocks(20 + $urandom_range(8));
  fork
    if (core) begin
      #($urandom_range(ClkPeriod - 1));
      rst_n = 1'b0;
    end
    if (bus_side) begin
      #($urandom_range(pclk_period - 1));
      presetn = 1'b0;
    end
  join
  core_clocks(1 + $urandom_range(30));
  bus_clocks(1 + $urandom_range(4));
  stop_reset_traffic();
endtask

// Releases the resets that idle_reset asserted, then makes the first access, a write of an RW-I
// setting. After a core reset it starts once 6 clk_i and 4 pclk_i cycles have passed since the
// release, past the reset epoch, so it is the first access that must be executed. After a bus
// reset alone it starts in the first bus cycle after the release and waits for the core.
task automatic idle_release(bit core, bit bus_side, string name, logic [31:0] data,
                            output apb_status_e status);
  @(posedge pclk);
  fork
    if (core) begin
      #($urandom_range(ClkPeriod - 1));
      rst_n = 1'b1;
    end
    if (bus_side) begin
      #($urandom_range(pclk_period - 1));
      presetn = 1'b1;
    end
    begin
      if (core) begin
        wait (rst_n === 1'b1 && presetn === 1'b1);
        #(8 * ClkPeriod + 4 * pclk_period);
      end
      bus.write(16'(reg_addr(name, 0)), data, status);
    end
  join
endtask
