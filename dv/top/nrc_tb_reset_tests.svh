// included in tb_nrc_rdc1

localparam int ResetBeams = 1;

`include "nrc_tb_reset.svh"

task automatic wait_beats(int unsigned count, int unsigned limit, string what);
  int unsigned target = sink.beats.size() + count;
  longint unsigned start = cycle;
  while (sink.beats.size() < target && cycle - start < limit) @(posedge clk);
  if (sink.beats.size() < target)
    fail($sformatf("%s: fewer than %0d beats in %0d cycles", what, count, limit));
endtask

// the whole map after power-up, after a core reset alone and after a bus reset alone, both
// in mid-traffic on the stream and the bus
task automatic test_reset_values();
  logic [31:0] earlier[$];
  logic [31:0] value;
  apb_status_e status;
  logic [15:0] traffic_addr = beam_addr("FE_INIT");
  int first_after;
  nrc_stream_checker frames;
  build_register_map();

  afe_run = 1'b1;
  power_on();
  read_register_map();
  void'(check_map_reset("power-up"));

  write_register_trials();
  read_register_map();
  void'(check_map_trials("trial values"));
  frame_beats = 32;
  start_channel("reset_values");
  wait_beats(40, 12000, "before the core reset");
  qm_start_fill(3'd0);

  // a short silence raises defect_start, so irq_o is high when the reset comes. It lasts
  // until defect_o rises, so that the monitor window open across it ends invalid.
  afe_run = 1'b0;
  wait_irq(4000, "silence before the core reset");
  for (int i = 0; i < 4000 && defect !== 1'b1; i++) core_clocks(1);
  afe_run = 1'b1;
  qm_finish_fill(1);
  swap_all_beams();

  // core reset
  reset_traffic_stop = 1'b0;
  fork
    reset_write_traffic(traffic_addr, 32'hFFFF);
  join_none
  bus_clocks(40 + $urandom_range(8));
  assert_core_reset();
  check_irq_fall();
  core_clocks(1 + $urandom_range(30));
  stop_reset_traffic();
  release_core_reset();
  #(8 * ClkPeriod + 4 * pclk_period);
  read_register_map();
  void'(check_map_reset("core reset"));
  if (irq_high_at_reset == 0) fail("irq_o was low when the core reset came");
  qm_check_cleared("core reset");

  // bus reset, once the stream runs on the trial settings again. The framer can lock on the
  // reset mark by chance, so the stream is checked from the frame after the trial writes.
  write_register_trials();
  first_after = sink.beats.size();
  wait_beats(40, 12000, "before the bus reset");
  qm_fill(3'd0);
  read_register_map();
  earlier = map_values;
  reset_traffic_stop = 1'b0;
  fork
    reset_write_traffic(traffic_addr, 32'hFFFF);
  join_none
  bus_clocks(40 + $urandom_range(8));
  assert_bus_reset();
  bus_clocks(1 + $urandom_range(5));
  stop_reset_traffic();
  @(posedge pclk);
  fork
    release_bus_reset();
    bus.read(global_addr("SYNC_PATTERN"), value, status);
  join
  if (status != APB_OKAY || value !== 32'hF000_FFF0)
    fail($sformatf("read at the bus reset release ended %s with %h", status.name(), value));
  read_register_map();
  void'(check_map_kept("bus reset", earlier, traffic_addr, 32'hFFFF));
  $display("reset_values: %0d writes in traffic before the bus reset", reset_traffic_count);

  // the stream went on through the bus reset
  wait_beats(40, 12000, "after the bus reset");
  frames = check_stream(first_after);
  if (frames.truncated != 0 || frames.overflows != 0 || frames.unsynced != 0)
    fail("the stream was disturbed by the bus reset");
endtask

// core resets in mid-stream with tready toggling, half of them while a beat waits for tready
task automatic test_reset_stream();
  int unsigned resets = plusarg_int("resets", 6);
  int unsigned stalled_wanted = 0;
  afe_run = 1'b1;
  power_on();
  build_register_map();
  write_register_trials();
  frame_beats = 32;
  start_channel("reset_values");

  for (int i = 0; i < resets; i++) begin
    wait_beats(12, 12000, $sformatf("before core reset %0d", i));
    if (i % 2 == 1) begin
      stalled_wanted++;
      do @(negedge clk); while (!(axis.tvalid === 1'b1 && axis.tready === 1'b0));
      #(ClkPeriod / 4);
      rst_n = 1'b0;
    end else begin
      assert_core_reset();
    end
    check_irq_fall();
    if (i % 3 == 0) #(ClkPeriod / 3);
    else core_clocks(1 + $urandom_range(20));
    release_core_reset();
    #(8 * ClkPeriod + 4 * pclk_period);
    write_stream_settings();
  end
  wait_beats(12, 12000, "after the last core reset");

  $display("reset_stream: %0d resets, %0d with a beat waiting, %0d restarts",
           nrc_axis_reset_pkg::resets, nrc_axis_reset_pkg::stalled_resets,
           nrc_axis_reset_pkg::restarts);
  if (nrc_axis_reset_pkg::resets != resets)
    fail($sformatf(
         "%0d core resets seen by the checker, %0d made", nrc_axis_reset_pkg::resets, resets));
  if (nrc_axis_reset_pkg::stalled_resets < stalled_wanted)
    fail("a reset aimed at a waiting beat did not meet one");
  // the release after power-on counts as a restart as well
  if (nrc_axis_reset_pkg::restarts != resets + 1)
    fail("the stream did not restart after every reset");
endtask
