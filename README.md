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
- Register file of four subsets, each two latch-array copies with 4 reads and 3 writes.
- Execute with two ALUs, a branch unit and bypass per cluster, and a shared 3-stage multiplier and iterative divider
  per cluster pair.
- Load-store unit with a 64-entry load queue and a 48-entry store queue, four memory pipes, speculative loads with
  ordering replay checked at doubleword grain with byte masks, forwarding from the youngest older overlapping store
  with partial overlap (a load whose bytes only several stores cover together waits for them), load data merged
  with the forwarded bytes at the cache response, misaligned splitting across pages, LR/SC, AMOs and FENCE, and a
  16-slot cache tag pool.
- CSR and trap unit with M, S and U modes, delegation, interrupts taken at commit, WFI, mcycle, minstret and
  mcountinhibit.

`doc/known_issues.rst` lists every rule that is not met yet, every failing test and every missed target.

## Documents

- `doc/interface.rst`: ports, handshakes, ordering, CSRs and reset, enough to build a testbench from.
- `doc/microarchitecture.rst`: units, pipeline, unit boundaries and the WSRS rules.
- `doc/lsu_ordering.rst`: the load-store ordering and replay rules and their Murphi models.
- `doc/design_review.rst`: the cases that broke the plan and the tests that cover them.
- `doc/verification.rst`: the test plan and the make targets.
- `doc/formal.rst`: the SymbiYosys proofs, their depths and what they leave out.
- `doc/known_issues.rst`: failing tests, missed targets and rules not met.
- `include/fl_csr.h`: CSR numbers and fields seen by software.

## Use

You need Verilator 5, Yosys with `read_slang`, slang, SymbiYosys with Bitwuzla, eqy, `gcc-riscv64-unknown-elf` and
`qemu-user`. The test command is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the packages and runs it. `make coverage` runs `make test` with every build instrumented and
merges the line, branch and cover-point data of its runs (see `doc/verification.rst`). If `ccache` is installed, the
Verilator builds keep a compiler cache in `build/ccache`. A unit testbench rebuilt after a small RTL change, as in every planted-fault run, then compiles only
the C++ files that changed. `make formal` runs the SymbiYosys proofs of `doc/formal.rst`. `make model` runs the
Murphi models (needs `rumur`), `make synth` synthesizes the whole back end with the OpenROAD flow and splits
its area by module, and `make synth-unit UNIT=name` synthesizes and times one unit (both need `FLOW_HOME`). These
three are not part of CI. Before synthesis, instances that elaborate to the same logic (the register-file copies, for
example) are merged into one module, so each distinct module is mapped once. `SYNTH_THREADS` (default 4) caps the
threads of each Yosys run.

Spike is not available from the package registries this project builds from, so the golden commit log comes from
QEMU's RISC-V user-mode emulator (`qemu-riscv64` from Debian's `qemu-user`), run one instruction per translation block
with its CPU-state log. It executes the same programs and gives every retired PC and register value, which is what
the comparison needs. Machine-mode programs are compared with the project's reference model.

## Layout

`make pnr` lays out each unit of `PNR_UNITS` in its own run of the stock OpenROAD flow on ASAP7 and then prints one
line of figures per unit. `make pnr-unit UNIT=fl_csr` lays out one unit, and `make pnr-report` prints the table of the
finished runs again. Every run reads the same `syn/config.mk` and `syn/constraint.sdc`, needs `FLOW_HOME` and uses
`PNR_CORES` threads (default 2). None of these targets is part of CI, and a release must pass them.

The whole back end is far past the 40,000 cells that one layout run takes, so it is laid out unit by unit at the
default sizes. The list holds these units, each under that limit: the word decoder, steering, rename's map table, busy
table, group control and free list, the wakeup array, the cluster's execute and bypass, one register-file copy, the
multiplier, the divider, the memory pipe, recovery and the CSR unit. A unit that is instantiated several times (the
eight decoders, four free lists, eight register-file copies and four memory pipes) is laid out once. The layout
units of the ROB, the schedulers, the SQ and decode's queue are each under the limit too (see the results below), but
they are not in the list yet. The LQ is split into layout units too, but only some of them have been measured. The LSU's cache tags and write-back
(`fl_lsu_tags`, `fl_lsu_writeback`) and the arbitration of `fl_muldiv` around the multiplier and divider are not in
the list yet.

