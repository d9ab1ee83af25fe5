# Fleecy-OoO

Fleecy-OoO is the 8-wide, 4-cluster out-of-order integer and memory back end of a 64-bit RISC-V core (RV64IMA with
Zicsr, Zba and Zbb, and M, S and U modes). It is organized by register write and read specialization (WSRS): cluster
Ci writes only physical register subset Si, and the subsets of a micro-op's operands choose its cluster. The RTL is
SystemVerilog for one 384 MHz clock on ASAP7.

```
  bundle (8 x 32-bit words)                                        redirect
        |                                                             ^
   +----v-----+   +---------+   +----------------------+   +---------+--------+
   |  decode  |-->|  steer  |-->| rename, 4 free lists |-->| recover: oldest  |
   |  + queue |   | B1, B0  |   | map, 16 checkpoints  |   | mispredict, kill |
   +----------+   +---------+   +-----------+----------+   +---------^--------+
                                            | dispatch               | resolve
     +------------------+-------------------+-+-----------------+    |
     v                  v                     v                 v    |
  +-------------+  +-------------+  +-------------+  +-------------+ |
  | sched C0    |  | sched C1    |  | sched C2    |  | sched C3    |-+
  | ALU ALU AGU |  | ALU ALU AGU |  | ALU ALU AGU |  | ALU ALU AGU |
  | writes S0   |  | writes S1   |  | writes S2   |  | writes S3   |
  +------+------+  +------+------+  +------+------+  +------+------+
         +-- mul/div 0 ---+                +-- mul/div 1 ---+
  register file: S0..S3, each two 88x64 copies with 4 reads and 3 writes
         |                                              |
  +------v----------------------------------------------v------+   +-----------+
  | LSU: LQ 64, SQ 48, 4 memory pipes, forwarding, replay,     |<->| cache x4  |
  |      store drain, 16 cache tags                            |<->| DTLB x4   |
  +------------------------------------------------------------+   +-----------+
  ROB (224), commit x8, trace   <-->   CSR and trap unit   <--   interrupt lines
```

## Features

Built, tested at unit level and running together at the top level against QEMU and the reference model:

- Decode of RV64IMA, Zicsr, Zba and Zbb into micro-ops, with AMO and SC cracking and a 32-entry decode queue in
  banked storage.
- Steering with subset-bit vectors, in-group chains, operand swap and a balance bias.
- Rename with four free lists, exact-count pick, expand and merge, map table, busy table, retirement map, and LQ and
  SQ allocation.
- Branch recovery: up to 16 checkpoints, a branch mask on every micro-op, oldest-first mispredict pick across the
  four clusters, kill in every queue and pipe, one-cycle restore of the map, free lists and steering vectors.
- Reorder buffer of 224 entries with 8-wide allocation and commit, replay and serializing redirects, and trace.
  Its payload is kept in 32 ASAP7 register-file macros behind the RAM wrapper.
- Four cluster schedulers of 28 entries with six-tag wakeup per operand and a 121-bit entry payload, with the PC of
  every branch, jump and AUIPC kept once per checkpoint and read in RR.
- Register file of four subsets, each two latch-array copies with 4 reads and 3 writes, whose rows open in the
  high phase from write destinations sent a cycle ahead of the data.
- Execute with two ALUs, a branch unit and bypass per cluster, and a shared 3-stage multiplier and iterative divider
  per cluster pair.
- Load-store unit with a 64-entry load queue and a 48-entry store queue, four memory pipes, speculative loads with
  ordering replay checked at doubleword grain with byte masks, forwarding from the youngest older overlapping store
  with partial overlap (a load whose bytes only several stores cover together waits for them), load data merged
  with the forwarded bytes at the cache response and sent to its load port through a four-entry result buffer per
  cluster (no load data is kept in the LQ), misaligned splitting across pages, LR/SC, AMOs and FENCE, load faults
  with their address read once on the LQ's side port, and a 16-slot cache tag pool.
- CSR and trap unit with M, S and U modes, delegation, interrupts taken at commit, WFI, mcycle, minstret and
  mcountinhibit.

The known-issues document lists every rule that is not met yet, every failing test, every missed target and every
weakness found by review.

## Documents

- `doc/interface.rst`: ports, handshakes, ordering, CSRs and reset, enough to build a testbench from.
- `doc/microarchitecture.rst`: units, pipeline, unit boundaries and the WSRS rules.
- `doc/lsu_ordering.rst`: the load-store ordering and replay rules and their Murphi models.
- `doc/design_review.rst`: the cases that broke the plan and the tests that cover them.
- `doc/verification.rst`: the test plan and the make targets.
- `doc/formal.rst`: the SymbiYosys proofs, their depths and what they leave out.
- `doc/known_issues.rst`: failing tests, missed targets, rules not met and weaknesses.
- `include/fl_csr.h`: CSR numbers and fields seen by software.

## Use

You need Verilator 5, Verible, Yosys with `read_slang`, slang, SymbiYosys with Bitwuzla, ABC (`yosys-abc`),
`gcc-riscv64-unknown-elf` and `qemu-user`. The test command is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs `gcc-riscv64-unknown-elf`, `qemu-user` and `ccache` from Debian, fails if one of the other tools
is missing, and runs it. `make lint` also fails on an RTL file that `verible-verilog-format` would lay out
differently. `make coverage` runs `make test` with every build instrumented and
merges the line, branch and cover-point data of its runs (see the Coverage section of the verification plan). If
`ccache` is installed, the Verilator builds keep a compiler cache in `build/ccache`. A unit testbench rebuilt after a
small RTL change, as in every planted-fault run, then compiles only the C++ files that changed. `make formal` runs
the SymbiYosys proofs of the formal chapter. `make model` runs the Murphi models (needs `rumur`), `make synth` synthesizes and times the whole back end with the OpenROAD flow and splits
its area by module (see Synthesis below), and `make synth-unit UNIT=name` synthesizes and times one unit on its own
(both need `FLOW_HOME`). These three are not part of CI.

