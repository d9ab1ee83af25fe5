# Structural checks of the whole design

set files {}
foreach list {rtl/fl_backend.f rtl/macro/fl_macro_models.f} {
  foreach line [split [read [open $list]] "\n"] {
    set line [string trim [regsub {#.*} $line ""]]
    if {$line ne ""} { lappend files $line }
  }
}

# Read the shipped build and the RAM macro models, keeping the module hierarchy
# The models are read as logic rather than blackboxed, so the checks below also see the
# wrapper's connections into every macro.
yosys read_slang --top fl_backend --ignore-assertions --best-effort-hierarchy {*}$files
yosys hierarchy -check -top fl_backend
yosys proc
yosys opt_clean

# Allow latches only in the register-file array and the clock-gate wrapper
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u *fl_regfile_slice* %d *fl_clock_gate* %d

# Fail on loops, undriven and multiply driven nets
yosys check -assert
