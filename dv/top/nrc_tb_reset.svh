// included in the top-level testbenches after ResetBeams is set

`include "nrc_tb_paths.svh"

typedef struct {
  string       name;
  int          index;
  int          beam;
  logic [15:0] addr;
  logic [31:0] reset;
  logic [31:0] compared;
  logic [31:0] defined;
  logic [31:0] trial;
  bit          writable;
  bit          counter;
  bit          early;
} map_entry_t;

map_entry_t register_map[$];

string counter_names[] = '{
    "CNT_SYNC_FOUND",
    "CNT_SYNC_MISSED",
    "CNT_SLIPS",
    "CNT_DROPPED_BITS",
    "CNT_LOST_BEATS",
    "CNT_DEFECTS"
};

function automatic void add_map(string name, int index, int beam, logic [31:0] reset,
                                logic [31:0] compared, logic [31:0] defined, bit writable = 0,
                                logic [31:0] trial = '0, bit early = 0, bit counter = 0);
  map_entry_t entry;
  entry.name     = name;
  entry.index    = index;
  entry.beam     = beam;
  entry.addr     = 16'(reg_addr(name, index, beam));
  entry.reset    = reset;
  entry.compared = compared;
  entry.defined  = defined;
  entry.writable = writable;
  entry.trial    = writable ? trial : reset;
  entry.early    = early;
  entry.counter  = counter;
  register_map.push_back(entry);
endfunction

// Every mapped register with its reset value. A writable register also gets a legal value
// away from its reset value, which keeps a channel with 512-bit frames and the test mark
// readable. Live status fields are checked for undefined bits only.
function automatic void build_register_map();
  logic [31:0] ones = '1;
  logic [ 7:0] beam_bits = 8'((1 << ResetBeams) - 1);
  register_map.delete();

  add_map("ID", 0, -1, 32'h4E52_4443, ones, ones);
  add_map("BUILD", 0, -1, {8'h00, 8'd47, 8'(DetectLatency), 8'(ResetBeams)}, ones, ones);
  add_map("CTRL", 0, -1, 32'h0, ones, {16'h0, beam_bits, 8'h01}, 1, {16'h0, beam_bits, 8'h00});
  add_map("IRQ_STATUS", 0, -1, 32'h0, ones, 32'(beam_bits), 0, '0, 1);
  add_map("FE_CTRL", 0, -1, 32'h1860_8223, ones, 32'hFFFF_FF73, 1, 32'h1960_8223);
  add_map("FE_GAIN", 0, -1, 32'h0000_7262, ones, 32'h0000_FFFF, 1, 32'h0000_7263);
  add_map("FE_DROPOUT", 0, -1, 32'h0000_1C2B, ones, 32'h0000_7FFF, 1, 32'h0000_1C2C);
  add_map("FE_OFFTRACK", 0, -1, 32'h2030_04A0, ones, 32'hFFFF_0FFF, 1, 32'h2031_04A0);
  add_map("FE_DEFECT", 0, -1, 32'h0020_082F, ones, 32'h00FF_0FFF, 1, 32'h0021_082F);
  add_map("FE_QUIET", 0, -1, 32'h0000_5040, ones, 32'h0000_FFFF, 1, 32'h0000_5141);
  add_map("TIM_CTRL", 0, -1, 32'h0004_0003, ones, 32'h00FF_FF03, 1, 32'h0005_0003);
  add_map("TIM_GAIN", 0, -1, 32'h0C09_0502, ones, 32'h1F1F_1F1F, 1, 32'h0D09_0502);
  add_map("TIM_LOCK", 0, -1, 32'h0D80_8006, ones, 32'h0FFF_FF0F, 1, 32'h0D80_8106);
  add_map("TIM_TRACK", 0, -1, 32'h0080_0580, ones, 32'h3FFF_1FFF, 1, 32'h0080_0581);
  add_map("PEQ_CFG", 0, -1, 32'h0080_0018, ones, 32'h03FF_003F, 1, 32'h0080_0019);
  add_map("TARGET", 0, -1, 32'h0002_0043, ones, 32'h0003_0FFF, 1, 32'h0002_0143);
  add_map("LMS", 0, -1, 32'h0014_0401, ones, 32'h001F_1F01, 1, 32'h0015_0401);
  add_map("SOVA", 0, -1, 32'h1C08_10A2, ones, 32'h3F3F_3FFF, 1, 32'h1C09_10A2);
  for (int k = 0; k < 11; k++)
  add_map("POSTEQ_INIT", k, -1, k == 5 ? 32'h4000 : 32'h0, ones, 32'h0000_FFFF, 1,
          32'(k == 5 ? 16'h3F00 : 16'(3 * k + 1)));
  add_map("SYNC_PATTERN", 0, -1, 32'hFF1C_7C3C, ones, ones, 1, 32'hF000_FFF0);
  add_map("SYNC_MASK", 0, -1, 32'hFFFF_FFFF, ones, ones, 1, 32'h7FFF_FFFF);
  add_map("FRAME_CTRL", 0, -1, 32'h0443_2001, ones, 32'h0F7F_3F01, 1, 32'h0442_2001);
  add_map("FRAME_LEN", 0, -1, 32'h0000_0040, ones, 32'h0000_00FF, 1, 32'h0000_0020);

  // calibration sequencer and quality monitor
  add_map("CAL_CTRL", 0, -1, 32'h0, ones, {16'h0, beam_bits, 8'h0C}, 1, {
          16'h0, beam_bits & 8'h05, 8'h0C});
  add_map("CAL_STATUS", 0, -1, 32'h0, ones, 32'h0000_FF77, 0, '0, 1);
  add_map("CAL_TMO_GAIN", 0, -1, 32'h0080_00C0, ones, ones, 1, 32'h0123_0456);
  add_map("CAL_TMO_TIMING", 0, -1, 32'h00B4_0140, ones, ones, 1, 32'h0234_0567);
  add_map("CAL_TMO_LMS", 0, -1, 32'h4000_0884, ones, ones, 1, 32'h3456_0789);
  add_map("CAL_SETTLE", 0, -1, 32'h0000_0200, ones, 32'h0000_FFFF, 1, 32'h0000_0321);
  add_map("CAL_SWEEP", 0, -1, 32'h0200_0001, ones, 32'h0FFF_FFFF, 1, 32'h0301_0103);
  for (int b = 0; b < 8; b++) add_map("CAL_RESULT", b, -1, 32'h0, ones, 32'hFFFF_0F7F, 0, '0, 1);
  add_map("QM_CTRL", 0, -1, 32'h0000_0A00, ones, 32'h0001_0F70, 1, 32'h0001_0500);
  add_map("QM_STATUS", 0, -1, 32'h0, 32'h0000_0007, 32'h0000_0007, 0, '0, 1);
  add_map("QM_JITTER", 0, -1, 32'h0, ones, 32'h0000_FFFF);
  add_map("QM_HIST_SEL", 0, -1, 32'h0, ones, 32'h0000_003F, 1, 32'h0000_0015);
  add_map("QM_HIST_DATA", 0, -1, 32'h0, ones, 32'h00FF_FFFF);
  add_map("QM_BIT_ERRORS", 0, -1, 32'h0, ones, ones);
  add_map("QM_ERROR_EVENTS", 0, -1, 32'h0, ones, ones);
  add_map("QM_BITS", 0, -1, 32'h0, ones, ones);

  // preset table
  for (int p = 0; p < 8; p++) begin
    for (int k = 0; k < 33; k++)
    add_map("PRESET_COEF", p * 33 + k, -1, k == 0 ? 32'h100 : 32'h0, ones, 32'h0000_03FF, 1,
            32'(10'(37 * p + 5 * k + 3)));
    add_map("PRESET_CUTOFF", p, -1, 32'h8, ones, 32'h0000_000F, 1, 32'(p));
  end

  // beam windows
  for (int b = 0; b < ResetBeams; b++) begin
    add_map("STATUS", 0, b, 32'h0, 32'h0000_7000, 32'h0000_73FF);
    add_map("EVENT", 0, b, 32'h0, ones, 32'h0000_003F, 0, '0, 1, 1);
    add_map("EVENT_EN", 0, b, 32'h0, ones, 32'h0000_003F, 1, 32'(6'h3E ^ 6'(b)));
    add_map("CODES", 0, b, 32'h0008_0000, 32'h000F_0000, 32'h000F_FFFF);
    add_map("FE_INIT", 0, b, 32'h0000_0080, ones, 32'h0000_FFFF, 1, 32'h0000_0384 + 32'(b));
    add_map("PEQ_SWAP", 0, b, 32'h0000_0800, ones, 32'h0000_0F00, 1, 32'h0000_0500);
    add_map("FREQ", 0, b, 32'h0, '0, 32'h000F_FFFF);
    add_map("FREQ_AVG", 0, b, 32'h0, '0, 32'h000F_FFFF);
    foreach (counter_names[i]) add_map(counter_names[i], 0, b, 32'h0, ones, ones, 0, '0, 1, 1);
    add_map("CNT_CLEAR", 0, b, 32'h0, ones, 32'h0);
    add_map("OUTBUF_LEVEL", 0, b, 32'h0, ones, 32'h0000_01FF, 0, '0, 1);
    for (int k = 0; k < 33; k++)
    add_map("PEQ_SHADOW", k, b, k == 0 ? 32'h100 : 32'h0, ones, 32'h0000_03FF, 1,
            32'(10'(5 * k + 3 + b)));
    for (int k = 0; k < 33; k++)
    add_map("PEQ_ACTIVE", k, b, k == 0 ? 32'h100 : 32'h0, ones, 32'h0000_03FF);
    for (int k = 0; k < 11; k++) add_map("POSTEQ_COEF", k, b, 32'h0, '0, 32'h0000_FFFF);
  end
endfunction

// register values read back from the whole map, early entries first
logic [31:0] map_values[$];

task automatic read_register_map();
  logic [31:0] value;
  map_values.delete();
  foreach (register_map[i]) map_values.push_back('x);
  for (int pass = 0; pass < 2; pass++) begin
    foreach (register_map[i]) begin
      if (register_map[i].early != (pass == 0)) continue;
      bus.read_ok(register_map[i].addr, value);
      map_values[i] = value;
    end
  end
endtask

function automatic string map_name(map_entry_t entry);
  string text = entry.beam < 0 ? entry.name : $sformatf("beam %0d %s", entry.beam, entry.name);
  if (entry.index != 0 || entry.name == "POSTEQ_INIT" || entry.name == "PEQ_SHADOW" ||
      entry.name == "PEQ_ACTIVE" || entry.name == "POSTEQ_COEF" || entry.name == "CAL_RESULT" ||
      entry.name == "PRESET_COEF" || entry.name == "PRESET_CUTOFF")
    text = $sformatf("%s[%0d]", text, entry.index);
  return text;
endfunction

// every register at its reset value, live fields within their defined bits
function automatic int check_map_reset(string when);
  int mismatches = 0;
  foreach (register_map[i]) begin
    map_entry_t entry = register_map[i];
    logic [31:0] value = map_values[i];
    if ((value & ~entry.defined) != 0 || ((value ^ entry.reset) & entry.compared) != 0) begin
      mismatches++;
      fail($sformatf(
           "%s: %s at %h reads %h, expected %h on bits %h, defined bits %h",
           when,
           map_name(
               entry
           ),
           entry.addr,
           value,
           entry.reset,
           entry.compared,
           entry.defined
           ));
    end
  end
  $display("%s: %0d registers read, %0d differ from the reset values", when, register_map.size(),
           mismatches);
  return mismatches;
endfunction

// Writes of every writable register with its trial value, the held settings with the beams
// disabled; CTRL ends with every built beam enabled.
task automatic write_register_trials();
  bus.write_ok(16'(reg_addr("CTRL", 0)), 32'h0);
  foreach (register_map[i]) begin
    if (!register_map[i].writable || register_map[i].name == "CTRL") continue;
    bus.write_ok(register_map[i].addr, register_map[i].trial);
  end
  bus.write_ok(16'(reg_addr("CTRL", 0)), 32'((1 << ResetBeams) - 1) << 8);
endtask

// every writable register at its trial value
function automatic int check_map_trials(string when);
  int mismatches = 0;
  foreach (register_map[i]) begin
    if (!register_map[i].writable || map_values[i] === register_map[i].trial) continue;
    mismatches++;
    fail($sformatf(
         "%s: %s at %h reads %h, written %h",
         when,
         map_name(
             register_map[i]
         ),
         register_map[i].addr,
         map_values[i],
         register_map[i].trial
         ));
  end
  return mismatches;
endfunction

// the test mark and 512-bit frames alone, for a quick restart after a core reset
task automatic write_stream_settings();
  bus.write_ok(16'(reg_addr("CTRL", 0)), 32'h0);
  foreach (register_map[i])
    if (register_map[i].name inside {"SYNC_PATTERN", "FRAME_LEN"})
      bus.write_ok(register_map[i].addr, register_map[i].trial);
  bus.write_ok(16'(reg_addr("CTRL", 0)), 32'((1 << ResetBeams) - 1) << 8);
endtask

// after a bus reset alone: writable registers and constants keep their values, except one
// register that may also hold a write cut by the reset, counters and events only grow
function automatic int check_map_kept(string when, const ref logic [31:0] earlier[$],
                                      input logic [15:0] cut_addr, input logic [31:0] cut_mask);
  int mismatches = 0;
  foreach (register_map[i]) begin
    map_entry_t entry = register_map[i];
    logic [31:0] value = map_values[i];
    bit good;
    if (entry.counter)
      good = entry.name == "EVENT" ? (value & earlier[i]) == earlier[i] : value >= earlier[i];
    else if (entry.addr == cut_addr) good = value == earlier[i] || (value & ~cut_mask) == 0;
    else if (entry.writable || (entry.compared == '1 && !entry.early)) good = value == earlier[i];
    else good = (value & ~entry.defined) == 0;
    if (!good) begin
      mismatches++;
      fail($sformatf(
           "%s: %s at %h reads %h, %h before", when, map_name(entry), entry.addr, value, earlier[i]
           ));
    end
  end
  $display("%s: %0d registers read, %0d changed", when, register_map.size(), mismatches);
  return mismatches;
endfunction

// irq_o falls within one core clock and three bus clocks of a core reset
int unsigned irq_high_at_reset = 0;

task automatic check_irq_fall();
  fork
    begin
      bit high = irq === 1'b1;
      #(ClkPeriod + 3 * pclk_period + 10);
      if (high) irq_high_at_reset++;
      if (irq !== 1'b0) fail("irq_o high one clk and three pclk cycles into a core reset");
    end
  join_none
endtask

// A swap to the trial shadow bank with cutoff code 5 in every beam, so that the core reset
// has an active bank and a cutoff code to restore.
task automatic swap_all_beams();
  logic [31:0] value;
  for (int b = 0; b < ResetBeams; b++) bus.write_ok(16'(reg_addr("PEQ_SWAP", 0, b)), 32'h0000_0501);
  core_clocks(64);
  for (int b = 0; b < ResetBeams; b++) begin
    bus.read_ok(16'(reg_addr("STATUS", 0, b)), value);
    if (value[14:13] != 2'b01) fail($sformatf("beam %0d STATUS %h after the swap", b, value));
    bus.read_ok(16'(reg_addr("CODES", 0, b)), value);
    if (value[19:16] != 4'd5) fail($sformatf("beam %0d CODES %h after the swap", b, value));
    bus.read_ok(16'(reg_addr("PEQ_ACTIVE", 1, b)), value);
    if (value !== 32'(10'(5 + 3 + b)))
      fail($sformatf("beam %0d PEQ_ACTIVE[1] %h after the swap", b, value));
  end
endtask

task automatic wait_irq(int unsigned limit, string what);
  longint unsigned start = cycle;
  while (irq !== 1'b1 && cycle - start < limit) @(posedge clk);
  if (irq !== 1'b1) fail($sformatf("%s: irq_o low after %0d cycles", what, limit));
endtask

// writes until told to stop; a bus reset abandons the access in flight
bit reset_traffic_stop;
bit reset_traffic_done;
int unsigned reset_traffic_count;

task automatic reset_write_traffic(logic [15:0] addr, logic [31:0] mask);
  apb_status_e status;
  reset_traffic_done  = 1'b0;
  reset_traffic_count = 0;
  while (!reset_traffic_stop) begin
    if (!presetn) begin
      wait (presetn || reset_traffic_stop);
      continue;
    end
    bus.write(addr, $urandom & mask, status);
    reset_traffic_count++;
  end
  reset_traffic_done = 1'b1;
endtask

task automatic stop_reset_traffic();
  reset_traffic_stop = 1'b1;
  wait (reset_traffic_done);
endtask

// accesses placed at every bus cycle around the release of a reset

int unsigned pclk_edges = 0;
int unsigned psel_edge = 0;
int unsigned release_executions = 0;
logic [15:0] release_addr;

bit psel_seen = 1'b0;

// psel is sampled between edges, because the driver sets it in the time step of an edge
always @(posedge pclk) pclk_edges++;

always @(negedge pclk) begin
  if (apb.psel === 1'b1 && !psel_seen) psel_edge = pclk_edges;
  psel_seen = apb.psel === 1'b1;
end

// executions at the register bank access port, the observation point of the specification
always @(posedge clk)
  if (
      `NRC_TB_REGBANK_PORT(u_dut, access_i)
      === 1'b1 && 16'(
      `NRC_TB_REGBANK_PORT(u_dut, addr_i)
      ) == release_addr)
    release_executions++;

// The position counts bus cycles from the release to the edge that drives psel. At 0 the setup
// phase is the first whole bus cycle after the release, at -1 it straddles the release.
task automatic release_sweep(bit bus_reset, int first_position, int last_position,
                             const ref int unsigned lengths[$], input int unsigned phases,
                             output int okay_first, output int error_first, output int okay_window,
                             output int error_window);
  localparam logic [31:0] ResetValue = 32'h0080_00C0;
  int unsigned window = 8 * ClkPeriod + 3 * pclk_period;
  int okay_at[int];
  int error_at[int];
  release_addr = 16'(reg_addr("CAL_TMO_GAIN", 0));
  okay_first   = 0;
  error_first  = 0;
  okay_window  = 0;
  error_window = 0;

  for (int position = first_position; position <= last_position; position++) begin
    foreach (lengths[l]) begin
      for (int phase = 0; phase < phases; phase++) begin
        int unsigned offset = (phase * pclk_period) / phases + 3;
        int lead = position + int'((offset + lengths[l]) / pclk_period);
        int unsigned release_edge;
        realtime release_time;
        realtime start_time;
        bit write = 1'($urandom_range(1));
        logic [31:0] value = $urandom;
        logic [31:0] readback;
        logic [31:0] rdata;
        apb_status_e status;
        int executions;
        if (lead < 0) continue;

        // a bus reset leaves the written value in place, so every trial starts from reset
        // edges are counted on the driver's clocking event, which the driver waits for as well
        if (bus_reset) bus.write_ok(release_addr, ResetValue);
        @(apb.cb);
        release_executions = 0;
        fork
          begin
            #(offset);
            if (bus_reset) presetn = 1'b0;
            else rst_n = 1'b0;
            #(lengths[l]);
            if (bus_reset) presetn = 1'b1;
            else rst_n = 1'b1;
            release_time = $realtime;
            release_edge = pclk_edges;
          end
          begin
            repeat (lead) @(apb.cb);
            start_time = $realtime;
            bus.transfer(write, release_addr, value, 4'hF, rdata, status);
          end
        join
        executions = release_executions;
        if (int'(psel_edge) - int'(release_edge) - 1 != position)
          fail($sformatf(
               "access placed at bus cycle %0d, aimed at %0d",
               int'(psel_edge) - int'(release_edge) - 1,
               position
               ));

        // the register once any epoch is over
        #(window + pclk_period);
        bus.read_ok(release_addr, readback);
        if (status == APB_SLVERR) begin
          if (bus_reset)
            fail($sformatf("access at bus cycle %0d after a bus reset refused", position));
          if (executions != 0)
            fail($sformatf(
                 "refused access at bus cycle %0d executed %0d times", position, executions));
          if (!write && rdata !== '0)
            fail($sformatf("refused read at bus cycle %0d returned %h", position, rdata));
          if (readback !== ResetValue)
            fail($sformatf("refused write at bus cycle %0d left %h", position, readback));
          error_at[position]++;
        end else if (status == APB_OKAY) begin
          if (executions != 1)
            fail($sformatf("OKAY access at bus cycle %0d executed %0d times", position, executions
                 ));
          if (!write && rdata !== ResetValue)
            fail($sformatf("OKAY read at bus cycle %0d returned %h", position, rdata));
          if (readback !== (write ? value : ResetValue))
            fail($sformatf(
                 "OKAY %s at bus cycle %0d, register holds %h",
                 write ? "write" : "read",
                 position,
                 readback
                 ));
          okay_at[position]++;
        end else begin
          fail($sformatf("access at bus cycle %0d ended %s", position, status.name()));
        end

        if (position <= 0) begin
          if (status == APB_SLVERR) error_first++;
          else okay_first++;
        end
        if (start_time + 2 * pclk_period - release_time <= real'(window)) begin
          if (status == APB_SLVERR) error_window++;
          else okay_window++;
        end else if (status == APB_SLVERR) begin
          fail($sformatf("access at bus cycle %0d, after the epoch, refused", position));
        end
      end
    end
  end

  for (int position = first_position; position <= last_position; position++)
    $display(
        "%s reset, access at bus cycle %0d: %0d OKAY %0d PSLVERR",
        bus_reset ? "bus" : "core",
        position,
        okay_at.exists(
            position
        ) ? okay_at[position] : 0,
        error_at.exists(
            position
        ) ? error_at[position] : 0
    );
endtask

// core resets of a fraction of a clock cycle to a few bus cycles, then bus resets
task automatic test_reset_release();
  int unsigned lengths[$];
  int okay_first;
  int error_first;
  int okay_window;
  int error_window;
  int last_position = int'((8 * ClkPeriod + 3 * pclk_period) / pclk_period) + 2;
  power_on();

  lengths = '{ClkPeriod / 3, 2 * ClkPeriod, pclk_period / 2, 2 * pclk_period};
  release_sweep(0, -2, last_position, lengths, 4, okay_first, error_first, okay_window,
                error_window);
  $display(
      "reset_release: core reset, first cycle %0d OKAY %0d PSLVERR, in the epoch window %0d OKAY %0d PSLVERR",
      okay_first, error_first, okay_window, error_window);
  if (error_first == 0) fail("no access at the core reset release was refused");
  if (okay_window == 0) fail("no access inside the epoch window ended OKAY");

  // With pclk ten times slower than clk a short reset and its epoch fit between two bus
  // edges, so an access in the first bus cycle can be executed.
  if (pclk_period >= 10 * ClkPeriod && okay_first == 0)
    fail("no access at the core reset release ended OKAY");

  lengths = '{pclk_period / 3, 2 * pclk_period};
  release_sweep(1, 0, 2, lengths, 4, okay_first, error_first, okay_window, error_window);
endtask
