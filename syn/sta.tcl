# post-synthesis timing at the slow corner
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# reset nets are unbuffered before placement, so recovery and removal are timed after layout only
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 5 -fields {slew cap fanout} -digits 1
report_wns
report_tns
exit
