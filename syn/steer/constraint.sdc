# 384 MHz core clock, in picoseconds

current_design fl_steer

set clk_period 2600
set io_fraction 0.2

create_clock -name core_clock -period $clk_period [get_ports clk]

set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock core_clock $non_clock_inputs
set_input_delay -min 0 -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
