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

// The mask helpers read only the clear or kill fields of the branch broadcast,
// and the queue pointer helpers take the depth as a plain int
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'branch'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_pkg.sv" -match "*'depth'*"

// The ROB takes only the kill and its position from the branch broadcast, because the tail
// alone bounds what a kill removes
lint_off -rule UNUSEDSIGNAL -file "*/fl_rob.sv" -match "*'i_branch'*"

// The load-store unit takes only the kill and the queue tails from the branch broadcast, and
// carries whole micro-op and response records through its stages, each of which reads a few fields
lint_off -rule UNUSEDSIGNAL -file "*/fl_lq.sv" -match "*'i_branch'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_sq.sv" -match "*'i_branch'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_tags.sv" -match "*'owner'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pipe.sv" -match "*'op'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pipe.sv" -match "*'footprint'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_complete.sv" -match "*'stage'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_result.sv" -match "*'i_branch'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_atomic.sv" -match "*'atomic_r'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_atomic.sv" -match "*'atomic_resp'*"

// An LQ order check needs only the index of the head, and its key leaves out the
// translation state and the second doubleword of a footprint
lint_off -rule UNUSEDSIGNAL -file "*/fl_lq_order_mark.sv" -match "*'i_head'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pkg.sv" -match "*'footprint'*"

// The LQ resend builds its request from the doublewords and byte lanes of the footprint alone
lint_off -rule UNUSEDSIGNAL -file "*/fl_lq_resend.sv" -match "*'i_footprint'*"

// The removal helpers read only the kill and the tails of the branch broadcast
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pkg.sv" -match "*'branch'*"

// The LQ reads its virtual addresses and forwarded lanes by index only, so those slices leave
// their whole-array output open, and a resent request needs no translation state
lint_off -rule PINCONNECTEMPTY -file "*/fl_lq.sv" -match "*'o_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lq.sv" -match "*'resend_footprint'*"

// The footprint helpers read the page offset of the address and the doublewords and lanes of a
// footprint, not its translation state
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pkg.sv" -match "*'vaddr'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pkg.sv" -match "*'a'*"
lint_off -rule UNUSEDSIGNAL -file "*/fl_lsu_pkg.sv" -match "*'b'*"

// The last column of RAM macros is wider than the data it holds, and its spare bits are never read
lint_off -rule UNUSEDSIGNAL -file "*/fl_ram_1r1w.sv" -match "*'macro_read_data'*"

// Every scheduler payload slice has the clear port, so that all slices share one port list, and only
// the branch-mask slice reads it
lint_off -rule UNUSEDSIGNAL -file "*/fl_sched_payload_slice.sv" -match "*'i_clear'*"
