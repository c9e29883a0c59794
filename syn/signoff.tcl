source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SIGNOFF_SDC)
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(SIGNOFF_REPORT) w]
set block [ord::get_db_block]

# routing
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"

# router drc
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set violations 0
if {[file exists $drc_file]} {
  set stream [open $drc_file r]
  while {[gets $stream line] >= 0} {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $stream
  puts $report "drc $violations"
}

# slack per corner
foreach scene {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1000000 \
      -endpoint_path_count 1 -sort_by_slack]
    set worst [[lindex $ends 0] slack]
    set total 0.0
    foreach end $ends {
      set slack [$end slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $report [format "%s %s wns %s tns %s endpoints %d" $scene $check \
      [sta::format_time $worst 1] [sta::format_time $total 1] [llength $ends]]
  }
}

# reset release, recovery at the slow corner and removal at the fast one
# A unit without an endpoint in the asynchronous group writes no line, which fails the check.
foreach {scene check delay} {WC recovery max BC removal min} {
  set ends [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $scene \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    continue
  }
  set total 0.0
  foreach end $ends {
    set slack [$end slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  puts $report [format "%s %s wns %s tns %s endpoints %d" $scene $check \
    [sta::format_time [[lindex $ends 0] slack] 1] [sta::format_time $total 1] [llength $ends]]
}

close $report
