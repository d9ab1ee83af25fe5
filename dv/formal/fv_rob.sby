[tasks]
commit

[options]
mode bmc
depth 7
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_rob fl_pkg.sv fl_ram_1r1w.sv fl_fakeregfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fl_rob_status.sv fl_rob_payload.sv fl_rob_dispatch.sv fl_rob_exception.sv fl_rob_commit.sv fl_rob_pointers.sv fl_rob.sv fv_pkg.sv fv_rob.sv
read_slang --top fv_rob_proof fl_pkg.sv fv_pkg.sv fv_proof_check.sv fv_rob_proof.sv
prep -top fv_rob_proof

[files]
rtl/fl_pkg.sv
rtl/fl_ram_1r1w.sv
rtl/fl_rob_status.sv
rtl/fl_rob_payload.sv
rtl/fl_rob_dispatch.sv
rtl/fl_rob_exception.sv
rtl/fl_rob_commit.sv
rtl/fl_rob_pointers.sv
rtl/fl_rob.sv
rtl/macro/fl_fakeregfile_model.sv
rtl/macro/fakeregfile_32x46.sv
rtl/macro/fakeregfile_64x64.sv
rtl/macro/fakeregfile_128x64.sv
dv/formal/fv_pkg.sv
dv/formal/fv_rob.sv
dv/formal/fv_proof_check.sv
dv/formal/fv_rob_proof.sv
