// included in tb_top4

localparam int ResetBeams = Beams;

`include "nrc_tb_reset.svh"

function automatic int unsigned fewest_beats();
  int unsigned fewest = sink[0].beats.size();
  for (int b = 1; b < Beams; b++) if (sink[b].beats.size() < fewest) fewest = sink[b].beats.size();
  return fewest;
endfunction

task automatic wait_all_beats(int unsigned count, int unsigned limit, string what);
  int unsigned target[Beams];
  longint unsigned start = cycle;
  bit short;
  for (int b = 0; b < Beams; b++) target[b] = sink[b].beats.size() + count;
  do begin
    @(posedge clk);
    short = 1'b0;
    for (int b = 0; b < Beams; b++) if (sink[b].beats.size() < target[b]) short = 1'b1;
  end while (short && cycle - start < limit);
  if (short)
    fail($sformatf("%s: a beam gave fewer than %0d beats in %0d cycles", what, count, limit));
endtask

task automatic test_reset_release4();
  afe_run = '1;
  test_reset_release();
endtask

// the whole map after power-up, after a core reset alone and after a bus reset alone, both
// in mid-traffic on the four streams and the bus
task automatic test_reset_values4();
  logic [31:0] earlier[$];
  logic [31:0] value;
  apb_status_e status;
  logic [15:0] traffic_addr = beam_addr(1, "FE_INIT");
  int first_after[Beams];
  nrc_stream_checker frames;
  build_register_map();

  afe_run = '1;
  power_on();
  read_register_map();
  void'(check_map_reset("power-up"));

  write_register_trials();
  read_register_map();
  void'(check_map_trials("trial values"));
  afe_run = '0;
  start_beams("top4_reset_values", '0);
  wait_all_beats(40, 12000, "before the core reset");
  qm_start_fill(3'd3);

  // a short silence raises defect_start, so irq_o is high when the reset comes. It lasts
  // until defect_o rises, so that the monitor window open across it ends invalid.
  afe_run = '0;
  wait_irq(4000, "silence before the core reset");
  for (int i = 0; i < 4000 && defect[3] !== 1'b1; i++) core_clocks(1);
  afe_run = '1;
  qm_finish_fill(1);
  swap_all_beams();

  // core reset
  reset_traffic_stop = 1'b0;
  fork
    reset_write_traffic(traffic_addr, 32'hFFFF);
  join_none
  bus_clocks(40 + $urandom_range(8));
  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b0;
  check_irq_fall();
  core_clocks(1 + $urandom_range(30));
  stop_reset_traffic();
  #($urandom_range(ClkPeriod - 1));
  rst_n = 1'b1;
  #(8 * ClkPeriod + 4 * pclk_period);
  read_register_map();
  void'(check_map_reset("core reset"));
  if (irq_high_at_reset == 0) fail("irq_o was low when the core reset came");
  qm_check_cleared("core reset");

  // bus reset, once the streams run on the trial settings again
  write_register_trials();
  for (int b = 0; b < Beams; b++) first_after[b] = sink[b].beats.size();
  wait_all_beats(40, 12000, "before the bus reset");
  qm_fill(3'd2);
  read_register_map();
  earlier = map_values;
  reset_traffic_stop = 1'b0;
  fork
    reset_write_traffic(traffic_addr, 32'hFFFF);
  join_none
  bus_clocks(40 + $urandom_range(8));
  #($urandom_range(pclk_period - 1));
  presetn = 1'b0;
  bus_clocks(1 + $urandom_range(5));
  stop_reset_traffic();
  @(posedge pclk);
  fork
    #($urandom_range(pclk_period - 1)) presetn = 1'b1;
    bus.read(global_addr("SYNC_PATTERN"), value, status);
  join
  if (status != APB_OKAY || value !== 32'hF000_FFF0)
    fail($sformatf("read at the bus reset release ended %s with %h", status.name(), value));
  read_register_map();
  void'(check_map_kept("bus reset", earlier, traffic_addr, 32'hFFFF));
  $display("reset_values4: %0d writes in traffic before the bus reset", reset_traffic_count);

  // the streams went on through the bus reset
  wait_all_beats(40, 12000, "after the bus reset");
  for (int b = 0; b < Beams; b++) begin
    frames = new(32);
    frames.check(sink[b].beats, first_after[b]);
    $display("beam %0d after the trial writes: %0d packets, %0d full, %0d truncated", b,
             frames.packets, frames.full_frames, frames.truncated);
    if (frames.failures != 0 || frames.truncated != 0 || frames.overflows != 0 ||
        frames.unsynced != 0)
      fail($sformatf("beam %0d: the stream was disturbed by the bus reset", b));
  end
endtask

// core resets in mid-stream with tready toggling, every other one while a beat of some beam
// waits for tready
task automatic test_reset_stream4();
  int unsigned resets = plusarg_int("resets", 6);
  int unsigned stalled_wanted = 0;
  afe_run = '1;
  power_on();
  build_register_map();
  write_register_trials();
  afe_run = '0;
  start_beams("top4_reset_values", '0);

  for (int i = 0; i < resets; i++) begin
    wait_all_beats(12, 12000, $sformatf("before core reset %0d", i));
    if (i % 2 == 1) begin
      stalled_wanted++;
      do @(negedge clk); while ((tvalid & ~tready) == '0);
      #(ClkPeriod / 4);
      rst_n = 1'b0;
    end else begin
      #($urandom_range(ClkPeriod - 1));
      rst_n = 1'b0;
    end
    check_irq_fall();
    if (i % 3 == 0) #(ClkPeriod / 3);
    else core_clocks(1 + $urandom_range(20));
    #($urandom_range(ClkPeriod - 1));
    rst_n = 1'b1;
    #(8 * ClkPeriod + 4 * pclk_period);
    write_stream_settings();
  end
  wait_all_beats(12, 12000, "after the last core reset");

  $display("reset_stream4: %0d resets over the beams, %0d with a beat waiting, %0d restarts",
           nrc_axis_reset_pkg::resets, nrc_axis_reset_pkg::stalled_resets,
           nrc_axis_reset_pkg::restarts);
  if (nrc_axis_reset_pkg::resets != Beams * resets)
    fail($sformatf(
         "%0d core resets seen by the checkers, %0d made on %0d beams",
         nrc_axis_reset_pkg::resets,
         resets,
         Beams
         ));
  if (nrc_axis_reset_pkg::stalled_resets < stalled_wanted)
    fail("a reset aimed at a waiting beat did not meet one");

  // the release after power-on counts as a restart as well
  if (nrc_axis_reset_pkg::restarts != Beams * (resets + 1))
    fail("a stream did not restart after every reset");
endtask
