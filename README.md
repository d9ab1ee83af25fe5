# Fleecy-OoO

Fleecy-OoO is the 8-wide, 4-cluster out-of-order integer and memory back end of a 64-bit RISC-V core (RV64IMA with
Zicsr, Zba and Zbb). It is organized by register write and read specialization (WSRS): cluster Ci writes only
physical register subset Si, and the subsets of a micro-op's operands choose its cluster. The RTL is SystemVerilog
for one 384 MHz clock on ASAP7.

```
  bundle (8 x 32-bit words)                                   redirect
        |                                                        ^
   +----v-----+   +---------+   +---------------------+   +------+------+
   |  decode  |-->|  steer  |-->| rename, 4 free lists|-->|  ROB (224)  |--> trace
   |  + queue |   | B1, B0  |   | map table           |   |  commit x8  |
   +----------+   +---------+   +----------+----------+   +------^------+
                                           | dispatch            | completion
          +-----------------+--------------+--+-----------------+|
          v                 v                 v                 v|
   +-------------+   +-------------+   +-------------+   +-------------+
   | sched C0    |   | sched C1    |   | sched C2    |   | sched C3    |
   | ALU ALU AGU |   | ALU ALU AGU |   | ALU ALU AGU |   | ALU ALU AGU |
   | writes S0   |   | writes S1   |   | writes S2   |   | writes S3   |
   +------+------+   +------+------+   +------+------+   +------+------+
          +--- mul/div 0 ---+                 +--- mul/div 1 ---+
   register file: S0..S3, each two 88x64 copies with 4 reads and 3 writes
   (the load-store unit, recovery and CSR unit are not built yet)
```

## Features

Built, tested at unit level and running together at the top level against QEMU:

- Decode of RV64IMA, Zicsr, Zba and Zbb into micro-ops, with AMO and SC cracking and a 32-entry decode queue.
- Steering with subset-bit vectors, in-group chains, operand swap and a balance bias.
- Rename with four free lists, exact-count pick, expand and merge, map table, busy table and retirement map.
- Reorder buffer of 224 entries with 8-wide allocation, commit and trace.
- Four cluster schedulers of 28 entries with six-tag wakeup per operand.
- Register file of four subsets, each two latch-array copies with 4 reads and 3 writes.
- Execute with two ALUs, a branch unit and bypass per cluster, and a shared multiplier and divider per cluster pair.

Not built yet: the load-store unit (load and store queues, cache and DTLB ports), branch recovery (checkpoints and
mispredict restart), and the CSR and trap unit. Until they exist, the cache, DTLB, redirect and interrupt ports are
held idle, a program stops at its first load, store, AMO or CSR access, a trap stops commit, and the front end must
deliver the correct path. The last section of the interface specification gives the exact behavior, and
`doc/known_issues.rst` lists every gap.

## Documents

- `doc/interface.rst`: ports, handshakes, ordering and reset, enough to build a testbench from.
- `doc/microarchitecture.rst`: units, pipeline and the WSRS rules.
- `doc/lsu_ordering.rst`: the load-store ordering and replay rules and their Murphi models.
- `doc/design_review.rst`: the cases that broke the plan and the tests that cover them.
- `doc/verification.rst`: the test plan and the make targets.
- `doc/formal.rst`: the SymbiYosys proofs, their depths and what they leave out.
- `doc/known_issues.rst`: failing tests, missed targets and features not built.
- `include/fl_csr.h`: CSR numbers and fields seen by software.

## Use

You need Verilator 5, Yosys with `read_slang`, slang, eqy, `gcc-riscv64-unknown-elf` and `qemu-user`. The test command
is

```
make lint test elab mutants
```

`.ci/run` installs the packages and runs it. `make model` runs the Murphi models (needs `rumur`), `make formal` the
SymbiYosys proofs of `doc/formal.rst`, and `make synth-steer` synthesizes and times the steering unit with the
OpenROAD flow (needs `FLOW_HOME`). None of these three is part of CI.

Spike is not available from the package registries this project builds from, so the golden commit log comes from
QEMU's RISC-V user-mode emulator (`qemu-riscv64` from Debian's `qemu-user`), run one instruction per translation block
with its CPU-state log. It executes the same programs and gives every retired PC and register value, which is what
the comparison needs.

## Measured results

All figures are at the default sizes with random initial state.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Committed IPC, unrolled kernel of independent one-source and no-source ALU operations, all-hit cache | 6.23 | at least 5.0 | `make top-ipc` |
| Unbalance degree, 3/4 `addi` from one register and 1/4 `lui` | 9.4% | report, above 85% listed | `make top-unbalance` |
| Unbalance degree, IPC kernel | 89.1% | report, above 85% listed | `make top-ipc` |
| Unbalance degree, 20 random ALU programs | 12% to 56% | report, above 85% listed | `make top-rand-alu` |
| Unbalance degree, dependent chains across clusters | 100% | report, above 85% listed | `make top-chain_cross` |
| Steering unit alone, worst slack at 384 MHz, slow corner, before placement | +300 ps | no negative slack | `make synth-steer` |

`make test` prints the IPC and unbalance degree of every program. The mispredict restart and the area split of
`make synth` have not been measured yet.