Spike is not available from the package registries this project builds from, so the golden commit log comes from
QEMU's RISC-V user-mode emulator (`qemu-riscv64` from Debian's `qemu-user`), run one instruction per translation block
with its CPU-state log. It executes the same programs and gives every retired PC and register value, which is what
the comparison needs. Machine-mode programs are compared with the project's reference model.

## Synthesis

`make synth` synthesizes the back end unit by unit and then works on the joined netlist. `syn/synth_units.txt` lists
the units: every unit below `fl_backend`, with the LQ and the SQ apart from the rest of the LSU. Each unit goes
through the stock flow's synthesis in a run of its own, with the units below it as black boxes and the parameters of
its instance, so `make -j 4 synth` runs four units at once. `SYNTH_THREADS` (default 1) caps the threads of each
Yosys run. Within a unit, instances that elaborate to the same logic (the two register-file copies of a subset, for
example) are merged into one module, so each distinct module is mapped once. A unit's netlist is kept in
`build/synth/units` and made again only when one of its own source files or a flow file in `syn/` changes. After a
change of `syn/synth_units.txt`, delete that folder.

`syn/stitch_units.py` joins the netlists by instance name into one hierarchical netlist of `fl_backend`, and fails
when an instance's parameters differ from its row or an instance has no netlist. It joins the cell counts of the
units' runs in the same way, and `make synth-area` splits the area of every instance of the whole from them, so a
unit that is instantiated four times counts four times. `syn/area_split.py` fails when the register-file copies,
the wakeup arrays, the bypass networks or the RAM wrapper are missing from the count. The total includes the area
of the RAM macros. `make synth-timing` times the joined netlist with OpenSTA and `syn/constraint.sdc` at the
slow corner, so paths between units are timed as well as paths inside them. Besides the worst endpoints, it lists
the worst path between every pair of top-level instances, among the 20,000 worst endpoints. Before placement only
data paths are timed, because the reset is one unbuffered net.

`SYNTH_EMPTY_UNITS` names units, by module and variant (`fl_lq-base`, for example), whose logic is removed and whose
ports are kept. `make synth SYNTH_EMPTY_UNITS=fl_lq-base` then times and counts the rest of the back end while the
LQ is still in synthesis, and writes its results under the name `fl_backend-partial`. The units below an empty unit are left
out, so `SYNTH_EMPTY_UNITS="fl_lq-base fl_sq-base fl_lsu-base"` times the back end without the whole LSU. Such a split overstates the share
of the three limited structures, because the empty unit's area is missing from the total only.

## Layout

Run `make synth` and then `make pnr`. `make pnr` lays out each unit of `PNR_UNITS` in its own run of the stock
OpenROAD flow on ASAP7 and runs `make gate` on the netlist of `make synth` beside them. It then prints one line of
figures per unit and runs `make pnr-timing`. A failed run does not stop the others, and `make pnr` fails at the end if
any run or check failed or the netlist of `make synth` is missing. `make pnr-unit UNIT=fl_csr` lays out one unit
(`UNIT=fl_lq_address-byte` one variant), and `make pnr-report` prints the table of the finished runs again. Every run
reads the same `syn/config.mk` and `syn/constraint.sdc` and needs `FLOW_HOME`. None of these targets is part of CI,
and a release must pass them.

`PNR_JOBS` runs go at once, by default half the cores (four on an 8-core machine), each with `PNR_CORES` threads, by
default the cores divided by `PNR_JOBS`. A run starts only when its share of memory fits in `PNR_MEMORY_GB` beside the
shares of the runs already going and is free on the machine. The budget is by default the machine's memory less 2 GB.
A run holds the share from its start, because detailed routing, near the end, needs the most. The shares are set in
`syn/pnr.mk` by unit size, from 3 GB under 10,000 cells to 12 GB for steering. `PNR_MEMORY_GB_fl_csr=4`, for example, sets one by hand. The gate-level checks run one step at a time
and take `GATE_MEMORY_GB`. The `peak_gb` column of the report is the largest peak that a step of the run logged.

A stopped `make pnr` resumes when you run it again. A unit whose run passed is not run again while its inputs are
unchanged: its sources (the files that slang reads for it), `syn/constraint.sdc`, the flow's scripts in `syn/` and the
lines of `syn/config.mk` other than the settings of other units. Its stamp, `passed` in its folder in `build/pnr`,
holds a digest of them. A run that did not finish goes on from the flow's last finished step, and a run whose inputs
changed after it started begins again. To lay out a unit again, delete its folder.

The whole back end is far past the 40,000 cells that one layout run takes, so it is laid out unit by unit at the
default sizes. `PNR_UNITS` holds every module that is under that limit and is a leaf of the hierarchy or holds
nothing but its own logic and RAM macros:

| Block | Units laid out |
|---|---|
| Decode | `fl_decoder`, `fl_decode_crack`, `fl_decode_queue`, `fl_decode_queue-last` |
| Steering | `fl_steer` |
| Rename | `fl_map_table`, `fl_busy_table`, `fl_rename_group`, `fl_freelist` |
| Recovery | `fl_recover`, `fl_pc_table` |
| Reorder buffer | `fl_rob_payload` (with its 32 RAM macros), `fl_rob_status`, `fl_rob_dispatch`, `fl_rob_commit`, `fl_rob_exception`, `fl_rob_pointers` |
| Scheduler | `fl_sched_payload_slice`, `fl_sched_payload_slice-bmask`, `fl_sched_state`, `fl_sched_select`, `fl_sched_dispatch`, `fl_wakeup`, `fl_wakeup-small` |
| Execute | `fl_cluster`, `fl_regfile_slice`, `fl_mul`, `fl_div`, `fl_muldiv_route` |
| Load-store unit | `fl_lsu_pipe`, `fl_lsu_tags`, `fl_lsu_result`, `fl_lsu_complete`, `fl_lsu_feed`, `fl_lsu_atomic`, `fl_lsu_lanes`, `fl_lsu_ring`, `fl_lsu_ring-store`, `fl_lq_fields`, `fl_lq_address`, `fl_lq_address-byte`, `fl_lq_address-forward`, `fl_lq_address-offset`, `fl_lq_order_slice`, `fl_lq_order_mark`, `fl_lq_order_mark-load`, `fl_lq_status`, `fl_lq_pick`, `fl_lq_keys`, `fl_lq_arrival`, `fl_lq_resend`, `fl_lq_side`, `fl_sq_search`, `fl_sq_address`, `fl_sq_address-page`, `fl_sq_address-low`, `fl_sq_data`, `fl_sq_fields`, `fl_sq_drain`, `fl_sq_retry`, `fl_sq_control`, `fl_sq_footprint` |
| CSR and traps | `fl_csr` |

