# Structural checks of the whole design
yosys -import

set files {}
foreach line [split [read [open rtl/fl_backend.f]] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend files $line }
}

# Read the shipped build
read_slang --top fl_backend {*}$files
hierarchy -check -top fl_backend
proc
opt_clean

# Allow latches only in the register-file array and the clock-gate wrapper
select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u *fl_regfile_copy* %d *fl_clock_gate* %d

# Fail on loops, undriven and multiply driven nets
check -assert
