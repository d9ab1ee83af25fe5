# Merge copies of one module

# Point every instance at one module per distinct body before synthesis. The slang front
# end gives every instance a module of its own, so the eight register-file copies and the
# other repeated units would otherwise each be mapped again.
set design_file $::env(OBJECTS_DIR)/elaborated.il
set merge_script [file join [file dirname [info script]] merge_modules.py]

# Write the elaborated design
puts "canonicalize: writing the elaborated design"
write_rtlil $design_file

# Find the copies
puts "canonicalize: finding copies of one module"
set copies [exec $::env(PYTHON_EXE) $merge_script $design_file 2>@1]

# Retarget the instances and drop the copies
set map_args {}
foreach line [split $copies "\n"] {
  set names [split [string trim $line] " "]
  if {[llength $names] == 2} {
    lappend map_args -map [lindex $names 0] [lindex $names 1]
  } elseif {[string match "merge modules:*" $line]} {
    puts "canonicalize: [string range $line 15 end]"
  }
}
puts "canonicalize: merging [expr {[llength $map_args] / 3}] module copies"
if {[llength $map_args] > 0} {
  chtype {*}$map_args
}
hierarchy -top $::env(DESIGN_NAME)
file delete $design_file
