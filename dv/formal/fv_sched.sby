[tasks]
progress

[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions -G SCHED_DEPTH=8 --top fv_sched fl_pkg.sv fl_wakeup.sv fl_sched_select.sv fl_sched_payload_slice.sv fl_sched_payload.sv fl_sched_dispatch.sv fl_sched_state.sv fl_sched.sv fv_pkg.sv fv_sched.sv
read_slang --top fv_sched_proof fl_pkg.sv fv_pkg.sv fv_proof_check.sv fv_sched_proof.sv
prep -top fv_sched_proof

[files]
rtl/fl_pkg.sv
rtl/fl_wakeup.sv
rtl/fl_sched_select.sv
rtl/fl_sched_payload_slice.sv
rtl/fl_sched_payload.sv
rtl/fl_sched_dispatch.sv
rtl/fl_sched_state.sv
rtl/fl_sched.sv
dv/formal/fv_pkg.sv
dv/formal/fv_sched.sv
dv/formal/fv_proof_check.sv
dv/formal/fv_sched_proof.sv
