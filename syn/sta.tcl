# post-synthesis timing, setup at the slow corner and the reset tree at both corners
define_corners WC BC
foreach lib $::env(STA_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STA_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# data pins
# A leaf of the reset tree drives every flop of its unit on one unbuffered net before placement,
# so recovery and removal are left out here and timed in the layout of each unit.
set sta_recovery_removal_checks_enabled 0
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {slew cap fanout} -digits 1
report_wns
report_tns

# reset tree
# The nets from the core reset synchronizer to the branch stages and from there to the leaves
# drive a few stage flops each, so their recovery and removal checks are meaningful here.
set sta_recovery_removal_checks_enabled 1
set stages [get_cells -hierarchical -filter "ref_name =~ nrc_rst_stage*"]
set stage_pins {}
foreach pin [all_registers -async_pins] {
  if {[string match "*_rst_stage/*" [get_full_name $pin]]} {
    lappend stage_pins $pin
  }
}
puts "reset stages [llength $stages] asynchronous pins [llength $stage_pins]"

# leaves that drive flops alone
# A leaf whose net reaches no submodule (the beam's own logic, the NCO and the bus receiver) drives
# a few tens of flops, so its unbuffered net is timed here as well. A leaf that feeds a submodule
# is timed in that unit's layout.
set async_names [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_names [get_full_name $pin] 1
}
set flop_leaves 0
set leaf_pins {}
foreach stage $stages {
  set output [get_pins -of_objects $stage -filter "direction == output"]
  set loads {}
  set other 0
  foreach pin [get_pins -of_objects [get_nets -of_objects $output]] {
    if {[dict exists $async_names [get_full_name $pin]]} {
      lappend loads $pin
    } elseif {[get_full_name $pin] ne [get_full_name $output]} {
      incr other
    }
  }
  if {$other == 0 && [llength $loads] > 0} {
    incr flop_leaves
    set leaf_pins [concat $leaf_pins $loads]
  }
}
puts "leaves with flops alone $flop_leaves asynchronous pins [llength $leaf_pins]"

set failed 0
if {[llength $stages] == 0 || [llength $stage_pins] == 0} {
  puts "no reset stage found in $::env(STA_TOP)"
  set failed 1
} else {
  foreach {scene check delay} {WC recovery max BC removal min} {
    report_checks -to $stage_pins -path_delay $delay -scenes $scene -fields {slew cap fanout} \
      -digits 1
    report_checks -to $stage_pins -path_delay $delay -scenes $scene -format end \
      -group_path_count [llength $stage_pins] -endpoint_path_count 1 -digits 1
    set ends [find_timing_paths -to $stage_pins -path_delay $delay -scenes $scene \
      -group_path_count [llength $stage_pins] -endpoint_path_count 1 -sort_by_slack]
    set worst [expr {[llength $ends] > 0 ? [sta::format_time [[lindex $ends 0] slack] 1] : "none"}]
    puts "reset tree $scene $check wns $worst endpoints [llength $ends] of [llength $stages] stages"
    if {[llength $ends] < [llength $stages] || ($worst ne "none" && $worst < 0)} {
      set failed 1
    }
  }
}

if {$flop_leaves == 0} {
  puts "no leaf with flops alone found in $::env(STA_TOP)"
  set failed 1
} else {
  foreach {scene check delay} {WC recovery max BC removal min} {
    report_checks -to $leaf_pins -path_delay $delay -scenes $scene -fields {slew cap fanout} \
      -digits 1
    set ends [find_timing_paths -to $leaf_pins -path_delay $delay -scenes $scene \
      -group_path_count [llength $leaf_pins] -endpoint_path_count 1 -sort_by_slack]
    set worst [expr {[llength $ends] > 0 ? [sta::format_time [[lindex $ends 0] slack] 1] : "none"}]
    puts "leaf flops $scene $check wns $worst endpoints [llength $ends] of [llength $leaf_pins]"
    if {[llength $ends] < [llength $leaf_pins] || ($worst ne "none" && $worst < 0)} {
      set failed 1
    }
  }
}
exit $failed
