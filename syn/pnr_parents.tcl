# Parents of the laid-out units

# Read the design again and give each parameter set of a unit a black box of its own
# The flow's read has already run hierarchy against one black box per module, which cut or padded
# the connections of every instance with other parameters, so the parents are read a second time
# and the black boxes are made before hierarchy runs.
set here [file dirname [info script]]
set read_file $::env(OBJECTS_DIR)/parents_read.il
set boxed_file $::env(OBJECTS_DIR)/parents_boxed.il
puts "pnr-parents: reading the parents again"
design -reset
read_design_sources
write_rtlil $read_file
puts [exec $::env(PYTHON_EXE) [file join $here pnr_joined.py] --units $::env(SYNTH_BLACKBOXES) \
  blackboxes --design $read_file --out $boxed_file 2>@1]
design -reset
read_rtlil $boxed_file
hierarchy -check -top $::env(DESIGN_NAME)
file delete $read_file $boxed_file

# Merge copies of one module as every other run does
source [file join $here canonicalize.tcl]
