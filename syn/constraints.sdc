# the core clock is the 600 MHz adc word clock, and the apb clock runs at 100 MHz asynchronous to it
set clk_period 1667
set pclk_period 10000
set io_max_pct 0.30
set io_min_pct 0.05

# reset stage flop and its clock to output at no load, slow and fast corner
set reset_stage_cell DFFASRHQNx1_ASAP7_75t_R
set reset_stage_max 70
set reset_stage_min 31

set core_clock_port [get_ports -quiet clk_i]
set bus_clock_port [get_ports -quiet pclk_i]
set clocks {}

if {[llength $core_clock_port] > 0} {
  create_clock -name core_clock -period $clk_period $core_clock_port
  lappend clocks core_clock
}
if {[llength $bus_clock_port] > 0} {
  create_clock -name bus_clock -period $pclk_period $bus_clock_port
  lappend clocks bus_clock
}

# port delays
proc constrain_ports {clock period inputs outputs} {
  global io_max_pct io_min_pct
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$period * $io_max_pct}] -clock $clock $inputs
    set_input_delay -min [expr {$period * $io_min_pct}] -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$period * $io_max_pct}] -clock $clock $outputs
    set_output_delay -min [expr {$period * $io_min_pct}] -clock $clock $outputs
  }
}

set bus_inputs {}
set bus_outputs {}
set other_inputs {}
set other_outputs {}
set reset_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[regexp {^(clk_i|pclk_i)$} $name]} {
    continue
  } elseif {[regexp {^(rst_ni|prst_ni|presetn_i)$} $name]} {
    lappend reset_inputs $port
  } elseif {[regexp {^(psel_i|penable_i|pwrite_i|paddr_i|pwdata_i|pstrb_i|pprot_i)(\[|$)} $name]} {
    lappend bus_inputs $port
  } else {
    lappend other_inputs $port
  }
}
foreach port [all_outputs] {
  if {[regexp {^(prdata_o|pready_o|pslverr_o|irq_o)(\[|$)} [get_full_name $port]]} {
    lappend bus_outputs $port
  } else {
    lappend other_outputs $port
  }
}

# a unit with the bus clock alone (the apb bridge) times its core-side ports against that clock
if {[lsearch $clocks core_clock] >= 0} {
  constrain_ports core_clock $clk_period $other_inputs $other_outputs
  set bus_port_clock [expr {[lsearch $clocks bus_clock] >= 0 ? "bus_clock" : "core_clock"}]
} else {
  constrain_ports bus_clock $pclk_period $other_inputs $other_outputs
  set bus_port_clock bus_clock
}
set bus_port_period [expr {$bus_port_clock eq "bus_clock" ? $pclk_period : $clk_period}]
constrain_ports $bus_port_clock $bus_port_period $bus_inputs $bus_outputs

# clock domain crossing
if {[llength $clocks] == 2} {
  # The request payload is held while its toggle passes a two-stage synchronizer, and the read
  # data is held while the acknowledge returns, so each crossing path is bounded by the shorter
  # period instead of being false. Hold between the unrelated clocks has no meaning.
  set crossing_limit [expr {min($clk_period, $pclk_period)}]
  set_max_delay -ignore_clock_latency -from [get_clocks bus_clock] -to [get_clocks core_clock] $crossing_limit
  set_max_delay -ignore_clock_latency -from [get_clocks core_clock] -to [get_clocks bus_clock] $crossing_limit
  set_false_path -hold -from [get_clocks bus_clock] -to [get_clocks core_clock]
  set_false_path -hold -from [get_clocks core_clock] -to [get_clocks bus_clock]
}

# resets
# Top-level resets are asynchronous and enter through reset synchronizers, so their ports are
# false paths there. A unit's reset port is driven by a reset stage or synchronizer flop placed
# beside the unit and clocked from its tree, so the port is constrained as the output of that
# flop, launched at the clock of a register of the unit. The driving cell adds only the delay
# of the load, so the input delays carry the flop's own clock to output.
if {[llength [get_ports -quiet presetn_i]] > 0} {
  set_false_path -from $reset_inputs
} else {
  foreach port $reset_inputs {
    set core_reset [expr {[get_full_name $port] eq "rst_ni" && [lsearch $clocks core_clock] >= 0}]
    set reset_clock [expr {$core_reset ? "core_clock" : "bus_clock"}]
    set reference [lindex [all_registers -clock [get_clocks $reset_clock] -clock_pins] 0]
    set_driving_cell -lib_cell $reset_stage_cell -from_pin CLK -pin QN $port
    foreach {limit delay} [list -max $reset_stage_max -min $reset_stage_min] {
      if {$reference eq ""} {
        set_input_delay $limit $delay -clock $reset_clock $port
      } else {
        set_input_delay $limit $delay -clock $reset_clock -reference_pin $reference $port
      }
    }
  }
}
