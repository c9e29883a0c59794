// included in nrc_tb_tests.svh

// FE_QUIET fields, levels in units of two gain code steps
function automatic logic [31:0] quiet_value(int unsigned set_level, int unsigned clear_level);
  return {16'h0, 8'(clear_level / 2), 8'(set_level / 2)};
endfunction

// a write while the beam runs ends with PSLVERR and leaves the levels as they were
task automatic expect_quiet_refused(logic [31:0] held);
  logic [31:0] value;
  apb_status_e status;
  bus.write(global_addr("FE_QUIET"), held ^ 32'h0000_FFFF, status);
  if (status != APB_SLVERR)
    fail($sformatf("FE_QUIET written while the beam runs ended %s", status.name()));
  bus.write(global_addr("FE_QUIET"), reset_of("FE_QUIET"), status, 4'b0010);
  if (status != APB_SLVERR)
    fail($sformatf("FE_QUIET byte write while the beam runs ended %s", status.name()));
  read_reg("FE_QUIET", value);
  if (value !== held)
    fail($sformatf("FE_QUIET reads %h after refused writes, expected %h", value, held));
endtask

task automatic start_quiet_read(string case_name, logic [31:0] quiet);
  logic [31:0] value;
  open_traces();
  power_on();
  read_reg("FE_QUIET", value);
  if (value !== reset_of("FE_QUIET"))
    fail($sformatf("FE_QUIET resets to %h, expected %h", value, reset_of("FE_QUIET")));
  write_reg("CTRL", 32'h0000_0000);
  write_reg("FE_QUIET", quiet);
  configure_read(0, 64);
  start_channel(case_name);
endtask

// a track at 58 % of nominal has short levels of about 300 to 380. with the set level 380 it
// counts as silence from warm-up on, and the clear level 410 is never reached, so the beam holds
// as a dropout with its codes frozen. with the reset levels restored it reads without a hold
task automatic test_quiet_weak();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  logic [31:0] quiet = quiet_value(380, 410);
  longint unsigned start;
  longint unsigned rise = 0;
  longint unsigned enable;
  logic [7:0] gain_held;
  logic [7:0] offset_held;
  int unsigned late_defects = 0;

  start_quiet_read("quiet_weak", quiet);
  start = cycle;

  // hold through bit 5,000
  while (u_afe.lines < 2 * 5000) begin
    @(posedge clk);
    if (rise == 0) begin
      if (defect === 1'b1) begin
        rise = cycle;
        gain_held = gain_code;
        offset_held = offset_code;
      end else if (cycle > start + 200) begin
        fail("defect_o low 200 cycles into the weak track");
        break;
      end
    end else if (defect !== 1'b1 || gain_code !== gain_held || offset_code !== offset_held) begin
      fail($sformatf(
           "hold broken %0d cycles after it began, defect_o %b, codes %0d %0d, held %0d %0d",
           cycle - rise,
           defect,
           gain_code,
           $signed(
               offset_code
           ),
           gain_held,
           $signed(
               offset_held
           )
           ));
      break;
    end
  end
  $display("quiet_weak: defect_o rose %0d cycles after the read started, codes %0d %0d",
           rise - start, gain_held, $signed(offset_held));
  read_beam("STATUS", value);
  if (!value[6] || !value[7]) fail($sformatf("STATUS %h without defect and dropout", value));
  read_beam("CNT_DEFECTS", value);
  if (value != 1) fail($sformatf("CNT_DEFECTS %0d in one hold", value));
  expect_quiet_refused(quiet);

  // reset levels for the rest of the track
  write_reg("CTRL", 32'h0000_0000);
  write_reg("FE_QUIET", reset_of("FE_QUIET"));
  write_reg("CTRL", 32'h0000_0100);
  enable = cycle;
  while (!u_afe.exhausted) begin
    @(posedge clk);
    if (cycle > enable + 400 && defect === 1'b1) late_defects++;
  end
  wait_channel_end();
  $display("quiet_weak: %0d cycles of defect_o with the reset levels", late_defects);
  if (late_defects != 0) fail("the weak track held with the reset levels");

  frames = check_stream();
  meter  = measure_ber(frames);
  if (meter.frames_aligned == 0) fail("no frame matched the transmitted bits");
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

// a dropout to 10 % at 32 dB, the SNR at which its level is lowest, reads about 130 or more. with
// the set level 80 it is never taken for silence, and with the clear level 510, which no
// track reaches, a dropout taken for silence would hold to the end of the read
task automatic test_quiet_low();
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  defect_span_t spans[$];
  string missed[$];
  logic [31:0] value;
  logic [31:0] quiet = quiet_value(80, 510);

  start_quiet_read("quiet_low", quiet);
  core_clocks(4000);
  expect_quiet_refused(quiet);
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  $display("quiet_low: defect_o high for %0d cycles", defect_cycles);
  if (defect_cycles == 0) fail("defect_o never rose");
  check_defect_run(frames, meter);
  if (check_recoveries(frames, meter, 1, spans, missed) != 0)
    fail("no recovery within 100 bits without a slip after the dropout");
  check_read_end(frames, meter);
  read_reg("FE_QUIET", value);
  if (value !== quiet) fail($sformatf("FE_QUIET reads %h at the end, expected %h", value, quiet));
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

task automatic run_quiet_test(string name);
  case (name)
    "quiet_weak": test_quiet_weak();
    "quiet_low": test_quiet_low();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
