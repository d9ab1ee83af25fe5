[tasks]
pool

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --top fv_lsu_tags fl_pkg.sv fl_lsu_pkg.sv fl_lsu_tags.sv fv_pkg.sv fv_lsu_tags.sv
read_slang --top fv_lsu_tags_proof fl_pkg.sv fv_pkg.sv fv_proof_check.sv fv_lsu_tags_proof.sv
prep -top fv_lsu_tags_proof

[files]
rtl/fl_pkg.sv
rtl/fl_lsu_pkg.sv
rtl/fl_lsu_tags.sv
dv/formal/fv_pkg.sv
dv/formal/fv_lsu_tags.sv
dv/formal/fv_proof_check.sv
dv/formal/fv_lsu_tags_proof.sv
