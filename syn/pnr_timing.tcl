# Joined timing of the laid-out units

set model_dir $::env(FL_MODEL_DIR)
set units $::env(FL_UNITS)
set wire_length $::env(FL_WIRE_UM)
set corners {WC BC}

# Read the cell libraries and the unit models of both corners
# Hold is timed with a second model of each unit, in which every arc to an output has the
# shortest delay of any path to that output, because the first keeps the longest delay of each arc.
define_corners {*}$corners
foreach corner $corners {
  puts "joined: reading the $corner libraries"
  foreach lib $::env(FL_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
  foreach unit $units {
    if {[file exists $model_dir/${unit}_${corner}_shortest.lib]} {
      read_liberty -corner $corner -max $model_dir/${unit}_$corner.lib
      read_liberty -corner $corner -min $model_dir/${unit}_${corner}_shortest.lib
    }
  }
}

# Link the joined netlist, with the units that have no model left as black boxes
puts "joined: linking fl_backend"
read_verilog $::env(FL_NETLIST)
link_design fl_backend
read_sdc $::env(FL_SDC)

# Name the owner of a pin: a unit instance, the own cells of a parent, or the top's ports
proc pin_owner {pin} {
  global units
  if {[sta::object_type $pin] eq "Port" || [get_property $pin is_port]} {
    return "(ports)"
  }
  set instance [get_cells -of_objects $pin]
  set cell [get_property $instance ref_name]
  set name [get_full_name $instance]
  if {[lsearch -exact $units [regsub {__.*} $cell ""]] >= 0} {
    return $name
  }
  set levels [split $name "/"]
  if {[llength $levels] == 1} {
    return "fl_backend (own cells)"
  }
  return "[join [lrange $levels 0 end-1] /] (own cells)"
}

# List the unit instances without a model
set missing {}
foreach instance [get_cells -hierarchical *] {
  set cell [get_property $instance ref_name]
  if {[regexp {__(not_placed|other_parameters|other_ports)$} $cell]} {
    lappend missing [list [get_full_name $instance] $cell]
  }
}

# Estimate the wire of every net that reaches a unit pin
# No run places the units, so each such net is given one assumed length of the flow's average
# signal wire, as a pi model at its driver and an Elmore delay to each load. Nets among the
# parents' own cells get none, and the clock is ideal.
set wire_cap [expr {$::env(FL_WIRE_CAP_PER_UM) * $wire_length}]
set wire_res [expr {$::env(FL_WIRE_RES_PER_UM) * $wire_length}]
set wire_elmore [expr {$wire_res * $wire_cap / 2.0}]
puts [format "joined: wire estimate %.0f um, %.2f fF, %.3f kohm, Elmore delay %.1f ps" \
  $wire_length $wire_cap $wire_res $wire_elmore]
set drivers [concat [all_inputs -no_clocks] [get_pins -hierarchical -filter "direction == output"]]
set estimated 0
foreach driver $drivers {
  if {[sta::object_type $driver] eq "Port"} {
    set net [get_nets [get_full_name $driver]]
  } elseif {[get_property $driver is_hierarchical]} {
    continue
  } else {
    set net [get_nets -of_objects $driver]
  }
  set loads [sta::net_load_pins $net]
  set owners [lsort -unique [concat [list [pin_owner $driver]] [lmap load $loads {pin_owner $load}]]]
  set units_reached [lsearch -all -inline -not -regexp $owners {^\(ports\)$| \(own cells\)$}]
  set clock_loads [lsearch -all -inline -glob [lmap load $loads {get_name $load}] clk]
  if {[llength $loads] == 0 || [llength $units_reached] == 0 || [llength $clock_loads] > 0} {
    continue
  }
  sta::set_pi_model [get_full_name $driver] [expr {$wire_cap / 2.0}] $wire_res [expr {$wire_cap / 2.0}]
  foreach load $loads {
    sta::set_elmore [get_full_name $driver] [get_full_name $load] $wire_elmore
  }
  incr estimated
}
puts "joined: wire estimate on $estimated nets"

# Take the worst slack of each check at each corner
set failures {}
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "joined: $check $corner no timed path"
      lappend failures "no $check path at $corner"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "joined: %s %s worst slack %.1f ps" $check $corner $slack]
    if {$slack < 0} {
      lappend failures [format "%s slack %.1f ps at %s" $check $slack $corner]
    }
  }
}

# Take the worst path between each pair of owners from the worst endpoints
set path_count $::env(FL_PATH_COUNT)
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set pair_worst [dict create]
    set last_slack ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count $path_count \
        -endpoint_path_count 1 -sort_by_slack] {
      set start [get_property $path startpoint]
      set end [get_property $path endpoint]
      set last_slack [get_property $path slack]
      set pair "[pin_owner $start] -> [pin_owner $end]"
      if {![dict exists $pair_worst $pair]} {
        dict set pair_worst $pair [list $last_slack [get_full_name $start] [get_full_name $end]]
      }
    }
    puts "joined: worst $check path between owners at $corner, among the $path_count worst endpoints"
    dict for {pair entry} $pair_worst {
      puts [format "joined: %s %s %9.1f  %s  (%s -> %s)" $check $corner [lindex $entry 0] $pair \
        [lindex $entry 1] [lindex $entry 2]]
    }
    if {$last_slack ne ""} {
      puts [format "joined: %s %s every other endpoint has at least %.1f ps" $check $corner $last_slack]
    }
  }
}

# Show the worst paths in full
report_checks -path_delay max -group_path_count 2 -fields {fanout cap} -digits 1
report_checks -path_delay min -group_path_count 2 -fields {fanout cap} -digits 1

# Name the unit instances without a model
foreach entry $missing {
  lassign $entry name cell
  if {[string match "*__other_parameters" $cell]} {
    set reason "parameters differ from its unit's layout run"
  } elseif {[string match "*__other_ports" $cell]} {
    set reason "ports differ from its unit's model"
  } else {
    set reason "its unit has no finished layout run"
  }
  puts "joined: no model: $name ([regsub {__.*} $cell {}], $reason)"
}
if {[llength $missing] > 0} {
  lappend failures "[llength $missing] unit instances without a model"
}

# Judge the joined back end
if {[llength $failures] == 0} {
  puts "joined: PASS: every unit instance has a model at its own widths and no slack is negative at WC or BC"
} else {
  puts "joined: FAIL: [join $failures {, }]"
}
