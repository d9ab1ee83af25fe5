# 384 MHz core clock, in picoseconds

set clk_period 2600
set input_max [expr {$clk_period * 0.2}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.2}]
set output_min 0

# Clock the port, or a virtual clock for a unit without registers
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name core_clock -period $clk_period [get_ports clk]
  set non_clock_inputs [all_inputs -no_clocks]
} else {
  create_clock -name core_clock -period $clk_period
  set non_clock_inputs [all_inputs]
}

# Constrain every port other than the clock
set_input_delay -max $input_max -clock core_clock $non_clock_inputs
set_input_delay -min $input_min -clock core_clock $non_clock_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
