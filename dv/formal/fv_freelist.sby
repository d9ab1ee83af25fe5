[tasks]
ring40
ring41
ring44

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
ring40: read_slang --ignore-assertions -G SUBSET_SIZE=40 --top fv_freelist fl_pkg.sv fl_freelist.sv fv_freelist.sv
ring41: read_slang --ignore-assertions -G SUBSET_SIZE=41 --top fv_freelist fl_pkg.sv fl_freelist.sv fv_freelist.sv
ring44: read_slang --ignore-assertions -G SUBSET_SIZE=44 --top fv_freelist fl_pkg.sv fl_freelist.sv fv_freelist.sv
read_slang --top fv_freelist_proof fl_pkg.sv fv_proof_check.sv fv_freelist_proof.sv
prep -top fv_freelist_proof

[files]
rtl/fl_pkg.sv
rtl/fl_freelist.sv
dv/formal/fv_freelist.sv
dv/formal/fv_proof_check.sv
dv/formal/fv_freelist_proof.sv
