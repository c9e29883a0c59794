// included in tb_nrc_rdc1

function automatic string fade_status_text(logic [31:0] status);
  return $sformatf(
      "locks gain %b offset %b freq %b phase %b, sync %0d, defect %b, dropout %b, offtrack %b, coasting %b",
      status[0],
      status[1],
      status[2],
      status[3],
      status[5:4],
      status[6],
      status[7],
      status[8],
      status[9]
  );
endfunction

// The timing loop must be locked when the fade starts, so that a read that never acquired
// is not taken for a miss of the fade rule. Flag changes are printed by transmitted bit,
// estimated from the AFE line, so they lag the channel by the pipeline delay.
task automatic test_fade_rule(string case_name, bit mode);
  nrc_stream_checker frames;
  nrc_ber_meter meter;
  logic [31:0] value;
  logic [9:0] shown;
  bit offtrack_seen = 0;
  longint first_bit;
  longint end_bit;
  longint first_cycle;
  longint end_cycle;
  longint stop_cycle;
  real bits_per_cycle;
  string fault;
  start_read_traffic(case_name, mode, 64);
  read_fade_span(first_bit, end_bit, first_cycle, end_cycle);
  bits_per_cycle = real'(end_bit - first_bit) / real'(end_cycle - first_cycle);
  stop_cycle = end_cycle + longint'(FadeSpanAfter / bits_per_cycle);

  // lock at the fade's start
  wait (u_afe.lines >= first_cycle);
  read_beam("STATUS", value);
  shown = value[9:0];
  $display("%s: bit %0d, fade starts, %s", case_name, first_bit, fade_status_text(value));
  if (value[3:2] != 2'b11)
    fail($sformatf("%s: timing loop not locked at the fade's start (STATUS %h)", case_name, value));

  // flags through the checked span
  while (u_afe.lines < stop_cycle) begin
    read_beam("STATUS", value);
    if (value[8]) offtrack_seen = 1;
    if (value[9:0] != shown) begin
      $display("%s: about bit %0d, %s", case_name,
               first_bit + longint'((u_afe.lines - first_cycle) * bits_per_cycle),
               fade_status_text(value));
      shown = value[9:0];
    end
  end
  wait_channel_end();

  frames = check_stream();
  meter  = measure_ber(frames);
  $display("%s: %0d bit errors from bit %0d to %0d", case_name, meter.errors_between(
           first_bit, end_bit), first_bit, end_bit);
  if (!offtrack_seen) fail("the fade never flagged off-track");
  read_beam("EVENT", value);
  if (!value[4]) fail("EVENT.defect_start not set by the fade");
  if (unerased_clusters(
          sink.beats, frames, meter, first_bit, end_bit + FadeSpanAfter, case_name, fault
      ) != 0)
    fail(fault);
  if (plusarg_int("compare", 1)) bittrue_compare();
endtask

task automatic run_fade_rule_test(string name);
  case (name)
    "fade_seeds_4x": test_fade_rule("fade_4x", 0);
    "fade_seeds_8x": test_fade_rule("fade_8x", 1);
    "fade_slow_plus2", "fade_slow_minus2", "fade_edge_20db": test_fade_rule(name, 0);
    "fade_8x_20db": test_fade_rule(name, 1);
    "fade_4x_20db": test_fade_rule(name, 0);
    "fade_8x_minus17": test_fade_rule(name, 1);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