A run passes when every net is routed, the router reports no DRC violation, and setup and hold slack are not
negative at the slow (WC) and fast (BC) corners at 2600 ps. Every input has a maximum delay of 520 ps and a minimum
of 130 ps, and every output a maximum of 520 ps and a minimum of 0. The reset is the one timing exception. Its paths
are false until clock tree synthesis and timed from there on, because until placement buffers it the reset reaches
every register on one net. `syn/pnr_report.py` fails a unit whose figures or router log are missing or cannot be
read.

`make gate` runs the netlist of the whole back end from `make synth`. `make gate-sim` runs the top-level testbench
with `mem_ldst` against its golden log under Verilator, and `make gate-reset` starts the netlist from X in Icarus,
holds the reset for 4 cycles and requires every control output (ready, valid and kind bits) to be known in each of
the 64 idle cycles after it. Verilator reads the ASAP7 cell models for the combinational cells and
`dv/gate/asap7_seq_models.v` for the flops, latches and clock gates, whose library models it cannot read. Icarus reads
the library's own models. `make gate-csr` and `make gate-reset-csr` run the CSR unit's test and the same reset check
on the netlist of `fl_csr` alone. `GATE_MACRO_MODELS` names the simulation models of any RAM macros in a netlist.

## Measured results

All figures are at the default sizes with random initial state.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Committed IPC, unrolled kernel of independent one-source and no-source ALU operations, all-hit cache | 7.73 | at least 5.0 | `make top-ipc` |
| Mispredict resolution to rename able to take a group with the restored map and free lists | 2 cycles | at most 2 | `make top-mispredict` |
| Mispredict resolution to the first correct-path micro-op in rename, front end answering next cycle | 4 cycles | at most 2, missed | `make top-mispredict` |
| Committed loads per cycle, independent all-hit loads, whole back end | 2.89 | 4, missed | `make top-load-rate` |
| Loads per cycle, independent all-hit loads, load-store unit alone | 4.00 | 4 | `make test-lsu` (`lsu_load_stream`) |
| Unbalance degree, 3/4 `addi` from one register and 1/4 `lui` | 0.0% | report, above 85% listed | `make top-unbalance` |
| Unbalance degree, IPC kernel | 17.8% | report, above 85% listed | `make top-ipc` |
| Unbalance degree, 20 random ALU programs | 0% to 16% | report, above 85% listed | `make top-rand-alu` |
| Unbalance degree, dependent chains across clusters | 100% | report, above 85% listed | `make top-chain_cross` |
| Unbalance degree, independent loads | 0.0% | report, above 85% listed | `make top-load-rate` |
| Worst setup slack at 384 MHz, slow corner, before placement: rename (77,962 cells) | +505 ps | no negative slack | `make synth-unit UNIT=fl_rename` |
| Same, recovery with its checkpoint store (28,817 cells) | +766 ps | no negative slack | `make synth-unit UNIT=fl_recover` |
| Same, wakeup array (4,040 cells) | +1345 ps | no negative slack | `make synth-unit UNIT=fl_wakeup` |
| Same, scheduler with its wakeup arrays (60,275 cells) | +222 ps | no negative slack | `make synth-unit UNIT=fl_sched` |
| Same, cluster execute and bypass (23,761 cells) | +308 ps | no negative slack | `make synth-unit UNIT=fl_cluster` |
| Same, PC table of the 16 checkpoints with four read ports (17,272 cells) | +1154 ps | no negative slack | `make synth-unit UNIT=fl_pc_table` |
| Same, reorder buffer (69,595 cells, 32 of them RAM macros of 2,637 µm² in all) | +578 ps | no negative slack | `make synth-unit UNIT=fl_rob` |
| Same, ROB payload banks alone (20,081 cells, 32 of them RAM macros) | +1144 ps | no negative slack | `make synth-unit UNIT=fl_rob_payload` |
| Same, load queue after its split into layout units | not measured | no negative slack | `make synth-unit UNIT=fl_lq` (see the known issues) |
| Same, whole load-store unit | not measured, run unfinished | no negative slack, run under 30 minutes | `make synth-unit UNIT=fl_lsu SYNTH_THREADS=4` |
| Same, store queue with its four-wide drain (303,767 cells) | +55 ps | no negative slack | `make synth-unit UNIT=fl_sq` |
| Same, CSR and trap unit (8,436 cells) | +1448 ps | no negative slack | `make synth-unit UNIT=fl_csr` |
| Same, one load-store pipe (3,766 cells) | +1152 ps | no negative slack | `make synth-unit UNIT=fl_lsu_pipe` |
| Same, steering (29,093 cells) | +51 ps | no negative slack | `make synth-steer` |
| Cells of rename's layout units: map table `fl_map_table` | 23,237 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, busy table `fl_busy_table` | 17,991 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, group control and dispatch register `fl_rename_group` | 14,398 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Same, one of four free lists `fl_freelist` | 5,677 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rename` |
| Cells of the ROB's layout units: payload banks `fl_rob_payload` with their 32 macros | 22,025 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, status flags `fl_rob_status` | 22,247 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, dispatch routing `fl_rob_dispatch` | 10,643 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, commit selection and outputs `fl_rob_commit` | 10,246 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, exception record `fl_rob_exception` | 3,824 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Same, pointers in `fl_rob` itself | 610 | at most 40,000 per layout run | `make synth-unit UNIT=fl_rob` |
| Cells of the LQ's layout units: dispatch fields `fl_lq_fields` | 26,127 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq`, earlier cut (see the known issues) |
| Same, entry status `fl_lq_status` | 17,689 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq`, earlier cut |
| Same, resend and result picks `fl_lq_pick` | 2,602 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq`, earlier cut |
| Same, ring pointers `fl_lsu_ring` | 1,498 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq`, earlier cut |
| Same, forwarded-lane slice `fl_lq_address` | 4,578 | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq`, earlier cut |
| Same, footprint, address and data slices, order checks and `fl_lq` itself | not measured | at most 40,000 per layout run | `make synth-unit UNIT=fl_lq` |
| Cells of the SQ's layout units: one of four searches `fl_sq_search` | 19,306 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, the larger of eight address slices `fl_sq_address` | 22,158 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, one of two 32-bit data slices `fl_sq_data` | 29,689 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, virtual addresses `fl_sq_vaddr` | 31,608 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, entry fields `fl_sq_fields` | 22,725 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Same, control, drain and ring in `fl_sq` itself | 25,594 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sq` |
| Cells of the scheduler's layout units: payload `fl_sched_payload` (28 entries of 121 bits) | 38,556 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, dispatch, entry state and age matrix in `fl_sched` itself | 11,219 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, select `fl_sched_select` | 5,346 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, wakeup array of the entries `fl_wakeup` | 4,040 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Same, each of the two wakeup arrays of the dispatched micro-ops `fl_wakeup` | 557 | at most 40,000 per layout run | `make synth-unit UNIT=fl_sched` |
| Worst setup slack at 384 MHz, slow corner, before placement: decode with its queue (126,592 cells) | +338 ps | no negative slack | `make synth-unit UNIT=fl_decode` |
| Cells of decode's layout units: the largest of three queue slices `fl_decode_queue` | 30,274 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, crack, compaction and producer distances `fl_decode_crack` | 27,746 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, one of eight word decoders `fl_decoder` | 956 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |
| Same, bundle handshake in `fl_decode` itself | 682 | at most 40,000 per layout run | `make synth-unit UNIT=fl_decode` |