A unit that is instantiated several times (the eight decoders, four free lists, 32 register-file slices, 12
payload field slices and four branch-mask slices of the schedulers, four memory pipes, four result buffers, four LQ order marks of each kind and four SQ searches) is laid out once. A module whose
instances differ in their parameters has one run for each parameter set (`VERILOG_TOP_PARAMS` in `syn/config.mk`).
The module's name stands for the largest set, and a name of the form `module-variant` for each other one, with its
parameters in `FL_PARAMS_module-variant` and its run folders and timing models named after it:

| Unit | Parameters | Instances |
|---|---|---|
| `fl_decode_queue` | `DATA_W` 83 | the first two slices of the decode queue |
| `fl_decode_queue-last` | `DATA_W` 81 | the last slice of the decode queue |
| `fl_wakeup` | default, 28 entries | the main array of each scheduler |
| `fl_wakeup-small` | `ENTRIES` 4, `OWN_SETS` 2 | the array of the dispatched micro-ops in each scheduler |
| `fl_sched_payload_slice` | default, 35 bits | the three field slices of each scheduler's payload |
| `fl_sched_payload_slice-bmask` | `WIDTH` 16, `CLEAR` 1 | the branch-mask slice of each scheduler's payload |
| `fl_lsu_ring` | `DEPTH` 64 | the LQ's ring of entries |
| `fl_lsu_ring-store` | `DEPTH` 48 | the SQ's ring of entries |
| `fl_lq_address` | `WIDTH` 21, `READS` 2 | the six slices of the LQ footprint |
| `fl_lq_address-byte` | `WIDTH` 8, `READS` 2 | the eight byte slices of the LQ's virtual address |
| `fl_lq_address-forward` | `WIDTH` 8, `READS` 1 | the LQ's forwarded lanes |
| `fl_lq_address-offset` | `WIDTH` 3, `READS` 1 | the LQ's access offsets |
| `fl_lq_order_mark` | default | the marks of the four store checks |
| `fl_lq_order_mark-load` | `UPDATES` 0 | the marks of the four load checks |
| `fl_sq_address` | `WIDTH` 44, `READS` 2 | the SQ's second address page |
| `fl_sq_address-page` | `WIDTH` 44, `READS` 1 | the SQ's first address page |
| `fl_sq_address-low` | `WIDTH` 20, `READS` 2, `SHARED_W` 12 | the SQ's low address slice |
| `fl_sq_data` | `WIDTH` 32 | both halves of the SQ data |

The parents above these units are not laid out, because the stock flow would lay out their children with them.
They hold connections only, so none of them has a cell of its own in the units' runs of `make synth`, whose cell
counts `synth-area` joins:

| Synthesis unit | Parents in it | Own cells of each parent |
|---|---|---|
| `fl_backend` | `fl_backend` | 0 |
| `fl_decode` | `fl_decode` | 0 |
| `fl_rename` | `fl_rename` | 0 |
| `fl_rob` | `fl_rob` | 0 |
| `fl_sched` (four) | `fl_sched`, `fl_sched_payload` | 0 |
| `fl_regfile_subset` | `fl_regfile_subset`, `fl_regfile_copy` | 0 |
| `fl_muldiv` | `fl_muldiv` | 0 |
| `fl_lsu` | `fl_lsu`, `fl_lsu_writeback` | 0 |
| `fl_lq` | `fl_lq`, `fl_lq_order` (eight) | 0 |
| `fl_sq` | `fl_sq` | 0 |

`make pnr-timing` checks this before it times anything. It reads the back end with every module of `PNR_UNITS` as a
black box and fails, naming each module and its cell count, if a module outside the units still has cells once Yosys
has removed the unused logic. It checks the parents' synthesized netlist in the same way. Every module with cells of
its own is therefore in `PNR_UNITS` or below a unit of it, and a shorter `PNR_UNITS` fails the check.

The flow's synthesis leaves a buffer in a parent for every one-bit child output that an assignment joins to a bit of
a wider output port, so such an output is connected to its port bit in the instance itself.

The config places the cells at 35% core utilization and a placement density of 0.55, with one free site on each side
of every cell, and global routing holds back half of each routing layer where the platform's own script holds back a
quarter. This gives the detailed router room to reach the cells' pins. Steering holds back 23%, because with half
held back its global routing in a 25% core still overflowed beside the pins of one edge, and 23% is the reserve at
which the router found that this congestion would clear. The pins on the edge of the core are placed
one track apart, because a unit with many ports (the memory pipe has 2,345 pins) does not fit them at two. The clock
pin is the exception. Before global placement it is moved to the nearest spot on the die edge with two free tracks on
each side, because in rename's group control the clock wire at a pin with neighbours one track away broke the M5
spacing rule to both of them. No other pin moves, and a clock pin that already has that room stays where the pin
placer put it. With 40% utilization, a density of 0.60, no
padding and the platform's routing script, the CSR unit's first detailed-route pass had 3,512 violations and that
run did not finish.

