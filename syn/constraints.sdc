# core clock is the adc word clock, 600 MHz; the apb clock is asynchronous to it
set clk_period 1667
set pclk_period 10000
set io_max_pct 0.30
set io_min_pct 0.05

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set_input_delay -max [expr {$clk_period * $io_max_pct}] -clock core_clock [all_inputs -no_clocks]
set_input_delay -min [expr {$clk_period * $io_min_pct}] -clock core_clock [all_inputs -no_clocks]
set_output_delay -max [expr {$clk_period * $io_max_pct}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min_pct}] -clock core_clock [all_outputs]

# apb ports belong to the bus clock, which is asynchronous to the core clock
if {[llength [get_ports -quiet pclk_i]] > 0} {
  create_clock -name bus_clock -period $pclk_period [get_ports pclk_i]
  set_clock_groups -asynchronous -group core_clock -group bus_clock
  set bus_inputs [get_ports {psel_i penable_i pwrite_i paddr_i[*] pwdata_i[*] pstrb_i[*] pprot_i[*]}]
  set bus_outputs [get_ports {prdata_o[*] pready_o pslverr_o irq_o}]
  set_input_delay -max [expr {$pclk_period * $io_max_pct}] -clock bus_clock $bus_inputs
  set_input_delay -min [expr {$pclk_period * $io_min_pct}] -clock bus_clock $bus_inputs
  set_output_delay -max [expr {$pclk_period * $io_max_pct}] -clock bus_clock $bus_outputs
  set_output_delay -min [expr {$pclk_period * $io_min_pct}] -clock bus_clock $bus_outputs
}

# resets are asynchronous and released through synchronizers
set_false_path -from [get_ports {rst_ni}]
if {[llength [get_ports -quiet presetn_i]] > 0} {
  set_false_path -from [get_ports {presetn_i}]
}
