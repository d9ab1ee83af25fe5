`verilator_config

// The package holds every shared constant, and no one build uses them all
lint_off -rule UNUSEDPARAM -file "*/fl_pkg.sv"

// The reset mapping keeps only the low bits of the register number
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'areg'*"