A run passes when every net is routed, the router reports no DRC violation, and setup and hold slack are not
negative at the slow (WC) and fast (BC) corners at 2600 ps. Every input has a maximum delay of 520 ps and a minimum
of 130 ps, and every output a maximum of 520 ps and a minimum of 0. Both input delays of a layout run include 31 ps
more, the clock tree's insertion delay, because the registers that drive a unit's inputs sit on the same tree as the
unit's own and see the clock as late. The figure is the smallest clock network latency at any register of the passing
runs, measured with OpenSTA's `report_clock_latency` on each run's final database (the multiply and divide turns in
`fl_muldiv_route`, 31.6 ps at the fast corner). A smaller unit has a shallower tree, so the figure falls as more
units pass. It was 42 ps from the SQ retry pick's first run (42.6 ps) and 35 ps from the ring pointers' run
(35.4 ps), and the table below gives the figure that each run used. Synthesis times
with ideal clocks and leaves it out. The reset is the one timing exception. Its paths
are false until clock tree synthesis and timed from there on, because until placement buffers it the reset reaches
every register on one net. `syn/pnr_report.py` fails a unit whose figures or router log are missing or cannot be
read.

A unit run times each path only up to the unit's ports, against the SDC's budgets. `make pnr-timing`, which
`make pnr` runs after the unit runs, times the paths between units on the finished runs in `PNR_WORK`. For each
run it writes a timing model of the unit at each corner with OpenSTA's `write_timing_model`, from the final netlist
and its extracted parasitics, with the clock propagated through the unit's own tree. The tree's insertion delay is
therefore part of every setup, hold and clock-to-output arc, the delay of an output is a table over its load, and no
input or output delay of the SDC is in the model. A model keeps the longest delay of each arc, which would make hold
optimistic, so a second model of each corner gives every arc into an output the shortest delay of any path to that
output, from the inputs or from the clock, and hold is timed with it. Both are conservative: an arc can be slower in
the first and faster in the second than any real path between its two pins.