These layout runs have finished, each on the loaded 8-core machine with two threads, and every net is routed in
each. Cells and area count every placed cell except tap, filler and decap cells. Slacks are the worst over all paths
at each corner, and the run time is the wall time of the whole flow.

| Unit | Cells | Area (µm²) | Utilization | Setup slack WC | Hold slack WC | Setup slack BC | Hold slack BC | Router DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| Word decoder | 887 | 79.2 | 37.0% | +545 ps | +130 ps | +1111 ps | +130 ps | 0 | 17 min | `make pnr-unit UNIT=fl_decoder` |
| Wakeup array | 4,035 | 532.1 | 38.6% | +1026 ps | +218 ps | +1322 ps | +173 ps | 0 | 39 min | `make pnr-unit UNIT=fl_wakeup` |

The gate-level runs on the CSR unit's netlist pass: `make gate-csr` runs the CSR unit test on three seeds, and
`make gate-reset-csr` finds all 16 control bits unknown before reset and every one known in the 16 cycles after it.

`make test` prints the IPC and unbalance degree of every program, and `doc/known_issues.rst` lists every run above
85%. The area split of `make synth`, the timing of the whole back end, the load queue, the layout of the other units
and the gate-level runs of the whole back end have not been measured yet (see `doc/known_issues.rst`).
