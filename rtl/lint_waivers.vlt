`verilator_config

// The package holds every shared constant, and no one build uses them all
lint_off -rule UNUSEDPARAM -file "*/fl_pkg.sv"

// The reset mapping keeps only the low bits of the register number, and the
// word extensions only the low word of the value
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'areg'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'value'*"

// x0 has no register, so steering keeps no subset bits for it and ignores
// bit 0 of the restored vectors
lint_off -rule UNUSEDSIGNAL -file "*/fl_steer.sv" -match "*'i_restore_bit1'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_steer.sv" -match "*'i_restore_bit0'*"

// Inputs and unit outputs that wait for the load-store unit and the rest of
// branch recovery, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'lq_alloc_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'sq_alloc_count'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'i_dc_*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'i_tlb_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'mem_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_backend.sv" -match "*'agu'*"

// The mask helpers read only the clear or kill fields of the branch broadcast,
// and the queue pointer helpers take the depth as a plain int
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'branch'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'depth'*"

// The ROB takes only the kill and its position from the branch broadcast, because the tail
// alone bounds what a kill removes
lint_off -rule UNUSEDSIGNAL -file "*/fl_rob.sv" -match "*'i_branch'*"
