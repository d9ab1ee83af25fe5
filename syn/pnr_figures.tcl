# Layout figures per corner

set figures_file $::env(REPORTS_DIR)/6_figures.txt
set figures [open $figures_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
puts "figures: writing $figures_file"

# Count the logic cells and their area
set physical_only [find_physical_only_masters]
set cell_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $figures "cells $cell_count"
puts $figures [format "area_um2 %.1f" $cell_area]
puts $figures [format "utilization_percent %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Take the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $figures "${check}_slack_ps $corner none"
    } else {
      set slack [get_property [lindex $paths 0] slack]
      puts $figures [format "%s_slack_ps %s %.1f" $check $corner $slack]
    }
  }
}

# Count the signal nets left without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"
close $figures
