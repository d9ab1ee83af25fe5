[tasks]
conserve40_0
conserve40_1
conserve40_2
conserve40_3
map40
conserve41_0
conserve41_1
conserve41_2
conserve41_3
map41

[options]
mode bmc
depth 4

[engines]
smtbmc bitwuzla

[script]
conserve40_0: read_slang --ignore-assertions -G SUBSET_SIZE=40 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=0 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve40_1: read_slang --ignore-assertions -G SUBSET_SIZE=40 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=1 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve40_2: read_slang --ignore-assertions -G SUBSET_SIZE=40 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=2 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve40_3: read_slang --ignore-assertions -G SUBSET_SIZE=40 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=3 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
map40: read_slang --ignore-assertions -G SUBSET_SIZE=40 -G CHECKS=992 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve41_0: read_slang --ignore-assertions -G SUBSET_SIZE=41 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=0 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve41_1: read_slang --ignore-assertions -G SUBSET_SIZE=41 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=1 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve41_2: read_slang --ignore-assertions -G SUBSET_SIZE=41 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=2 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
conserve41_3: read_slang --ignore-assertions -G SUBSET_SIZE=41 -G FOCUS_FIXED=1 -G FOCUS_SUBSET=3 -G CHECKS=799 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
map41: read_slang --ignore-assertions -G SUBSET_SIZE=41 -G CHECKS=992 --top fv_rename fl_pkg.sv fl_freelist.sv fl_map_table.sv fl_busy_table.sv fl_rename_group.sv fl_rename.sv fv_pkg.sv fv_rename.sv
read_slang --top fv_rename_proof fl_pkg.sv fv_pkg.sv fv_rename_proof.sv
prep -top fv_rename_proof

[files]
rtl/fl_pkg.sv
rtl/fl_freelist.sv
rtl/fl_map_table.sv
rtl/fl_busy_table.sv
rtl/fl_rename_group.sv
rtl/fl_rename.sv
dv/formal/fv_pkg.sv
dv/formal/fv_rename.sv
dv/formal/fv_rename_proof.sv
