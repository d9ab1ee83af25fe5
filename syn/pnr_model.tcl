# Timing model of one laid-out unit

set unit $::env(FL_UNIT)
set run $::env(FL_RUN)
set out_dir $::env(FL_MODEL_DIR)

# Read the cell libraries of one corner
# Each corner has a run of its own, because a model written for the second corner of a
# two-corner run took its delays through the unit from the first.
set corner $::env(FL_CORNER)
foreach lib $::env(FL_LIBS_$corner) {
  read_liberty $lib
}

# Link the final netlist with its extracted parasitics
puts "model: reading the layout of $unit"
read_verilog $run/6_final.v
link_design $unit
read_spef $run/6_final.spef

# Clock the unit through its own tree, with no port delays
# The model's arcs start at the clock port, so the tree's insertion delay is part of every
# setup, hold and clock-to-output figure. Port delays are left out because the joined timing
# puts real drivers and loads on the ports.
set clk_period 2600
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name core_clock -period $clk_period [get_ports clk]
  set_propagated_clock [all_clocks]
}

# Write the model
set file $out_dir/${unit}_$corner.lib
puts "model: writing $file"
write_timing_model -library_name ${unit}_$corner -cell_name $unit $file

# List the shortest path to each output, from the inputs and from the clock
# The model keeps the longest delay of each arc, which would make hold optimistic, so these
# figures go into a second model that the joined timing uses for hold.
create_clock -name input_clock -period $clk_period
set_input_delay 0 -clock input_clock [all_inputs -no_clocks]
set_output_delay 0 -clock input_clock [all_outputs]
set shortest [open $out_dir/${unit}_${corner}_shortest.txt w]
foreach output [all_outputs] {
  foreach {source clock} {input input_clock register core_clock} {
    if {[llength [get_clocks -quiet $clock]] == 0} {
      continue
    }
    set paths [find_timing_paths -path_delay min -from [get_clocks $clock] -to $output -group_path_count 1]
    if {[llength $paths] > 0} {
      puts $shortest [format "%s %s %.4f" [get_full_name $output] $source [get_property [lindex $paths 0] slack]]
    }
  }
}
close $shortest
puts "model: shortest paths written"