The parents' own logic is synthesized again with every layout unit as a black box (the flow's `SYNTH_BLACKBOXES`),
each unit instance is pointed at its models, and OpenSTA times the joined netlist at WC and BC with
`syn/constraint.sdc` as a layout run reads it. The front end gives every black box of one module the ports of one of
its instances, so in the flow's canonicalize step `syn/pnr_parents.tcl` reads the parents again and, before hierarchy
is checked, gives each parameter set of a unit a black box of its own whose ports are as wide as its connections.
Every bit between units is then in the parents' netlist, and the target fails if the log of that step shows a resized
connection. A port that no instance connects is left out of its black box and given an open wire of the model's width.
No clock tree is built above the units, so one ideal 2600 ps clock is assumed to reach every unit's clock pin at the
same time. No run places the units either. Every net that reaches a unit pin is given one assumed wire of
`PNR_WIRE_UM` (100 µm by default, about the side of the cluster's core) with the platform's average signal RC from its
`setRC.tcl` (32.3 Ω and 0.173 fF per µm), as a pi model at the driver and an Elmore delay of 28 ps to each load. Nets
among the parents' own cells get no wire.

The report in `build/pnr-joined/timing.txt` gives the worst setup and hold slack at each corner, the worst path
between every pair of owners (a unit instance, the own cells of a parent or the top's ports) among the 20,000 worst
endpoints of each check, and every unit instance without a model. Each instance is timed with the model of the run of
its module whose parameters it has. Parameters that only number an instance (`PNR_INDEX_PARAMS`, such as `CLUSTER_ID`
and `SUBSET_ID`) may differ, and the target names each such instance. An instance has no model when that run has not
finished, when no run of its module has its parameters, or when one of its connections differs in width from the
model's port, as it does with a model of older RTL. The list of instances beside the report, `instances.txt`, gives
the run and the status of each. The target passes when every unit instance has a model and no slack is negative at
either corner. To time the runs of another work folder, pass it as `PNR_WORK`.

On the 14 runs of the current RTL that had finished in one work folder when it was last run (the cluster, the
multiplier, the divider and their routing, the scheduler's entry state, dispatch, select, wakeup arrays and payload
slices, the free list, the ROB exception record and the LSU write-back stages), `make pnr-timing` fails. 147 unit
instances have no model, and the worst setup slack is −783.2 ps at WC, on a path from the multiplier's broadcast
owner through seven unit boundaries into the scheduler's entry state (known issues, "Timing of the joined layouts").
Setup at BC is +939.0 ps. The worst hold slack is +170.0 ps at WC and +32.3 ps at BC, both from a cluster's write
port to the trace output. No connection between units is resized, and no module outside the layout units has a cell.

`make gate` runs the netlist of the whole back end from `make synth`. `make gate-sim` runs the top-level testbench
with `mem_ldst` against its golden log under Verilator, and `make gate-reset` starts the netlist from X in Icarus,
holds the reset for 4 cycles and requires every control output (ready, valid and kind bits) to be known in each of
the 64 idle cycles after it. `make gate-csr` and `make gate-reset-csr` run the CSR unit's test and the same reset
check on the netlist of `fl_csr` alone.

The cell models are written at run time by Yosys from the functions in the ASAP7 Liberty files, into `build/gate`.
`dv/gate/inline_cells.py` then puts each cell's function in place of its instance, because a scope and port nets
for each of 1.8 million cells do not fit in memory. Verilator gets one continuous assignment per combinational cell
and keeps the flops and latches as instances of their models. Icarus gets one UDP per cell, flops and latches
included, tabulated from the same functions, and a flop starts at X. The clock gate has no function in the Liberty
file and keeps its own model in `dv/gate/asap7_clock_gate.v`. For Verilator the netlist is also split by unit, and
each of the 18 units below `fl_backend` is verilated alone into a library that the top-level build links, because
Verilator needs most of the memory limit just to read the whole netlist. Both runs of the whole back end read the simulation
models of the ROB's RAM macros from `rtl/macro`.

Each simulator process of these runs may take at most `GATE_MEMORY_GB` of address space (8 by default), so that a
run that needs more stops with an allocation error instead of pushing the other jobs of a shared machine into swap.
On a larger host you can raise it, for example `make gate GATE_MEMORY_GB=32`. The Verilator build of the whole
netlist counts no coverage and compiles its C++ without optimization.

## Measured results

All figures are at the default sizes with random initial state.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Committed IPC, unrolled kernel of independent one-source and no-source ALU operations, all-hit cache | 7.73 | at least 5.0 | `make top-ipc` |
| Same, with a PC-relative address (AUIPC and ADDI) in every 8 instructions | 7.29 | report | `make top-ipc-auipc` (`ipc_auipc_8`) |
| Same, in every 32 instructions | 7.36 | report | `make top-ipc-auipc` (`ipc_auipc_32`) |
| Same, in every 8 instructions on average, 3 to 13 apart | 5.19 | report | `make top-ipc-auipc` (`ipc_auipc_8_uneven`) |
| Same, in every 32 instructions on average, 20 and 44 apart | 6.90 | report | `make top-ipc-auipc` (`ipc_auipc_32_uneven`) |
| Mispredict resolution to rename able to take a group with the restored map and free lists | 2 cycles | at most 2 | `make top-mispredict` |
| Mispredict resolution to the first correct-path micro-op in rename, front end answering next cycle | 4 cycles | at most 2, missed | `make top-restart` |
| Committed loads per cycle, groups of eight loads of consecutive doublewords, each through its own base register, all-hit cache, whole back end | 3.11 | 4, missed | `make top-load-rate` |
| Loads per cycle, independent all-hit loads, load-store unit alone | 4.00 | 4 | `make test-lsu` (`lsu_load_stream`) |
| Load-to-use latency of an all-hit load, from address generation to the tag and to the value | 4 and 6 cycles | report | `make test-lsu` (`lsu_load_stream`) |
| Unbalance degree, 3/4 `addi` from one register and 1/4 `lui` | 0.0% | report, above 85% listed | `make top-unbalance` |
| Unbalance degree, IPC kernel | 17.8% | report, above 85% listed | `make top-ipc` |
| Unbalance degree, four AUIPC kernels | 0.0% | report, above 85% listed | `make top-ipc-auipc` |
| Unbalance degree, 20 random ALU programs | 0% to 16% | report, above 85% listed | `make top-rand-alu` |
| Unbalance degree, dependent chains across clusters | 100% | report, above 85% listed | `make top-chain_cross` |
| Unbalance degree, independent loads | 4.9% | report, above 85% listed | `make top-load-rate` |
| Share of register-file copies, wakeup arrays and bypass networks in the cell area of the whole back end (220,249.2 µm² in 1,825,740 standard cells and 32 RAM macros of 2,637.2 µm²) | 25.6% | under 40% | `make synth` (`synth-area`) |
| Worst setup slack at 384 MHz, slow corner, before placement: whole back end, every unit synthesized again | 0.0 ps, at the register-file latches, which borrow | no negative slack | `make synth` (`synth-timing`) |
| Same, worst flop data pin or output (the LQ's response record through the fault pick into the completion registers), bundle port to a decode queue slice +294.5 ps, cache response to a result buffer's entry +301.4 ps | +195.4 ps | no negative slack | `make synth` (`synth-timing`) |
| Worst setup slack at 384 MHz, slow corner, before placement: rename (79,740 cells) | +327 ps | no negative slack | `make synth-unit UNIT=fl_rename` |
| Same, recovery with its checkpoint store (28,850 cells) | +755 ps | no negative slack | `make synth-unit UNIT=fl_recover` |
| Same, wakeup array (4,040 cells) | +1345 ps | no negative slack | `make synth-unit UNIT=fl_wakeup` |
| Same, scheduler with its wakeup arrays (65,024 cells) | +287.0 ps | no negative slack | `make synth-unit UNIT=fl_sched` |
| Same, cluster execute and bypass (23,761 cells) | +308 ps | no negative slack | `make synth-unit UNIT=fl_cluster` |
| Same, multiply and divide pair (34,067 cells) | +499.9 ps | no negative slack | `make synth-unit UNIT=fl_muldiv` |
| Same, PC table of the 16 checkpoints with four read ports (17,272 cells) | +1154 ps | no negative slack | `make synth-unit UNIT=fl_pc_table` |
| Same, reorder buffer (69,701 cells, 32 of them RAM macros of 2,637 µm² in all) | +585.4 ps | no negative slack | `make synth-unit UNIT=fl_rob` |
| Same, ROB payload banks alone (20,081 cells, 32 of them RAM macros) | +1144 ps | no negative slack | `make synth-unit UNIT=fl_rob_payload` |
| Same, whole load-store unit (591,221 cells: LQ 278,779, SQ 230,866, write-back with its result buffers 24,097, cache tags 28,702), worst path from the cache response through the LQ arrivals into a result buffer's entry | +321.9 ps | no negative slack | `make synth-unit UNIT=fl_lsu SYNTH_THREADS=2` |
| Same, worst path from the cache response to an LQ register (the arrivals' record of the lane that carried each response) | +915.8 ps | no negative slack | `make synth-unit UNIT=fl_lsu SYNTH_THREADS=2` |
| Run time of that target on the 8-core machine with two threads, beside three layout runs | 24.6 min | under 30 min | `make synth-unit UNIT=fl_lsu SYNTH_THREADS=2` |
| Same, CSR and trap unit (7,729 cells) | +1432 ps | no negative slack | `make synth-unit UNIT=fl_csr` |
| Same, one load-store pipe (3,769 cells) | +1074.8 ps | no negative slack | `make synth-unit UNIT=fl_lsu_pipe` |
| Same, LSU cache tag pool (27,114 cells) | +1049.3 ps | no negative slack | `make synth-unit UNIT=fl_lsu_tags` |
| Same, LSU write-back with its four result buffers and completion registers (22,861 cells, at most 4,534 per buffer) | +936.0 ps | no negative slack | `make synth-unit UNIT=fl_lsu_writeback` |
| Same, one LQ order check with its four compare slices (11,465 cells) | +368.3 ps | no negative slack | `make synth-unit UNIT=fl_lq_order` |
| Same, steering (25,940 cells) | +217.4 ps | no negative slack | `make synth-steer` |
| Cells of rename's layout units: map table `fl_map_table` | 24,019 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, busy table `fl_busy_table` | 18,606 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, group control and dispatch register `fl_rename_group` | 14,424 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, one of four free lists `fl_freelist` | 5,688 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Cells of the ROB's layout units: payload banks `fl_rob_payload` with their 32 macros | 22,025 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, status flags `fl_rob_status` | 22,178 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, dispatch routing `fl_rob_dispatch` | 10,643 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, commit selection and outputs `fl_rob_commit` | 10,412 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, exception record `fl_rob_exception` | 3,824 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, pointers and the dispatch register `fl_rob_pointers` | 619 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, connections in `fl_rob` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Cells of the LSU's layout units: cache tag pool `fl_lsu_tags` | 27,534 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ entry status `fl_lq_status` | 19,107 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ dispatch fields `fl_lq_fields` | 17,456 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, one of six LQ footprint slices `fl_lq_address` | 13,931 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ arrivals `fl_lq_arrival` | 8,667 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ order-check keys `fl_lq_keys` | 6,188 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, one of eight LQ virtual-address byte slices `fl_lq_address` | 5,485 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, cache lane arbitration `fl_lsu_lanes` | 5,471 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ forwarded-lane slice `fl_lq_address` | 4,525 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, largest of four result buffers `fl_lsu_result` | 4,536 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, memory pipe feed and fence barrier `fl_lsu_feed` | 3,804 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, atomic at the ROB head `fl_lsu_atomic` | 4,375 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, one of four memory pipes `fl_lsu_pipe` | 3,802 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ resend and fault picks `fl_lq_pick` | 2,595 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, one of four compare slices of an LQ order check `fl_lq_order_slice` | 2,407 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ access-offset slice `fl_lq_address` | 2,034 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ ring pointers `fl_lsu_ring` | 1,522 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ resend candidate `fl_lq_resend` | 774 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, LQ retry and side-port records `fl_lq_side` | 651 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, write-back stages and completion registers `fl_lsu_complete` | 6,772 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, connections in `fl_lsu_writeback` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lsu_writeback` |
| Same, mark of one of four LQ store checks `fl_lq_order_mark` | 1,739 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, mark of one of four LQ load checks `fl_lq_order_mark` | 700 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, connections in `fl_lq_order` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq_order` |
| Same, connections in `fl_lq` itself, not laid out | 0 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, connections in `fl_lsu` itself, not laid out | 0 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, SQ second-page address slice `fl_sq_address` with its window read | 25,524 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ drain window `fl_sq_drain` | 24,510 | at most 40,000 per layout run | `make synth` (`synth-area`) |
| Same, SQ first-page address slice `fl_sq_address` with its window read | 21,939 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, one of two SQ 32-bit data slices `fl_sq_data` with its window read | 21,253 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ entry control, commit pointer, completion pick and store event `fl_sq_control` | 18,361 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ entry fields `fl_sq_fields` | 15,513 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, one of four SQ searches `fl_sq_search` | 14,571 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ low address slice `fl_sq_address` with its window read | 11,621 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ footprint rebuild `fl_sq_footprint` | 6,640 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ ring pointers `fl_lsu_ring` at 48 entries | 1,242 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ retry pick `fl_sq_retry` | 1,264 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, SQ connections in `fl_sq` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Cells of the scheduler's layout units: one of three payload field slices `fl_sched_payload_slice` (28 entries of 35 bits) | 11,060 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, entry state, age matrix, requests, grants and multiply tag delay `fl_sched_state` | 8,845 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, dispatch compaction and placement, kill decode and occupancy count `fl_sched_dispatch` | 8,444 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, payload branch-mask slice `fl_sched_payload_slice` with its clear (28 entries of 16 bits) | 5,068 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, select `fl_sched_select` | 4,661 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, wakeup array of the entries `fl_wakeup` | 4,040 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, wakeup array of the dispatched micro-ops `fl_wakeup` | 786 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, connections in `fl_sched_payload`, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, connections in `fl_sched` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Cells of the register-file copy's layout unit: one of four 16-bit slices `fl_regfile_slice` | 14,536 | at most 40,000 per layout run | `make synth-unit UNIT=fl_regfile_copy` |
| Same, connections in `fl_regfile_copy` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_regfile_copy` |
| Worst setup slack at 384 MHz, slow corner, before placement: decode with its queue (123,272 cells) | +294.5 ps | no negative slack | `make synth-unit UNIT=fl_decode` |
| Cells of decode's layout units: the largest of three queue slices `fl_decode_queue` | 30,126 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, bundle handshake, crack, compaction and producer distances `fl_decode_crack` | 25,590 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, one of eight word decoders `fl_decoder` | 946 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, connections in `fl_decode` itself, not laid out | 0 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |

The LQ records the outcome of a load response a cycle after the response and gives its picks and order checks the
entry state with that record applied (Results and latency in the microarchitecture document). The load figures
before and after that change are these:

| Figure | Before | After | Measured by |
|---|---|---|---|
| Load-to-use latency of an all-hit load, from address generation to the tag and to the value | 4 and 6 cycles | 4 and 6 cycles | `make test-lsu` (`lsu_load_stream`) |
| Loads per cycle, independent all-hit loads, load-store unit alone | 4.00 | 4.00 | `make test-lsu` (`lsu_load_stream`) |
| Committed loads per cycle, groups of eight loads of consecutive doublewords, each through its own base register, whole back end | 3.11 | 3.11 | `make top-load-rate` |
| Committed IPC, unrolled kernel of independent one-source and no-source ALU operations | 7.73 | 7.73 | `make top-ipc` |

These layout runs have finished, and every net is routed in each. Cells and area count every placed cell except tap,
filler and decap cells. Slacks are the worst over all paths at each corner, and the run time is the wall time of the
whole flow. The column "Run" tells which runs were made on the current RTL, config and SDC in one work folder with
three threads each beside two to three others ("current"), which passed earlier on RTL whose logic has not changed
since and on the same settings ("earlier, same logic"), and which predate a change. The runs whose insertion delay is
"none" were made before the input delays included it and before the clock pin was moved clear of its neighbours, and
the memory pipe's run predates later changes of its cache request, store check and LQ update. Six other runs predate
the current RTL of their units: the LQ ring pointers, which now give the head's next value, the LQ retry and
side-port records, which now split the side port's take into a replay mark and a fault, the SQ retry pick, which now
takes the flush apart from the kill, the mark of an LQ order check, which now has the parameter `UPDATES`, the atomic
at the ROB head, which now offers its registered
request without a second look at the drain, and the LSU result buffer, which now registers its kept lanes. The
register-file slice's setup slack is that of its latch data pins, which borrow, as in synthesis. A run made with no
insertion delay understates hold and overstates setup by 31 ps. Every run in the table has more than that margin on
both, which is reasoning from its figures, not a new run.

| Unit | Cells | Area (µm²) | Utilization | Setup slack WC | Hold slack WC | Setup slack BC | Hold slack BC | Router DRC | Input insertion delay | Run time | Run | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| Word decoder | 867 | 76.8 | 32.1% | +629 ps | +161 ps | +1112 ps | +161 ps | 0 | 31 ps | 10 min | earlier, same logic | `make pnr-unit UNIT=fl_decoder` |
| Wakeup array | 4,037 | 532.9 | 33.7% | +992 ps | +249 ps | +1290 ps | +204 ps | 0 | 31 ps | 6 min | current | `make pnr-unit UNIT=fl_wakeup` |
| Free list | 5,301 | 705.4 | 34.6% | +835 ps | +108 ps | +1494 ps | +53 ps | 0 | 31 ps | 16 min | current | `make pnr-unit UNIT=fl_freelist` |
| Divider | 3,464 | 439.6 | 36.6% | +814 ps | +34 ps | +1440 ps | +48 ps | 0 | 31 ps | 10 min | current | `make pnr-unit UNIT=fl_div` |
| ROB exception record | 4,556 | 522.2 | 39.7% | +885 ps | +140 ps | +1518 ps | +89 ps | 0 | 31 ps | 17 min | current | `make pnr-unit UNIT=fl_rob_exception` |
| CSR and trap unit | 7,512 | 1095.3 | 35.9% | +1199 ps | +44 ps | +1666 ps | +49 ps | 0 | 31 ps | 34 min | earlier, same logic | `make pnr-unit UNIT=fl_csr` |
| Memory pipe | 5,016 | 595.9 | 42.5% | +969 ps | +31 ps | +1286 ps | +32 ps | 0 | none | 25 min | older SDC | `make pnr-unit UNIT=fl_lsu_pipe` |
| Scheduler select | 5,939 | 646.2 | 40.3% | +334 ps | +276 ps | +972 ps | +215 ps | 0 | 31 ps | 14 min | current | `make pnr-unit UNIT=fl_sched_select` |
| Rename's busy table | 17,464 | 1840.0 | 33.8% | +618 ps | +37 ps | +1115 ps | +65 ps | 0 | none | 66 min | older SDC | `make pnr-unit UNIT=fl_busy_table` |
| ROB commit selection | 13,243 | 1674.2 | 41.5% | +575 ps | +35 ps | +1125 ps | +44 ps | 0 | none | 49 min | older SDC | `make pnr-unit UNIT=fl_rob_commit` |
| ROB dispatch routing (22% core) | 12,437 | 1024.4 | 24.3% | +457 ps | +204 ps | +1030 ps | +164 ps | 0 | none | 22 min | older SDC | `make pnr-unit UNIT=fl_rob_dispatch` |
| PC table of the checkpoints | 17,583 | 2433.8 | 36.7% | +591 ps | +95 ps | +1076 ps | +53 ps | 0 | none | 76 min | older SDC | `make pnr-unit UNIT=fl_pc_table` |
| LQ retry and side-port records | 620 | 53.3 | 33.7% | +785 ps | +161 ps | +1201 ps | +161 ps | 0 | 31 ps | 6 min | older RTL | `make pnr-unit UNIT=fl_lq_side` |
| SQ retry pick | 1,266 | 142.1 | 36.1% | +1245 ps | +88 ps | +1678 ps | +67 ps | 0 | 31 ps | 19 min | older RTL | `make pnr-unit UNIT=fl_sq_retry` |
| Ring pointers of the LQ, 64 entries | 1,640 | 148.5 | 35.6% | +928 ps | +119 ps | +1248 ps | +72 ps | 0 | 31 ps | 15 min | older RTL | `make pnr-unit UNIT=fl_lsu_ring` |
| Small wakeup arrays of the dispatched micro-ops, 4 entries | 856 | 115.4 | 33.9% | +1197 ps | +257 ps | +1374 ps | +208 ps | 0 | 31 ps | 4 min | current | `make pnr-unit UNIT=fl_wakeup-small` |
| LQ access-offset slice | 2,140 | 262.8 | 37.2% | +972 ps | +109 ps | +1269 ps | +54 ps | 0 | 31 ps | 26 min | earlier, same logic | `make pnr-unit UNIT=fl_lq_address-offset` |
| LQ resend candidate | 1,225 | 132.1 | 46.7% | +1184 ps | +53 ps | +1371 ps | +105 ps | 0 | 31 ps | 7 min | earlier, same logic | `make pnr-unit UNIT=fl_lq_resend` |
| Mark of one LQ order check | 2,400 | 240.5 | 41.5% | +303 ps | +222 ps | +961 ps | +190 ps | 0 | 31 ps | 7 min | older RTL | `make pnr-unit UNIT=fl_lq_order_mark` |
| One compare slice of an LQ order check | 3,653 | 411.1 | 44.8% | +1000 ps | +228 ps | +1283 ps | +193 ps | 0 | 31 ps | 7 min | earlier, same logic | `make pnr-unit UNIT=fl_lq_order_slice` |
| LQ resend and fault picks | 3,986 | 346.1 | 49.9% | +331 ps | +319 ps | +977 ps | +236 ps | 0 | 31 ps | 9 min | earlier, same logic | `make pnr-unit UNIT=fl_lq_pick` |
| Multiply and divide turns and routing | 1,739 | 142.2 | 53.8% | +1026 ps | +100 ps | +1287 ps | +50 ps | 0 | 31 ps | 8 min | current | `make pnr-unit UNIT=fl_muldiv_route` |
| Cluster execute and bypass (30% core) | 29,240 | 3291.2 | 35.0% | +193 ps | +41 ps | +1109 ps | +28 ps | 0 | 31 ps | 92 min | current | `make pnr-unit UNIT=fl_cluster` |
| Rename's group control (25% core) | 21,832 | 2677.2 | 32.6% | +96 ps | +41 ps | +890 ps | +50 ps | 0 | 31 ps | 45 min | earlier, same logic | `make pnr-unit UNIT=fl_rename_group` |
| Multiplier | 30,140 | 3786.4 | 35.9% | +223 ps | +56 ps | +1194 ps | +30 ps | 0 | 31 ps | 56 min | current | `make pnr-unit UNIT=fl_mul` |
| Map table | 22,960 | 2392.1 | 35.2% | +681 ps | +71 ps | +1141 ps | +61 ps | 0 | 31 ps | 48 min | earlier, same logic | `make pnr-unit UNIT=fl_map_table` |
| Steering (25% core) | 36,097 | 4040.0 | 31.0% | +52 ps | +52 ps | +818 ps | +48 ps | 0 | 31 ps | 113 min | current | `make pnr-unit UNIT=fl_steer` |
| Register-file slice, 16 bits of a copy | 14,168 | 1708.5 | 36.8% | 0 ps | +190 ps | 0 ps | +166 ps | 0 | 31 ps | 75 min | earlier, same logic | `make pnr-unit UNIT=fl_regfile_slice` |
| ROB pointers | 617 | 77.5 | 37.1% | +1318 ps | +104 ps | +1433 ps | +52 ps | 0 | 31 ps | 2 min | earlier, same logic | `make pnr-unit UNIT=fl_rob_pointers` |
| Recovery with its checkpoint store | 30,285 | 4407.9 | 37.4% | +298 ps | +68 ps | +926 ps | +52 ps | 0 | 31 ps | 35 min | earlier, same logic | `make pnr-unit UNIT=fl_recover` |
| Atomic at the ROB head | 5,603 | 629.3 | 42.6% | +1325 ps | +29 ps | +1433 ps | +31 ps | 0 | 31 ps | 18 min | older RTL | `make pnr-unit UNIT=fl_lsu_atomic` |
| Largest of the four LSU result buffers | 4,784 | 610.0 | 37.5% | +808 ps | +56 ps | +1199 ps | +47 ps | 0 | 31 ps | 22 min | older RTL | `make pnr-unit UNIT=fl_lsu_result` |
| Scheduler entry state (10% core) | 10,288 | 1220.7 | 11.1% | +701 ps | +47 ps | +1134 ps | +47 ps | 0 | 31 ps | 45 min | current | `make pnr-unit UNIT=fl_sched_state` |
| Scheduler dispatch (10% core) | 11,064 | 1147.2 | 11.4% | +53 ps | +178 ps | +847 ps | +89 ps | 0 | 31 ps | 48 min | current | `make pnr-unit UNIT=fl_sched_dispatch` |
| Scheduler payload field slice, 35 bits | 11,589 | 1408.3 | 37.1% | +979 ps | +38 ps | +1268 ps | +52 ps | 0 | 31 ps | 37 min | current | `make pnr-unit UNIT=fl_sched_payload_slice` |
| Scheduler payload branch-mask slice | 5,410 | 666.4 | 37.3% | +1133 ps | +48 ps | +1346 ps | +56 ps | 0 | 31 ps | 24 min | current | `make pnr-unit UNIT=fl_sched_payload_slice-bmask` |
| ROB status flags | 20,895 | 2414.6 | 34.8% | +351 ps | +33 ps | +939 ps | +52 ps | 0 | 31 ps | 95 min | current | `make pnr-unit UNIT=fl_rob_status` |
| LQ arrivals | 10,354 | 1121.1 | 39.9% | +467 ps | +31 ps | +1035 ps | +41 ps | 0 | 31 ps | 37 min | current | `make pnr-unit UNIT=fl_lq_arrival` |
| LSU write-back stages and completion registers | 7,617 | 1059.5 | 38.8% | +968 ps | +32 ps | +1262 ps | +23 ps | 0 | 31 ps | 27 min | current | `make pnr-unit UNIT=fl_lsu_complete` |

Every gate-level run passes within the 8 GB limit. On the whole back end's joined netlist from the clean `make synth`
run above (1,808,671 cells and 32 RAM macros), `mem_ldst` retires its 257 instructions in 1,502 cycles and passes all
17,693 checks against its golden log, and the reset check finds 21 of the 34 control bits unknown before reset and
every one known in the 64 cycles after it. The times are those of the loaded 8-core machine, beside two layout runs.

| Run | Result | Time | Peak memory | Measured by |
|---|---|---|---|---|
| Program `mem_ldst` on the whole back end in Verilator | PASS | 21 min 45 s | 4.4 GB | `make -j 2 gate-sim JOBS=2` |
| Reset from X of the whole back end in Icarus | PASS | 2 min 16 s | 4.9 GB | `make gate-reset` |
| CSR unit test on the `fl_csr` netlist, three seeds | PASS | 55 s | 0.3 GB | `make gate-csr JOBS=2` |
| Reset from X of the `fl_csr` netlist | PASS | 3 s | 0.2 GB | `make gate-reset-csr` |

`make test` prints the IPC and unbalance degree of every program, and `doc/known_issues.rst` lists every run above
85%. `make -j 2 synth`, with every one of the 21 units synthesized again, finished in 39 minutes on the 8-core machine beside
two to four layout runs, on the current RTL. The gate-level runs of the whole back end above used an earlier netlist,
from before the CSR unit's change, and were not run on the current one. Of the unit figures above that name `make
synth-unit`, those of the ROB, decode, the scheduler, the LSU, the LSU write-back, the cache tag pool, the SQ, the
register-file copy and the CSR unit were measured on the current RTL or on RTL whose later changes do not reach the
unit, and the others may predate later changes of their units. Many units have not been laid out on the current RTL
(see the known issues).
