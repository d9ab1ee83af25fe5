Verification plan
=================

The block is verified at two levels. Each unit has a self-checking testbench with its own model of the unit, and the
top-level testbench runs RISC-V programs through ``fl_backend`` with behavioral models of the front end, data cache,
DTLB and interrupt source. Expected values come from the project's transaction-level reference model
(``dv/model/fl_ref_model.sv``) and from QEMU's RISC-V emulator, never from the design. The top-level testbench and
the reference model were written from the interface specification without reading the RTL.

Every test is random on fixed seeds, starts from random initial state (``+verilator+rand+reset+2``) and runs with
assertions on. Each prints its progress and ends with a line of the form ``NAME: N passed, M failed``.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make lint``
     - ``verible-verilog-format`` at its default settings on every file of ``rtl/`` and ``rtl/macro/``, which fails
       on a file whose layout it would change, then Verilator ``-Wall`` and slang on the shipped build, with the
       waivers of ``rtl/lint_waivers.vlt``
   * - ``make test``
     - every unit test, the reference model against QEMU, and every top-level test
   * - ``make elab``
     - Yosys reads the whole design and checks for latches outside the register file, loops, and undriven or
       multiply driven nets
   * - ``make coverage``
     - ``make test``, then the merged line, branch and cover-point figures of its runs against their targets
   * - ``make mutants``
     - the planted faults of ``dv/mutants/mutants.tsv``, each on a copy of the tree against its tests and proofs
   * - ``make formal``
     - the SymbiYosys proofs of the formal chapter. The same wrappers run under random stimulus in ``make test``.
   * - ``make model``
     - the Murphi models of the load-store chapter, outside CI
   * - ``make synth``
     - synthesis of the whole back end with the OpenROAD flow, its area split by module against the 40% limit, and
       its setup timing at the slow corner, outside CI
   * - ``make synth-unit UNIT=name``
     - synthesis and setup timing of one unit on its own, with its cell count per module, outside CI
   * - ``make gate``
     - ``make gate-sim`` and ``make gate-reset`` on the joined netlist of ``make synth``, outside CI
   * - ``make gate-csr``, ``make gate-reset-csr``
     - the CSR unit test and the reset from X on the netlist of ``fl_csr`` alone, outside CI

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Main checks
   * - ``test-decode``
     - ``fl_decode``, ``fl_decode_crack``, ``fl_decoder``, ``fl_decode_queue``
     - every encoding against a table-driven decoder, illegal words, cracking, producer distances, queue handshake,
       flush and reset in mid-traffic
   * - ``test-steer``
     - ``fl_steer``
     - cluster legality against a register-comparing model, swap forms, group cut, writer counts, vectors and restore,
       the rest of a partly placed group with its recounted writers, all registers in one subset, two sources in one
       subset, an AMO or SC kept whole in its group (data parts in the last and the middle slots, ahead of address
       parts that would be the fifth micro-op of a cluster), the unbalance degree of two streams
   * - ``test-rename``
     - ``fl_rename``, ``fl_rename_group``, ``fl_freelist``, ``fl_map_table``, ``fl_busy_table``, ``fl_ckpt``
     - every renamed field against a model, no register handed out twice, conservation per subset every cycle, sizes
       40, 41, 44, 88, 100 and 128, a group that waits for registers, LQ, SQ or a checkpoint, a group placed in
       part for lack of LQ or SQ room, branch masks and clears, 2 to 16 checkpoints, flush, a kill while an
       exact-count pick waits in R, and each list emptied from reset with every window entry inside the subset
   * - ``test-recover``
     - ``fl_recover``, ``fl_ckpt``
     - oldest-first pick among up to four mispredicts against a model, clears of correct branches older than the
       kill, an older mispredict after a younger one, commit redirects against mispredicts, checkpoint contents and
       tails, 2, 5 and 16 checkpoints
   * - ``test-rob``
     - ``fl_rob`` with all its units
     - commit order and width, trace records, LQ and SQ release bits, traps, interrupts in place of the oldest entry
       and after a sent atomic or a WFI, replay and serializing redirects, FENCE held for the store drain, must-be-oldest
       entries, cracked instructions, kill and flush, and a dispatch with no allocation, which must stop the run
       at the ROB's dispatch assertion
   * - ``test-ram``
     - ``fl_ram_1r1w`` and the macro models
     - every read against a model of the array, including reads of the row written at the same edge and the hold
       between reads, on five shapes (28 x 143 in flip-flops, and 28 x 143, 90 x 46, 60 x 100 and 200 x 64 on macros,
       which between them use all three macro shapes and tile in width and in depth)
   * - ``test-csr``
     - ``fl_csr``
     - every CSR read and its legality against a model of the privileged rules, writes with read-modify-write,
       traps with delegation and vectored interrupts, MRET and SRET, the interrupt choice, privilege outputs,
       translation context and DTLB flush, counters with mcountinhibit, flushed accesses, and CSRRS and CSRRC of
       mcycle and minstret (register and immediate forms) from 1 to 8 below a carry, committed 1 to 6 cycles after
       the response and read back afterwards
   * - ``test-sched``
     - ``fl_sched``, ``fl_sched_dispatch``, ``fl_sched_state``, ``fl_wakeup``, ``fl_sched_select``,
       ``fl_sched_payload``, ``fl_sched_payload_slice``
     - cycle-exact select against a model, readiness timing for own and neighbor tags, lanes, multiplier and divider
       slots, AUIPC on ALU 0 only, must-be-oldest entries, kill, flush, depths 8, 28 and 32
   * - ``test-alu``
     - ``fl_alu``, ``fl_bru``
     - every operation in all swap and immediate forms against a reference computation, branch targets and
       mispredicts
   * - ``test-cluster``
     - ``fl_cluster``, ``fl_regfile_subset``
     - cycle-exact bypass timing within and across clusters, subset ownership of writes and reads, PC reads by
       checkpoint, AUIPC resolution, register-file write and read timing at sizes 40, 41 and 128, with the
       destinations a cycle ahead of the data and one write in eight cancelled after its destination
   * - ``test-muldiv``
     - ``fl_muldiv``
     - every multiply and divide against 128-bit arithmetic, slot alternation, divider busy and writeback slot,
       result destinations before the kill of their cycle, kill and flush, reset in mid-traffic
   * - ``test-lsu``
     - ``fl_lsu``, ``fl_lq``, ``fl_sq``
     - every committed load against the ordering reference, every store written once and in order, cache tag
       rules, load port timing, completions and exceptions, queue tails and free counts, the drain age,
       random traffic on nine seeds and the directed cases below, queue depths 64/48 and 16/12
   * - ``test-lsu-smoke``
     - ``fl_lsu``
     - 3,000 random loads and stores checked against a sequential memory, with cache stalls and misses, DTLB
       misses, kills and flushes, at 64/48, 16/12 and 16/30. The SQ depth of 30 is not a multiple of the drain
       window, so its window reads select from all entries. Stores presented together must share no byte, and at
       least one cycle must have two stores taken.
   * - ``refmodel-test``
     - reference model
     - every program against the QEMU log, every machine-mode program by its own checks, and 540 directed
       privileged-mode checks
   * - ``refmodel-priv``
     - reference model
     - the recovery and corner-case programs that run in user mode, against the QEMU log
   * - ``formal-sim-rename``, ``formal-sim-owner``, ``formal-sim-freelist``, ``formal-sim-sched``,
       ``formal-sim-lsu-tags``, ``formal-sim-rob``
     - the formal wrappers of ``fl_rename`` (two), ``fl_freelist`` (at subset sizes 40, 41 and 44), ``fl_sched``,
       ``fl_lsu_tags`` and ``fl_rob``
     - every check of the formal chapter as a concurrent assertion, with the unit's own assertions, over 5,000 random
       cycles on two seeds with a reset in mid-traffic

Top-level tests
---------------

The checker pairs each committed instruction with the last write of its physical register and compares the PC, the
destination and its value with the QEMU log of the same program and with the reference model. It also checks at the
ports that every destination register lies in the subset of the cluster that executed the instruction, that each
register-write port writes only its own cluster's subset, and that nothing moves during reset. A cycle watchdog
fails a run that stops committing.

The checker also keeps, for every architectural register, the physical register that its last commit named. That
register holds a committed value until a younger commit of the same ``rd`` frees it, and a write to it in that time
fails the run. This catches the late result of a killed or flushed load that lands after the correct-path
instruction which reuses its register has committed, which the value comparison at commit cannot see.

The read half of the second invariant is asserted inside the block. The testbench binds an operand read check
(``dv/tb/fl_tb_read_check.sv``) into ``fl_backend`` in every top-level build. For every source of every micro-op in
register read on cluster c, it asserts that the source lies in its allowed pair (subsets c and c xor 1 for the first
operand, c and c xor 2 for the second), that the port of that subset's copy which serves the micro-op's lane reads
the source's row, and that the value the cluster takes on the lane (``lane_read`` in ``fl_cluster``) is that
port's data. A failed assertion stops the run. The check reads the issue ports, the register-file read ports and
the lane values, and drives nothing.

The programs live in ``dv/tests/cases``, except the access-fault and page-fault programs, which pass only with
their faults injected and therefore sit in ``dv/tests/cases/fault``. ``dv/tb/tb.mk``, ``dv/tb/priv.mk``,
``dv/tb/recover.mk``, ``dv/tb/fault.mk``, ``dv/tb/release.mk``, ``dv/tb/resolve.mk`` and, for the load-store
programs, ``dv/tests/tests.mk`` and ``dv/tb/lsu.mk`` list the top-level targets, the parameter sweeps and the
tests that are expected to fail, which ``make test-known`` runs. A run that is given a target (``+ipc_target``,
``+load_rate_target`` or ``+restart_target``) fails when it misses it. ``top-load-rate`` and ``top-restart`` miss
theirs and are on the known-fail list. ``make test-known`` counts a listed test as an expected failure only when its
checker gave the failing verdict, and fails when one stopped before that, in its build for example.

.. list-table:: Program, throughput, reset and size targets
   :header-rows: 1

   * - Target
     - Programs
     - Stimulus
   * - ``top-PROGRAM``
     - each program of ``dv/tests/cases`` on its own
     - the common stressed front end and cache, seed 1
   * - ``top-rand-alu``
     - ``rand_alu_1`` to ``rand_alu_20``
     - the common stressed front end and cache, one seed per program
   * - ``top-ipc``
     - ``ipc_kernel``
     - full bundles and an all-hit cache, and the run fails below an IPC of 5.0
   * - ``top-ipc-miss``
     - ``ipc_kernel``
     - as ``top-ipc`` against an IPC of 9.0, which an 8-wide commit cannot reach. The test passes only if the checker
       fails the run with the missed target as its one error.
   * - ``top-ipc-auipc``
     - ``ipc_auipc_8``, ``ipc_auipc_32``, ``ipc_auipc_8_uneven``, ``ipc_auipc_32_uneven``
     - full bundles and an all-hit cache, with the IPC reported and no target. Each kernel has the operations of
       ``ipc_kernel`` with a PC-relative address (AUIPC, then an ADDI of its result) in every 8 or every 32
       instructions, evenly spaced, or 3, 13, 5 and 11 and 20 and 44 instructions apart in the uneven ones.
   * - ``top-unbalance``
     - ``unbalance_kernel``
     - full bundles and an all-hit cache, with the unbalance degree reported
   * - ``top-reset``
     - ``rand_alu_3``, ``ipc_kernel``, ``chain_cross``
     - a reset in mid-traffic at cycle 300, 700 and 200, the last one a single cycle long, after which the program
       runs again from its start
   * - ``top-rand-init``
     - ``one_subset``, ``c_mix``, ``rand_alu_4``
     - the stressed stimulus with random initial state on seeds 11, 12 and 13
   * - ``top-fetch-fault``
     - ``chain_local``
     - a fetch page fault in the middle of the loop, which must end the run with its trap
   * - ``top-sweep-s40d8``, ``top-sweep-s41``, ``top-sweep-s44``, ``top-sweep-s100``, ``top-sweep-s128d32``
     - ``one_subset``, ``dyadic_same``, ``rand_alu_5``
     - the stressed stimulus at subset size 40 with 8 scheduler entries, a 16-entry LQ, a 12-entry SQ and two
       checkpoints, at subset sizes 41, 44 and 100, and at subset size 128 with 32 scheduler entries

Front end, recovery and interrupts
----------------------------------

The front-end model runs its own copy of the reference model ahead of fetch to learn the correct path. A test
chooses where it mispredicts in three ways: a rate over every branch and jump (``+mispredict=PERCENT``), a list of
PCs whose branches and jumps are always mispredicted (``+mispredict_list=FILE``, built from the program's ``mp_``
labels), and a rate at which a branch on a wrong path goes the other way (``+wrong_flip=PERCENT``). After a
mispredict the model fetches the real program bytes at the predicted address and predicts along that wrong path
until the block redirects it. A wrong JALR target is a nearby instruction half of the time. On a wrong path, a
branch or jump that could reach the PC of the pending redirect is predicted to go there, because a redirect to that
PC from a younger wrong-path branch would look the same as the one the model waits for. ``+mispredict_min=N``
fails a run that reaches its exit call with fewer than N chosen mispredicts. ``+fe_trace=1`` prints every bundle
that the block takes and every redirect, with the path that the model believes it is on.

A mispredict redirect while the model is on the correct path is an error, unless ``+fe_diverge_ok=1`` is given.
Programs that read mcycle or mip can branch differently in the block and in the model's copy, so their targets set
it, and the model then waits for the committed state as it does after a trap. A branch on a load that is later
replayed can also redirect fetch on a value that never commits, so a program without that setting keeps a FENCE
between an AMO and a younger load of its address.

The checker compares the value that the block read from mcycle with the cycles that passed since the last read or
write, with 16 cycles of slack for the distance between the read and the commit. The difference is taken modulo
2^64, because the counter wraps. A read while mcountinhibit.CY is set must return the previous value. After a set
or clear of mcycle with rd = x0 the written value is unknown, so the next read is taken as it is. For a read of mip
or sip, the checker gives the model the line levels of the last eight cycles that explain the value read.

A program drives the interrupt lines with the hint ``slti x0, x0, COMMAND``, which the interrupt source model sees
on the commit trace. It is a no-op for the block, QEMU and the reference model.

.. list-table:: Doorbell command
   :header-rows: 1

   * - Bits
     - Meaning
   * - 3:0
     - the lines ``m_ext``, ``m_timer``, ``m_soft`` and ``s_ext``, in that order from bit 3
   * - 4
     - 1 raises the lines and 0 lowers them
   * - 10:5
     - delay in cycles from the commit of the hint to the change

Fetch page faults are injected by ``+fetch_fault_pc`` (``top-fetch-fault``), and load and store page faults by the
DTLB model (``top-page-fault``). Access faults are injected as the next section describes. A misaligned fetch
(cause 0) cannot occur, because compressed instructions are supported.

In ``refmodel-test`` the reference model plays the interrupt source itself, with one instruction for one cycle, and
a WFI waits there until an interrupt is pending and enabled in mie.

.. list-table:: Recovery and privileged targets (``dv/tb/priv.mk``)
   :header-rows: 1

   * - Target
     - Programs and stimulus
   * - ``top-br-rand``
     - eight random branchy programs (``dv/scripts/gen_branch.py``) at mispredict rates from 5% to 100%, and
       ``c_mix`` and ``chain_local`` at 30%
   * - ``top-br-nested``
     - ``br_nested.S``: back-to-back mispredicts, a mispredict behind a divide with a younger one that resolves
       first, and two branches on one multiply result, also with two checkpoints and subset size 40. Every run
       needs the counts of Internal cases below.
   * - ``top-br-kill-write``
     - ``br_kill_write.S``: 200 rounds of five mispredicted branches behind zero to three single-cycle producers,
       four taken and one not taken. Each wrong path starts with 16 independent writes, and the correct path writes
       the same 16 registers at once and reads them back, so it takes the registers that the kill freed. Runs are
       clean, stressed, clean with half of the wrong-path branches going the other way, and stressed with two
       checkpoints and subset size 40, and each needs the counts of Internal cases below.
   * - ``top-br-jalr``
     - ``br_jalr.S``: calls through a jump table, computed jumps and returns, with wrong JALR targets
   * - ``top-br-ckpt``
     - ``br_ckpt.S``: 48 branches behind two divides, so rename waits for checkpoints, at 16 and at 2 checkpoints
   * - ``top-corner-pick``
     - ``corner_pick.S``: a mispredicted branch in the group of four writers that take a whole free-list window,
       at subset sizes 88, 40 and 41
   * - ``top-priv``
     - ``priv_trap.S``, ``priv_exc.S`` and ``priv_csr.S``: illegal instructions in 32-bit and compressed form,
       breakpoints and ECALL from M, S and U mode with and without delegation, MRET and SRET, illegal CSR accesses,
       WARL fields, satp modes, counter enables, minstret, mcycle and mcountinhibit
   * - ``top-priv-mem``
     - ``priv_mem_exc.S``: misaligned LR (cause 4), SC and AMO (cause 6) in M mode and delegated from U, and
       misaligned loads and stores that complete
   * - ``top-priv-rand``
     - six random machine-mode programs (``dv/scripts/gen_priv.py``) of CSR accesses in every form, illegal and
       read-only CSRs, mode changes through MRET and SRET, ECALL, EBREAK, illegal words, random delegation, and
       doorbells that raise every line at random delays, checked against the reference model at every commit
   * - ``top-irq``
     - ``irq_timer.S``, ``irq_nested.S`` and ``irq_deleg.S``: timer, software and external interrupts, masking by
       mstatus.MIE and mie, WFI, priority, vectored mode, an external interrupt nested in the timer handler through
       MPIE, and the delegated SSI, STI and SEI in M, S and U mode, and ``irq_timer.S`` again with a reset in
       mid-program while lines may be raised
   * - ``top-corner-irq``
     - ``corner_irq_fault.S`` and ``corner_irq_wfi.S``: 64 rounds each, one cycle of delay apart
   * - ``top-corner-irq-atomic``
     - ``corner_irq_atomic.S``: 48 rounds of an AMO and an LR/SC pair against a timer interrupt one cycle later
       each round, with cache misses and stalls
   * - ``top-corner-sc``
     - ``corner_sc_wrong_path.S`` and ``corner_sc_late_store.S`` against QEMU. In the second program the
       mispredicted branch waits on a divide of the LR value and the wrong-path store takes its data from the LR,
       so the store generates its address after the LR has been performed at the ROB head.
   * - ``top-sfence-remap``
     - ``sfence_remap.S`` with the DTLB walking its page table: remapping, read-only, invalid, user and superpage
       entries, clear A and D bits and a non-canonical address, on a clean run, a busy cache with 20% DTLB misses,
       30% mispredicts, and a reset in mid-program once it runs in S mode
   * - ``top-sfence-drain``
     - ``sfence_drain.S``: eight rounds of a PTE store before SFENCE.VMA, behind 16 stores in even rounds and
       alone in odd ones, with the checks below. ``lsu_sfence_drain`` stalls the cache 30% of the time and misses
       60% up to 80 cycles, ``lsu_sfence_drain_banks`` has one bank and the common stress, and
       ``lsu_sfence_drain_hit`` an all-hit cache.
   * - ``top-csr-rmw``
     - ``csr_counter_rmw.S``: CSRRC, CSRRS, CSRRCI and CSRRSI of mcycle and minstret from 24 start values just
       below a carry out of the operand's bits (5, 8, 12, 20 and 32 bits wide, the 12-bit one at the wrap to
       zero), each read back at once. The program requires the readback to be within 128 cycles of the value read
       with the operand's bits set or cleared (equal to it for minstret), and the checker holds every mcycle read
       to the cycles since that value. Runs are clean, stressed with 10% mispredicts, and stressed at subset size
       40.
   * - ``top-csr-forms``
     - ``csr_counter_forms.S``: every form of CSRRW, CSRRS and CSRRC on minstret, with 0 to 11 instructions
       between the write of a start value and the access, so that the value read crosses a carry, each checked
       exactly against the value read and the value written, and an AMO among them counted once. The program also
       runs the read-only forms of minstret and mcycle, which must not write, CSRRW and CSRRWI of mcycle, set and
       clear of mcycle with rd = x0, set and clear of mcycle behind two divides from 32 start values below a
       carry, the counting of mcountinhibit.IR's own set and clear, and set and clear of a stopped mcycle. It reads
       cycle, instret and hpmcounter3 in M, S and U mode in the four forms that only read, which must not trap.
       Every form that writes cycle or instret, and three that write hpmcounter3, must trap as illegal with rd and
       the counter unchanged, also with a zero register or rd = x0. With one enable clear even the reading forms
       must trap. The identification CSRs get the reading forms and four writing forms in M mode. Last, 16
       branches behind two divides are always mispredicted, with CSR writes on their wrong paths that must change
       nothing. Runs are clean, stressed with 10% mispredicts, and stressed at subset size 40, each with at least
       16 chosen mispredicts.
   * - ``top-csr-mip``
     - ``csr_mip_rmw.S``: every form of CSRRW, CSRRS and CSRRC on mip, and on sip with all three S interrupts,
       none or only SSI delegated, in M mode and for sip also in S mode. In 288 rounds a doorbell raises or lowers
       all four lines 0 to 47 cycles after it commits (0 to 23 for sip) while the accesses run, and further rounds
       hold the lines high or low. Each value read must hold the written bits from before the access and either
       every line bit or none, and the line bits of a round may change only once, in the direction of the
       doorbell. Once the lines are low again, mip must read the written bits alone, so a set or clear that wrote
       the SEI line into SEIP, or a write through sip to STIP or SEIP, fails. At least half of the moving rounds
       must see the lines change between their first and last access. Runs are clean, stressed with 10%
       mispredicts, and stressed at subset size 40.
   * - ``top-csr-irq-replace``
     - ``csr_irq_replace.S``: 128 rounds of ten writing accesses to mip, minstret and mcycle back to back, with a
       machine timer interrupt raised 0 to 63 cycles after a doorbell ahead of the first or the fifth access. The
       handler reads mip, minstret and mcycle, which must show the state from before the access that the
       interrupt took the place of, so a replaced access that still wrote fails. Each of the ten accesses must be
       replaced in some round. Runs are clean, stressed with 10% mispredicts, and stressed at subset size 40.

Translation and SFENCE.VMA
--------------------------

With ``+tlb_walk=1`` the DTLB model translates like a hardware TLB. A lookup is translated when ``satp_mode`` is 8
(Sv39) and ``priv`` is below M. The model walks the Sv39 table in the cache model's memory, so it sees every store
that the cache has taken, and keeps the leaf per virtual page. A flush on ``o_tlb_flush`` or a reset drops every kept
leaf, and a lookup in the cycle of a flush is answered after it. A walk that faults is not kept. The walk starts at
the lookup's ``root_ppn``, the page that the program wrote into satp. Without ``+tlb_walk`` the model maps every
address to itself as before.

The reference model translates every data access under Sv39 in the same way, with MPRV applied. Instruction fetch is
not translated, because the front-end model fetches from the program image by PC, so the programs map their code to
itself. Neither model writes a PTE. A leaf with A clear, or with D clear for a store or AMO, raises a page fault
(cause 13 or 15), as the privileged specification allows. PTE bits 63 to 54 must be zero. Sv48 is not modelled, so
under satp mode 9 both models leave addresses untranslated.

With ``+sfence_check=1``, ``fl_tb_sfence_check`` watches the ports and checks each SFENCE.VMA that commits without
a trap against the rules of the interface specification.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Flush time
     - ``o_tlb_flush.valid`` in the cycle after the commit record, with ``all_addr`` and ``all_asid`` set
   * - Store drain
     - at the flush, every byte of every store committed before the SFENCE.VMA has been taken by the cache and
       every such store has been answered
   * - Redirect
     - the next redirect is ``REDIRECT_SERIALIZE`` to the PC after the SFENCE.VMA, in the cycle of the flush or
       later
   * - Younger accesses
     - with ``+sfence_younger_page=P`` and ``+sfence_younger_pages=N``, the cache takes no access to page P + k
       (k below N) before the (k + 1)-th SFENCE.VMA of the run commits
   * - Case reached
     - with ``+sfence_min_waits=N``, at least N SFENCE.VMA found a store committed and unwritten when the last older
       instruction committed, checked at the exit call

The rule on younger accesses follows from the load-store unit's barrier, which holds a load younger than an
SFENCE.VMA before its store-queue search until the SFENCE.VMA has left the ROB, and from stores reaching the cache
only after they commit. DTLB lookups of the younger pages before their flush are counted and reported but not
failed. A load looks up the DTLB before it waits behind the SFENCE.VMA, and the redirect discards it, so the lookup
is allowed.
``sfence_remap.S`` checks the other half of the rule end to end. The DTLB model keeps the leaf that a younger load
looked up before the flush, so a load that used it after the SFENCE.VMA would read the old page and disagree with
the reference model.

Access faults
-------------

With ``+fetch_fault_cause=1`` the front end gives the fetch at ``+fetch_fault_pc`` an instruction access fault in
place of the page fault. The cache model answers every access to the page named by ``+dc_error_page`` with an
error. The reference model then takes a load access fault (cause 5) for a load or LR that touches the page and a
store access fault (cause 7) for an AMO or SC. Its tval is the access address, or the first byte of the page when
only the second part of a split access lies in it. A plain store to the page commits before its error arrives, so
the block drops the error, as the interface specification requires, and the cache model still writes the store's
bytes, which keeps the final memory comparison valid. Note that a load whose bytes all come from the store queue
makes no cache access and cannot fault, so the programs never load bytes of the page that they have stored.

The DTLB model answers every lookup of the page named by ``+tlb_access_fault_page`` with ``access_fault`` set, and
the reference model then takes cause 5 for a load or LR and cause 7 for a store, AMO or SC, with the same tval rule.
Unlike a cache error, this fault is known before the access is sent, so a store traps at commit and writes nothing,
and an atomic that faults this way sends no cache request, which the checker requires.

The programs are machine-mode programs with their own trap handlers. Each handler records the cause, xepc and xtval
and resumes two instructions past the trap, so the instruction after a trap site must never execute. The program
compares what the handler saw with the trap site and the address it used, and the checker compares every trap,
every value that the handler read and every store with the reference model.

.. list-table:: Access-fault targets (``dv/tb/fault.mk``)
   :header-rows: 1

   * - Target
     - Programs and stimulus
   * - ``top-fault-fetch``
     - ``fault/fetch_access.S``: a routine whose second instruction faults, called 12 times in M mode and 12 times
       from U mode with cause 1 delegated to S. One run has the stressed front end and cache with 10% of branches
       mispredicted, and one run is clean.
   * - ``top-fault-data``
     - ``fault/data_access.S``: loads of every size, LR.W and LR.D, three AMOs and an SC, a good load and a good
       AMO between them, 256 plain stores to the page and a FENCE, all in M mode, then a load and an AMO from U
       mode with causes 5 and 7 delegated to S, and 64 more stores. A branch that is always mispredicted sends two
       loads of the page down a wrong path. The runs use the stressed front end and cache with 10% mispredicts,
       the ``top-rand-mem`` stimulus with two banks, and a clean cache.
   * - ``top-fault-split``
     - ``fault/split_access.S``: split loads that leave the page, one split inside it, and three that enter it,
       whose tval must be the page's first byte, with the stressed front end and cache

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Where it is tested
   * - All 31 architectural registers mapped into one subset
     - ``test-steer`` and ``test-rename`` (directed, at subset size 40), and ``top-subset-fill`` at the top level
       at subset sizes 88 and 40. ``one_subset.S`` writes and reads every register but leaves them spread over
       the subsets, so its run does not reach the case.
   * - A two-source instruction with both sources in one subset
     - ``test-steer`` (directed), ``dyadic_same.S`` at the top level
   * - A mispredict while an exact-count pick is in flight
     - ``top-corner-pick``. Each round has four writers of one cluster and the mispredicted branch in one group,
       and both paths then write the same subset again.
   * - An interrupt on the cycle the oldest instruction faults
     - ``top-corner-irq`` (``corner_irq_fault.S``), which requires that at least one round took the interrupt in
       place of the faulting instruction and that every fault was then taken once, and the reference model's
       directed checks
   * - An interrupt against a woken WFI
     - ``top-corner-irq`` (``corner_irq_wfi.S``), which fails if mepc ever holds the WFI
   * - An interrupt against a sent AMO or SC
     - ``top-corner-irq-atomic``, where the checker compares every AMO and SC result with the reference model and
       the program checks that each AMO applied once
   * - An SC after a wrong-path store to its reservation
     - ``top-corner-sc``, and ``lsu_sc_wrong_path_store`` in ``test-lsu``. In ``corner_sc_wrong_path.S`` the
       wrong-path store runs before its LR reaches the ROB head, and in ``corner_sc_late_store.S`` after the LR has
       set the reservation, which is the case that ``corner_sc_after_wrong_path_store`` counts.
   * - Subset sizes that are not multiples of 8
     - ``test-rename`` at 41, 44 and 100, and the top-level sweeps

Memory tests
------------

Every top-level run checks memory at the cache port as well as at commit, so a load that returns a stale byte is
caught both in its destination value and in the stores around it. The checks below apply to every program.

* A committed load's value must equal the reference model's, which reads memory in program order. This is the
  invariant that a load returns the youngest older store's bytes.
* Each committed store queues its bytes in program order. Each byte of a ``DC_STORE`` that the cache takes must be
  the oldest queued byte of its address, with the same value, so a store that reaches the cache before it commits,
  out of order with an overlapping store, or twice, fails.
* Two stores to overlapping bytes must never be offered in one cycle.
* An AMO, LR or SC must reach the cache only when no committed store is queued or unanswered. Its request is matched
  with the next atomic to commit, and op, address, size, mask, data and AMO operation must agree with the model.
* After the exit call, the run waits until every queued store has been written (at most ``+drain_limit`` cycles,
  5,000 by default), and then compares every stored byte of the cache's memory with the model's.
* The golden trace's store fields are compared with the model's stores. A trace line that cannot be read fails the
  run.

Random mixed programs come from ``dv/scripts/gen_rand.py``. On a fixed seed, it mixes ALU, multiply and divide, Zba
and Zbb operations, loads and stores of every size (about a fifth of the wider ones misaligned), AMOs, LR and SC
pairs, forward branches and jumps, FENCE and short counted loops. Some addresses are computed through a multiply or
divide so that stores resolve after younger loads. Region A takes every access and region B only loads, so a fault
on region B's page always has cause 13. LR and SC pairs never have a write to their doubleword between them, because
QEMU and the block keep the reservation differently. Even seeds let the assembler compress.

With ``--window 64`` the same generator writes the memory-ordering programs ``rand_order_1`` to ``rand_order_6``.
Every access then falls within 32 bytes either side of the page boundary between the two regions, so most
accesses overlap others in part, and split accesses cross doublewords and the page. The mix is 36% loads, 28%
stores, 4% AMOs, 3% LR and SC pairs and 2% fences, and 35% of the wider loads and stores are misaligned. Branches
can read registers that a replayed load wrote, so a mispredict redirect on a value that never commits is possible
and the runs set ``+fe_diverge_ok=1``.

With ``--lsu`` the generator writes the load-store programs ``rand_lsu_1`` to ``rand_lsu_8``. Every load, store
and atomic of region A and B falls within 16 bytes either side of the page boundary between them, so four
doublewords take accesses of every size, 40% of the wider ones misaligned, and split accesses cross the doubleword
and the page edge. A multiply or divide result is often stored and read back by an overlapping load within three
instructions, so that the store's data arrives after the load has issued. Branches test a loaded value, often that
of such a load, and lead into two arms of loads, stores, late stores, AMOs and LR and SC pairs, so a mispredict in
either direction sends memory operations down the wrong path. Half of these branches carry an ``mp_`` label.
Aligned ``ld`` instructions read the first eight doublewords of a third region, region R, singly, in runs of up to
three to one doubleword and behind a multiply or divide, into x25, which nothing reads. The program therefore
passes with the cache model rewriting that page. Random operations use x1 to x24 only.

With ``--lsu --load-burst 0.2`` the generator writes ``rand_burst_31`` and ``rand_burst_32``, in which a fifth of the
operations, in branch arms as well, are runs of six to twelve loads of the four doublewords, so that many answers
can reach one cluster together. Without the option the generator draws the same random numbers as before, so the
other programs do not change.

The forwarding programs below are written against the store-to-load forwarding rules of the load-store chapter.
Store data comes from multiply and divide chains, so most stores have their address long before their data, and
some addresses come from a divide, so a load or store can find its address after younger accesses have executed.
No branch depends on a loaded value, because a load that is replayed could otherwise redirect fetch on a value
that never commits.

.. list-table:: Forwarding programs
   :header-rows: 1

   * - Program
     - Cases
   * - ``mem_fwd_merge.S``
     - loads whose bytes come from two to eight older stores together (bytes and a halfword, the two words of a
       doubleword, eight bytes stored from the top down), with and without an older store to the whole doubleword
   * - ``mem_fwd_partial.S``
     - the youngest older store covers part of the load and an older store or the cache the rest, a load with a late
       address followed by younger stores over all or part of its bytes, which must not forward, and an older store
       with a late address over part of an early load
   * - ``mem_split.S``
     - split loads and stores across a doubleword and across a page edge, each half of a split load filled by a
       different store, and split stores nested inside each other
   * - ``mem_sizes.S``
     - every store size at every offset that stays inside the doubleword, each followed by every load size and sign
       at all eight offsets, 56 loads per store, so that a full load queue waits on one store's data
   * - ``mem_order.S``
     - two loads of the same bytes around a store with late data or a late address, loads of the result of an AMO
       (also at a late address and beside an older store), of a successful SC.D and SC.W, and after a failed SC

.. list-table:: Memory targets
   :header-rows: 1

   * - Target
     - Programs
     - Stimulus
   * - ``top-mem_ldst``, ``top-mem_amo``, ``top-mem_forward``, ``top-mem_load_rate``, ``top-lsu_store_then_spin``
     - the memory cases
     - the common stressed front end and cache
   * - ``top-mem_fwd_merge``, ``top-mem_fwd_partial``, ``top-mem_split``, ``top-mem_sizes``, ``top-mem_order``
     - the forwarding programs
     - the common stressed front end and cache
   * - ``top-lsu-forward``
     - the forwarding programs
     - an all-hit cache answering in one cycle, then the ``top-rand-mem`` stimulus with 8 banks (seed 11) and with one
       bank (seed 12), and every program except ``mem_sizes`` with that stimulus and 50% of branches mispredicted
       (seed 14), so that wrong-path stores are killed
   * - ``top-rand-mem``
     - ``rand_mix_1`` to ``rand_mix_8``
     - cache stalls, misses up to 80 cycles, 8, 4, 2 or 1 banks, out-of-order answers, DTLB misses
   * - ``top-rand-mem-wrong-path``
     - ``rand_mix_5`` to ``rand_mix_8``
     - as ``top-rand-mem``, with 10% of branches mispredicted, so that wrong-path accesses are killed
   * - ``top-rand-order``
     - ``rand_order_1`` to ``rand_order_6``
     - as ``top-rand-mem`` with 8, 2 or 1 banks, seeds 5 and 6 with 20% of branches mispredicted, and seeds 1 and 2
       again with a 16-entry load queue and a 12-entry store queue
   * - ``top-amo-cut``
     - ``lsu_amo_group_cut``
     - a clean front end with an all-hit cache and with 60% misses up to 120 cycles, the ``top-rand-mem`` stimulus
       with one bank, subset size 40 with two checkpoints and 30% misses, and subset size 128 with 32 scheduler
       entries and an all-hit cache
   * - ``top-lsu-stress``
     - ``mem_ldst``, ``mem_amo``
     - 40% misses up to 60 cycles, 30% stalls, 20% DTLB misses
   * - ``top-sweep-mem-s40d8``
     - ``mem_ldst``, ``mem_forward``, ``rand_mix_1``, ``rand_mix_4``
     - as ``top-rand-mem``, with a 16-entry load queue and a 12-entry store queue, seed 9, and ``mem_forward`` again
       with seed 2
   * - ``top-sweep-forward-s40d8``
     - the forwarding programs
     - as ``top-rand-mem``, with a 16-entry load queue and a 12-entry store queue, seed 13, each run to its end
       except ``mem_sizes``, which stops after its first pass of 1,250 instructions
   * - ``top-page-fault``
     - ``mem_ldst``, ``rand_mix_3``
     - the DTLB faults one data page, and the run ends at the load page fault
   * - ``top-reset-miss``
     - ``mem_ldst``, ``rand_mix_2``
     - a second reset once the cache holds four requests, and noise on the response lanes during reset and
       in the cycle after it
   * - ``top-store-drain``
     - ``lsu_store_then_spin``
     - all hits, and one store must reach the cache within 64 cycles of its commit while loads take every lane
   * - ``top-load-rate``
     - ``mem_load_rate``
     - every access hits and is answered in the next cycle, and the run fails below four committed loads per cycle

The default build has a 64-entry load queue and a 48-entry store queue, so ``top-rand-mem`` covers the top of both
ranges.

``lsu_amo_group_cut.S`` builds the group cut of the design review's AMO case. Each block places the data part of an
AMO or SC in the last slot of a full group, behind a divide step and fillers with no source, so the address part
starts the next group with a branch that waits on the divide chain. Once every checkpoint is live, the address part
waits in R after its data part has been placed. The program runs 32 blocks of AMOs, 32 of LR and SC pairs and 32 of
AMOs behind three stores each, which fill the SQ so that partial placement cuts groups as well. ``fl_lsu_cover``
counts, at the LSU's dispatch and address-generation ports, the groups that end with a data part, the address parts
that then wait 8 cycles or more, and the data parts that generate their address before their address part is
dispatched, and ``+data_part_report`` prints the three counts. The counts are not required, because a rename that
keeps both parts in one group removes the cut, and the program must still pass then.

The size sweeps (``top-sweep-*``) run every program of their list against its golden trace, but only for its first
800 instructions (2,000 in ``top-sweep-mem-s40d8``). ``top-sweep-forward-s40d8`` runs its short programs to the end.
Their builds are compiled without C++ optimization. Every size of the sweep list is kept. The default build, which
runs the long programs, is optimized.

.. list-table:: Cache, DTLB and reset settings
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+dc_stall``
     - 0
     - percentage of cycles in which a lane is not ready
   * - ``+dc_miss``, ``+dc_miss_latency``
     - 0, 40
     - percentage of misses, answered in half to all of the latency
   * - ``+dc_hit_latency``
     - 2
     - hits are answered in one cycle up to this many
   * - ``+dc_banks``
     - 8
     - banks selected by address bits 3 and up, where a younger lane to a bank in use is not ready
   * - ``+dc_reset_noise``
     - 0
     - drive random answers during reset, which the block must ignore
   * - ``+dc_same_dword``
     - 0
     - loads of one doubleword on several lanes of a cycle share their bank and are all ready
   * - ``+dc_remote_page``, ``+dc_remote_dwords``
     - none, 8
     - another agent writes a new value into the first doublewords of this page before every cycle
   * - ``+tlb_miss``, ``+tlb_fault_page``
     - 0, none
     - percentage of DTLB misses, and a page number whose accesses fault
   * - ``+tlb_access_fault_page``
     - none
     - a page number whose lookups the DTLB answers with an access fault
   * - ``+tlb_dead_page``, ``+tlb_dead_pages``
     - none, 1
     - pages that only removed loads address. A lookup of one of them fails the run.
   * - ``+tlb_walk``
     - 0
     - translate Sv39 accesses by walking the table at the lookup's ``root_ppn``
   * - ``+dc_error_page``
     - none
     - a page number whose accesses the cache answers with an error
   * - ``+fetch_fault_pc``, ``+fetch_fault_cause``
     - none, 12
     - the PC whose fetch faults, and the cause that the front end gives it
   * - ``+store_bound``
     - none
     - most cycles from a store's commit until the cache takes its bytes
   * - ``+stop_after``
     - none
     - end the run after this many instructions have been checked. The stores committed up to then must still
       reach the cache, but later stores and atomics are not checked and the memory image is not compared.
   * - ``+reset_at``, ``+reset_cycles``, ``+reset_outstanding``
     - none, 4, 0
     - the second reset starts at the first cycle from ``reset_at`` on at which the cache holds at least
       ``reset_outstanding`` requests
   * - ``+dc_batch``
     - 1
     - every answer is held until the next cycle number that is a multiple of this, so the answers of several
       cycles leave together, four per cycle
   * - ``+dc_once_page``, ``+dc_once_pages``, ``+dc_resend_window``
     - none, 1, 8
     - pages whose doublewords the program loads once. The cache model counts the loads that ask again for an
       answered doubleword of them, and those that ask within the window of cycles after the answer.
   * - ``+tlb_once_page``, ``+tlb_once_pages``, ``+tlb_miss_first``
     - none, 1, 0
     - pages on which the DTLB model counts lookups of an address it has looked up before, and the page faults
       among them. With ``+tlb_miss_first`` the first lookup of each address there is answered with a miss.

At a second reset the cache model abandons its outstanding requests and restores the program image, because the
program and its golden trace start again from the beginning.

Load-store programs
-------------------

The programs below are aimed at the load path from the cache response to the cluster's load port, at the faults of
split loads, at late answers of killed loads, at kills and flushes in the cycles of load answers and forwarded
results, at the store-queue search of each half of a split access, and at the
order check of two loads of one doubleword. Each runs under several cache settings in a target of its own, which
``make test`` runs. The user-mode programs are compared with the QEMU log and the reference model, and the
fault program and ``lsu_kill_flush.S``, which run in M mode, check themselves and are compared with the reference
model.

.. list-table::
   :header-rows: 1

   * - Program
     - Cases
   * - ``lsu_load_burst.S``
     - 2,048 independent loads of every size and sign from one base register, each reading its own doubleword of a
       4 KiB table in a pass, so that misses answered out of order give one cluster several load results in a
       cycle
   * - ``lsu_split_mix.S``
     - split loads of every size and sign at every offset that crosses a doubleword, inside a page and over a page
       edge, among aligned loads of the doublewords on both sides
   * - ``fault/lsu_fault_page.S``
     - split loads of every size that enter a faulting page, an aligned load and split loads that start in it, a
       split store that enters it and must write neither part, and two loads of the page on a mispredicted path
   * - ``lsu_kill_miss.S``
     - 24 rounds of eight loads on a wrong path behind a branch that waits for a divide, two of them split, then
       eight loads of other data into the same registers on the correct path
   * - ``lsu_fwd_halves.S``
     - full and partial forwarding, bytes that only several stores cover together, each half of a split load from
       its own store, each half of a split store against a load of its doubleword, split stores and loads that share
       no byte, and a store over one page edge with loads at the same page offset of the next edge, each with early
       store data and with data from a multiply chain
   * - ``lsu_remote_order.S``
     - pairs of loads of one doubleword of the remote page, the older one with a late address, both early, the older
       one or two ALU steps late, four in a row, and a late older load behind a late younger one, among loads of
       other data
   * - ``lsu_kill_near.S``
     - 96 rounds of a mispredicted branch behind four multiplies and a delay of up to four more multiplies and five
       additions, with 12 wrong-path loads that wait for the first four multiplies. Two are fully forwarded from
       wrong-path stores, one has both halves forwarded, two have one half forwarded and the other from the cache, and
       seven read only the ``killed`` pages, two of them split. The correct path first reads the registers that the
       killed loads wrote and then loads new values into them, three of them forwarded from stores older than the
       branch.
   * - ``lsu_kill_flush.S``
     - 72 rounds of ten such loads behind an ECALL that waits for six multiplies and 2 to 17 additions, in M
       mode. Two of the loads wait for the first forwarded result, so forwarded results also arrive late in the
       round. The handler resumes past the loads, so they are always flushed, and it reads their registers at
       once. Every round also raises the software interrupt line with its own delay, so interrupts flush loads
       at other points. The program checks its trap count and is compared with the reference model.
   * - ``lsu_drop_burst.S``
     - 128 rounds of 26 loads of every size and sign, each reading doublewords of eight pages that no other load
       reads, with a split load inside the round and one across its end, which crosses a page in eight rounds.
       Stores of the round before cover part of nine of the loads, some misaligned or split across a doubleword
       or the page. Two stores follow loads of their bytes, and the loads and stores of four doublewords of
       their own, with an AMO and an LR and SC pair, sit between the loads. The first bundle holds a load.
   * - ``lsu_retry_kill.S``
     - 128 rounds of a mispredicted branch behind four multiplies and 3 to 18 additions. Four stores behind the
       multiplies drain when they finish, and two loads that need bytes of two of them each wait for those
       drains. The wrong path holds loads that wait for two wrong-path stores, a load of a wrong-path AMO's
       bytes, a partly forwarded load and loads that read only the ``killed`` pages. The correct path has a partly
       forwarded load, a load of an AMO's bytes and an LR and SC pair. The first bundle holds a load.
   * - ``lsu_drain_order.S``
     - 16 rounds of 13 stores to overlapping bytes of four doublewords, five of them split across a doubleword,
       held behind a divide so that they commit together, with loads of the bytes while they drain. A FENCE
       follows the rounds, and every doubleword of the table is then read from the cache.

A split load or store whose second part alone lies in the page of ``+tlb_fault_page`` takes a page fault in the
reference model with the page's first byte as tval, which is the first byte of the part that faults.

With ``+dc_remote_page``, the cache model writes a counter, one higher before every cycle, into each remote
doubleword. A committed load of a remote doubleword must be an aligned ``ld``. It may return any value from the one
that the previous committed load of that doubleword returned up to the current counter, and the reference model then
takes the value that the block read. The golden log's value of such a load is not compared, so a program never
reads a register that it loaded from the remote page.

The checker counts the cases below and fails a run that asks for a minimum and does not reach it. It matches each
committed load with the last answer to its doubleword, so a count is exact only for programs that read each
doubleword once in a window of loads, as ``lsu_load_burst.S`` does. A split load is recognized by its masks, the
first part ending at byte 7 and the second starting at byte 0.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Case counted
   * - ``+cluster_burst_min``
     - cycles in which answers arrived for two or more loads that then committed on one cluster
   * - ``+split_orders_min``
     - split loads whose first part was answered first, and those whose second part was answered while the first
       was still outstanding, each
   * - ``+replay_min``
     - replay redirects
   * - ``+remote_changes_min``
     - remote loads that returned a newer value than the previous load of their doubleword
   * - ``+remote_pairs_min``
     - loads of one remote doubleword taken in one cycle, and in consecutive cycles, each
   * - ``+kill_near_min``
     - cycles in which an answer to a load of the ``+kill_pages`` pages from ``+kill_page`` arrives in the cycle
       before a redirect, in its cycle or in the cycle after it
   * - ``+kill_late_min``
     - answers to loads of those pages that the cache took before the last redirect and that arrive after it
   * - ``+kill_resend_min``
     - loads of those pages that are sent again for bytes already answered, which only a dropped answer causes in
       a program that runs each load of the pages once. ``lsu_kill_flush.S`` runs a round again after an
       interrupt or a replay, so its count is not checked.
   * - ``+kill_forward_min``
     - cycles with a load-port write whose bits 63:48 equal ``+kill_marker``, within one cycle of a redirect
   * - ``+forwarded_min``
     - committed loads with at least one byte that can only have come from the store queue, because the store that
       wrote it had not reached the cache or the cache took no load of its doubleword after the store
   * - ``+forwarded_partial_min``
     - such loads with other bytes that this rule does not show to be forwarded
   * - ``+split_loads_min``
     - committed loads that cross a doubleword
   * - ``+wrong_memory_min``
     - loads and stores that the block took from the front-end model on wrong paths
   * - ``+wrong_atomic_min``
     - AMOs, LR and SC that the block took on wrong paths
   * - ``+dc_resend_min``
     - loads of the once pages that ask again within ``+dc_resend_window`` cycles of the answer, counted by the
       cache model
   * - ``+store_reject_shared_min``
     - cycles in which the cache rejects a store while a younger committed store to one of its bytes waits
   * - ``+tlb_again_min``, ``+tlb_again_fault_min``
     - lookups of an address of the DTLB's once pages that was looked up before, and page faults among them,
       counted by the DTLB model

.. list-table::
   :header-rows: 1

   * - Target
     - Program
     - Stimulus
   * - ``top-lsu-burst``
     - ``lsu_load_burst``
     - 50% misses up to 24 cycles, hits up to 6 cycles and 10% stalls, with at least 100 bursts. The
       ``top-rand-mem`` stimulus with one bank, with at least 20. An all-hit cache answering in one cycle.
   * - ``top-lsu-split``
     - ``lsu_split_mix``
     - hits up to 6 cycles, with at least 50 split loads answered in each order. The ``top-rand-mem`` stimulus
       with two banks, with at least 20 in each order. An all-hit cache answering in one cycle.
   * - ``top-lsu-fault-page``
     - ``fault/lsu_fault_page``
     - the faulting page with the stressed front end and cache, and with a clean run
   * - ``top-lsu-kill-miss``
     - ``lsu_kill_miss``
     - every round mispredicted, with 80% misses up to 160 cycles, and with 60% misses, two banks and the
       ``top-rand-mem`` stimulus
   * - ``top-lsu-fwd-halves``
     - ``lsu_fwd_halves``
     - an all-hit cache answering in one cycle, and the ``top-rand-mem`` stimulus with eight banks and with one
   * - ``top-lsu-remote``
     - ``lsu_remote_order``
     - loads of one doubleword sharing a cycle with an all-hit cache and with 20% stalls, each with at least one pair
       taken in one cycle and one in consecutive cycles, and the ``top-rand-mem`` stimulus with one bank. The first
       and last runs must see a replay, and every run 64 remote loads with a newer value.
   * - ``top-lsu-sweep-s40d8``
     - ``lsu_load_burst``, ``lsu_split_mix``, ``lsu_kill_miss``, ``lsu_remote_order``
     - the first run of each of the targets above, with a 16-entry load queue and a 12-entry store queue, at least
       20 bursts and 20 split loads in each order, and misses of up to 100 cycles in ``lsu_kill_miss``
   * - ``top-lsu-kill-near``
     - ``lsu_kill_near``
     - every round mispredicted, with an all-hit cache answering in one cycle, hits up to 6 cycles with 30% misses
       of up to 24 cycles, the ``top-lsu-burst`` cache and the ``top-rand-mem`` stimulus with one bank. Every run
       must see 10 answers and 5 forwarded results near a kill, the second and third runs 10 late answers, and
       the run with one bank 10 loads sent again.
   * - ``top-lsu-kill-near-s40d8``
     - ``lsu_kill_near``
     - the same checks at the smallest queues, with hits up to 3 cycles and 20% misses
   * - ``top-lsu-kill-flush``
     - ``lsu_kill_flush``
     - the first four caches of ``top-lsu-kill-near``, the last with two banks, with at least 10 answers and 5
       forwarded results near a flush in every run and 10 late answers in the second and third
   * - ``top-lsu-drain-order``
     - ``lsu_drain_order``
     - one bank with 40% stalls, 50% misses up to 60 cycles with 30% stalls and the stressed front end, and an
       all-hit cache answering in one cycle, with at least 100, 50 and 20 cycles in which a store is rejected while
       a younger store to its bytes waits
   * - ``top-rand-lsu``
     - ``rand_lsu_1`` to ``rand_lsu_8``
     - each program three times, with the ``mp_`` branches and 15% of the others mispredicted. First an all-hit
       cache answering in one cycle, where loads of one doubleword may share a cycle, with the remote page
       rewritten and at least 3 remote pairs of each kind. Then 30% misses up to 100 cycles with the stressed front
       end, 25% of wrong-path branches flipped and at least 3 split loads in each order. Then one bank with 30%
       stalls and the ``top-rand-mem`` stimulus, the remote page rewritten and 3 split loads in each order.
       ``rand_lsu_1`` runs again under the one-bank setting with a reset once the cache holds two requests and
       noise on the response lanes, and ``rand_lsu_2`` under the all-hit setting with a one-cycle reset.
   * - ``top-lsu-drop``
     - ``lsu_drop_burst``
     - answers held for batches of 4 cycles on an all-hit cache, with at least 64 loads asked again within 6
       cycles of their answer. Batches of 8 cycles with 60% misses up to 24 cycles, with at least 50 bursts and
       20 partly forwarded loads. Batches of 16 cycles on two banks with the ``top-rand-mem`` stimulus. These
       three must hit the cover point ``lsu_result_dropped`` in 10 cycles. A reset once the cache holds eight
       requests, with noise on the response lanes, which must hit ``review_reset_with_request_outstanding``.
       Every run must see 256 loads across a doubleword and 6 dropped answers that held forwarded bytes.
   * - ``top-lsu-retry-kill``
     - ``lsu_retry_kill``
     - every round mispredicted, with an all-hit cache answering in one cycle, hits up to 6 cycles with 30%
       misses, one bank with 30% DTLB misses and the ``top-rand-mem`` stimulus, and a reset once the cache holds
       two requests, with batches of 8 cycles. Every run must see 128 chosen mispredicts and 16 replays and hit
       the cover point ``review_kill_with_load_outstanding`` in 10 cycles, the first three 20 lookups again of a
       wrong-path address, the first 10 cycles with wrong-path answers within a cycle of a kill, and the last
       ``review_reset_with_request_outstanding``. Every run must also see the LQ pick a retry in the cycle of a
       kill or flush 12 times.
   * - ``top-lsu-retry-fault``
     - ``fault/lsu_fault_page``
     - the first lookup of each address of the faulting page answered with a miss, with the stressed front end
       and cache and with a clean run, and at least 12 page faults found on a second lookup
   * - ``top-lsu-drop-flush``
     - ``lsu_kill_flush``
     - answers held for batches of 16 cycles on an all-hit cache answering in one cycle, and of 32 cycles with
       hits up to 2 cycles, with the minimums of ``top-lsu-kill-flush`` and at least 10 cycles with a dropped
       answer (``lsu_result_dropped``) in each run, so that drops and the loads sent again meet trap and
       interrupt flushes
   * - ``top-lsu-retry-s40d8``
     - ``lsu_drop_burst``, ``lsu_retry_kill``
     - the first run of ``top-lsu-drop`` without its drop minimum and of ``top-lsu-retry-kill`` with hits up to 3
       cycles and 20% misses, with a 16-entry load queue and a 12-entry store queue
   * - ``top-rand-lsu-drop``
     - ``rand_burst_31``, ``rand_burst_32``
     - each program twice, with the branches and minimums of ``top-rand-lsu``. Answers held for batches of 8
       cycles with 40% misses, then batches of 4 cycles on two banks with 40% DTLB misses, the stressed front
       end and the remote page rewritten. Every run must hit ``lsu_result_dropped`` in 5 cycles.

Every run of ``top-rand-lsu`` must also reach 15 chosen mispredicts, 500 wrong-path loads and stores, 30
wrong-path AMOs, LR and SC, 8 replays, 15 loads of a byte that a store at most 8 instructions older wrote, 3 loads
across a doubleword and, with the remote page, 5 remote loads with a newer value. A short run can show no
forwarded load by the checker's rule, so the target adds them up over its 26 runs and needs at least 24 forwarded
loads, 12 of them with bytes that the rule does not show to be forwarded.

Every run of these targets passes on the current RTL. With ``JOBS=2`` each of the first six takes under 20
seconds, and ``top-lsu-sweep-s40d8``, whose build is not optimized, ``top-lsu-kill-near`` and
``top-lsu-kill-flush`` each take under a minute.
In ``make top-lsu-burst`` the run ``burst_miss`` counts 293 bursts. In ``make top-lsu-split`` the run
``split_latency`` counts 593 split loads answered first part first and 400 second part first. In ``make
top-lsu-remote`` the run ``remote_hit`` counts 247 pairs of remote loads taken in one cycle, 813 in consecutive
cycles and 112 replays. In ``make top-lsu-kill-near`` the run ``near_hit`` counts 137 cycles with wrong-path
answers and 20 with forwarded wrong-path results within a cycle of a kill, and ``near_banks_1`` counts 787 late
answers and 959 wrong-path loads sent again. In ``make top-lsu-kill-near-s40d8`` the run counts 87 and 8 such
cycles. The delays of ``lsu_kill_near.S`` are mostly multiplies because a delay of additions alone fills the
8-entry schedulers of that build, so most wrong-path loads were placed too late to reach a pipe before the kill and
the run saw 3 forwarded results. In ``make top-lsu-kill-flush`` the run ``flush_burst`` counts 100 cycles with
answers and 13 with forwarded results within a cycle of a flush, and 327 late answers.
In ``make top-lsu-drain-order`` the runs ``drain_order_bank_1``, ``drain_order_miss`` and ``drain_order_hit``
count 202, 116 and 53 cycles in which a store was rejected while a younger store to its bytes waited, and the
checker took 288 cache stores in each.
``make top-rand-lsu`` takes 108 seconds of CPU time with ``JOBS=2`` for its 26 runs. Its runs count 25 to 65
replays, 40 to 184 chosen mispredicts, 1,501 to 5,673 wrong-path loads and 109 to 1,003 wrong-path AMOs, LR and
SC each, and 78 forwarded loads in all, 42 of them partly. A run of ``rand_lsu_1`` under the miss setting with one
load value of its golden log changed by hand failed at that value.
A run of ``burst_miss`` with one value of its golden log changed by hand failed at that value, and a run of
``remote_hit`` with the cache model's counter running backwards failed at the first remote load. A run of
``near_hit`` with a checker that never released the register left by a commit failed at cycle 295, at the first
write to a register that a commit had freed.

The ports do not show a dropped answer, so ``top-lsu-drop`` counts what follows it. Every doubleword of the eight
``once`` pages is loaded once, so a request for one that was answered before comes from a drop or from a replay. A
replayed load asks again at least 11 cycles after the replay redirect, because rename takes 4 cycles after a
redirect (the checker's restart report) and dispatch, select, register read, execute and stages A, T and S take
one each. With hits answered in one cycle and held at most three more, the earlier answer arrived at most 4
cycles after the flush, so a request within 6 cycles of it follows a drop. Only ``drop_hit`` has these settings,
so only it has a minimum. A dropped answer that held forwarded bytes makes its load search again, and its request
is counted in the same way. The ports do not show which answers held forwarded bytes, so the event probe counts
those drops inside the block (Internal cases), and every run of the target needs six.

The target also counts the LSU's own cover point of a dropped answer. Those runs write their coverage to a file
named after the target and the run in the coverage folder of the make invocation, so ``make coverage`` still
merges them, and the recipe reads the cover point's count from that file. In ``drop_hit`` the two counts nearly
agree, with 130 loads asked again and 129 cycles with a dropped answer.

In ``lsu_retry_kill`` the stores that the waiting loads need commit when the multiplies finish, and the branch
resolves 3 to 18 cycles later, so the drains that wake the loads, and the passes that follow, fall before, in and
after the cycle of the kill. The wrong-path loads that wait for wrong-path stores pass the pipe again at every
drain until the kill removes them, and the DTLB model counts those passes on the ``killed`` pages. The count
also takes in the wrong paths that a replay fetches again. In ``retry_hit`` of the program's earlier 32 rounds, 32 of
the 35 replays marked the correct-path load of the AMO's bytes, one in every round. The 128 rounds give 141 replays,
which were not traced again. That load does not wait for the AMO, because it searches
before the AMO reaches the ROB head and gives the SQ its address, so the AMO's address check marks it, as the Atomics
section of the load-store ordering chapter requires. The other 3 marked a waiting load whose second store passes the
search stage in the cycle of the load's own search.

Every run of ``top-lsu-drop``, ``top-lsu-retry-kill``, ``top-lsu-retry-fault``, ``top-lsu-drop-flush``,
``top-lsu-retry-s40d8`` and ``top-rand-lsu-drop`` passes on the current RTL. In ``make top-lsu-drop`` the run
``drop_hit`` counts 130 loads asked again within 6 cycles of their answer and 805 cycles with answers of two or more
loads of one cluster, and ``drop_miss`` counts 634 such cycles and 223 partly forwarded loads. The same ``drop_hit``
run without batches counts 33 loads asked again and fails its minimum of 64. ``drop_miss`` and ``drop_busy`` hit
``lsu_result_dropped`` in 110 and 244 cycles. At the smallest queues ``drop_s40d8`` counts 14 loads asked again
within 6 cycles and no dropped answer that held forwarded bytes. In ``make top-lsu-retry-kill`` the run
``retry_hit`` counts 1,571 lookups again of wrong-path addresses, 241 cycles with wrong-path answers within a cycle
of a kill and 141 replays, and hits ``review_kill_with_load_outstanding`` in 74 cycles, and ``retry_reset`` abandons
three requests at its reset in mid-traffic. In ``make top-lsu-retry-fault`` each run finds 27 page faults on a
second lookup. In ``make top-lsu-drop-flush`` the runs hit ``lsu_result_dropped`` in 25 and 21 cycles, and in ``make
top-rand-lsu-drop`` in 15 to 79 cycles, with 83 to 101 replays and 4,179 to 10,086 wrong-path loads per run. The six
targets and the two case runs ``top-lsu_drop_burst`` and ``top-lsu_retry_kill`` took 109 seconds with ``make -j 2
JOBS=2``, at a load average of about 12, after ``lsu_drop_burst`` and ``lsu_retry_kill`` grew to 128 rounds. They
took 54 seconds before.

Load-store unit test
--------------------

``tb_lsu`` plays every neighbor of ``fl_lsu``: rename and dispatch in program order, the address generation of the
four clusters, a ROB that commits, flushes and replays and closes its head while a redirect waits for its flush, the
branch broadcast, a DTLB with misses and page faults, and
a banked cache with stalls, misses, out-of-order responses on any lane, error responses, writes by another hart
between cycles, and the LR/SC reservation. The ordering reference (``dv/unit/lsu/fl_lsu_ref.sv``) keeps every value
that each memory byte has held. At commit, a load's byte must equal the youngest older store of this hart while that
store is not yet written, and otherwise a value that was current at or after the latest of these events: the write
of that store, the last completed FENCE or acquire, and the value that the previous committed load of the byte
returned. The numbers that the checks use are given below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Load value on the load port
     - exactly two cycles after its tag, on the cluster of its destination subset, never after the micro-op is
       killed or flushed
   * - Drain age
     - the oldest committed store is presented within 18 cycles in which a load is taken instead (16 cycles of the
       rule and 2 cycles of pipeline)
   * - Watchdog
     - a run fails after 3,000 cycles without a commit
   * - Page fault and access fault value
     - ``tval`` is the access address, or the first byte of the second part when only that part faults. For
       access faults this is checked only in ``lsu_error_split_tval``, because the random error responses do not
       predict which loads fault.
   * - Load throughput
     - the stream of independent all-hit loads must retire four loads in every cycle of its steady window
   * - Closed head
     - the cache never takes an AMO, LR or SC in a cycle in which ``i_head_closed`` is high. The ROB model raises it
       from the cycle in which it decides a trap, replay or interrupt until the flush, which follows 0 to 3 cycles
       later in the random runs and in the same cycle in the other directed runs. The random runs also take an
       interrupt in place of an atomic waiting at the head in 5% of its cycles (``+close_atomic``).
   * - Drain width
     - in ``lsu_drain_width`` only, the stores offered in a cycle must be at least the smallest of three numbers:
       the lanes that no load or atomic uses, the free tags, and the stores among the four oldest committed ones
       not yet taken that no older waiting store overlaps, with one half of a split store each. A store counts from
       the third cycle after its commit, and a cycle after a rejected store is not checked, because a rejected
       request may be offered again later.
   * - Store offers
     - in every run, each store on a lane is a committed piece that the cache has not taken. Two stores offered in
       one cycle share no byte and are never the two halves of one store, and no store is offered while an older
       store that shares a byte with either of its halves still has a piece that the cache has not taken.
   * - Drain window
     - in the ``lsu_drain_`` cases only, the window is the four committed stores from the oldest one with a piece
       not taken, taken ones included. Every store of the window with a piece not taken, and with no byte shared
       with such a piece of an older store of the window, must be offered from the cycle after its commit, the
       cycle after a rejection included, as far as lanes free of loads and free tags allow. Offers go oldest
       first from the lowest lane, except an oldest store forced onto lane 3.
   * - Final memory
     - in the ``lsu_drain_`` cases only, every byte that the listing stores holds the value of its youngest store
       at the end of the run

Each directed case below is a separate run of ``make test-lsu`` with its own pass or fail line. The random runs
draw loads, stores, atomics, FENCE and branches, with misaligned and page-crossing accesses, a faulting page, an
aliased page, cache stalls and misses, error responses, DTLB misses, remote writes, mispredicts, interrupt flushes
and resets. To repeat one run, start ``build/lsu_default/Vlsu_default +test=NAME +seed=N``. You can add
``+verbose`` to print every address generation, DTLB lookup, cache transfer, tag, value, completion and commit.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``lsu_same_cycle_store_load_hit``, ``_miss``
     - an older store and a younger load to one address in the search stage in one cycle, the load hitting and
       missing, with full and partial overlap
   * - ``lsu_reset_outstanding``
     - reset with misses and a store outstanding, then a load in the first cycle after reset
   * - ``lsu_kill_late_response``
     - a missing wrong-path load killed, then correct-path loads, which must not wait for its response, and the
       load queue's free count exact right after the kill
   * - ``lsu_two_lane_tags_2``, ``_3``, ``_4``
     - four loads presented in one cycle with two, three and four slots free
   * - ``lsu_load_load_retry``
     - older load rejected by the cache, younger accepted, remote write, older accepted
   * - ``lsu_load_load_forward``
     - younger load forwards from a committed store, the store drains, remote write, older load accepted
   * - ``lsu_lost_forward``
     - younger load forwards a byte from a committed store while the cache rejects its request, the store drains,
       remote write, then the older load of the byte and the younger load released together
   * - ``lsu_lost_forward_check``
     - load forwards a byte while the cache keeps rejecting its request, so it searches again every few cycles,
       and an older store to the byte gets its address between two of those searches. The run fails on any replay,
       because a load that lost its forwarded bytes has not passed its search until it searches again.
   * - ``lsu_acquire_forward``
     - store, AMO with ``aq``, load of the stored bytes, remote write while the AMO waits for the drain
   * - ``lsu_fence_forward``
     - the same with FENCE in place of the AMO
   * - ``lsu_store_then_spin``
     - one store followed by 400 loads on every lane, the store written within the drain age
   * - ``lsu_drain_overlap``
     - three committed stores to one byte drained while lane 0 is held not ready
   * - ``lsu_lr_remote_write``
     - LR, a remote write to the reserved word, then SC, which must return 1
   * - ``lsu_sc_wrong_path_store``
     - LR, a wrong-path store to the reserved word that is killed, then SC, which must return 0
   * - ``lsu_load_stream``
     - 2,400 independent all-hit loads, reporting loads per cycle and the load-to-use latency. ``make test-lsu``
       measures 4.00 loads per cycle, with the tag 4 cycles and the value 6 cycles after address generation.
   * - ``lsu_head_closed_atomic``
     - 60 AMO, LR and SC in turn, each behind a store, where the ROB model takes an interrupt in place of the atomic
       in a quarter of the cycles in which it waits at the head to go, and holds the head closed for up to three
       cycles before the flush. The run fails if no interrupt met a waiting atomic.
   * - ``lsu_drain_width``
     - 44 committed stores released at once with no loads, which must drain four per cycle, then 44 more while
       loads take lanes 0 and 1, which must drain on lanes 2 and 3. Only the default queues are used, because the
       burst needs 44 SQ entries.
   * - ``lsu_error_split_tval``
     - eight loads next to two doublewords that always answer with an error: split loads that enter one, leave it,
       stay inside it, and cross a page into the other. The six that fault must give cause 5 with the address of
       the first byte of the part that failed. A ninth load crosses into the page that the DTLB faults and must give
       cause 13 with the first byte of that page.
   * - ``lsu_result_full``
     - ten aligned and two split loads of cluster 0 whose responses the cache holds back until all 14 requests are
       outstanding and then answers four per cycle, so that the cluster's result buffer fills and drops responses.
       The run fails unless the cache takes more requests than the 14 load parts, which shows that dropped halves
       were sent again, and every value is checked as usual.
   * - ``lsu_wait_atomic_data``
     - a load of the doubleword of an older AMO without ``aq``, released while the cache holds the AMO back, so the
       load waits for the AMO's data through the store event of an older store's drain. The load must reach the
       cache after the AMO and return the value that the reference gives.
   * - ``lsu_tag_reuse_fault``
     - the load of LQ entry 9 takes tag 0 alone on lane 0 and is held while enough loads to wrap the ring run on
       the other tags. The load that takes entry 9 again gets a DTLB page fault, and then an older load in entry 8
       takes tag 0 and is answered in the next cycle. The run fails unless both loads took tag 0 with no use
       between, the older load completes with its value after one request, and the faulting load traps with cause 13.
   * - ``lsu_resp_kill_next``, ``_same``
     - a load and a younger wrong-path load answered together, and a mispredict between them that resolves in the
       next cycle (``_same``: in the cycle of the answers). A wrong-path split load has its first half answered with
       them and its second half four cycles after the kill. The wrong-path loads may get a tag only in the kill cycle
       and never a value or a completion. The older load completes with its value and asks the cache once, and four
       loads after the branch take the freed LQ entries.
   * - ``lsu_resp_flush_next``, ``_same``
     - a load answered in the cycle before a flush (``_same``: in the flush cycle), with a load, a store and a
       halfword load behind it. The load sends nothing after the flush, is fetched again and asks the cache again.
   * - ``lsu_resp_drop_next``, ``_same``
     - five loads of one cluster. Four fill its empty result buffer, and the fifth is answered in the next cycle
       (``_same``: three fill it a cycle ahead, and the fourth and the fifth are answered together, the fifth on the
       higher lane). The fifth must be dropped and sent again, so it asks the cache twice, and the others ask once.
       In the last two rounds the fifth load forwards two of its bytes from an older store that cannot commit yet,
       so the dropped answer carried forwarded bytes.
   * - ``lsu_resp_second_next``, ``_same``
     - the halves of a split load answered in consecutive cycles (``_same``: together), in either order. Then a
       split load whose first or second half answers with an error a cycle ahead of the other half, which must take
       cause 5 with the tval of the fault rules and send no tag. Last, a split load whose first half is dropped
       behind four fillers of its cluster, so that its resent first half answers a cycle after its second half. Only
       the dropped half may ask the cache twice.
   * - ``lsu_resp_store_mark_next``, ``_same``
     - a store and a younger load of all or half of its bytes. The store's address generation is held until the
       load's request is taken, and the load is answered in the cycle before the store's search (``_same``: in the
       cycle of the search). The search must mark the load, which then replays and returns the store's bytes.
   * - ``lsu_resp_drop_after_accept``
     - four loads of one cluster answered in the cycle in which the cache takes a fifth load of the cluster, which
       the cache answers in the next cycle. The fifth answer must be dropped and the load must ask exactly twice,
       and the cache model fails the run if it takes the load's or a filler's doubleword while an earlier request
       for it is outstanding, including in the cycle of that request's answer.
   * - ``lsu_resp_drop_store_search``
     - a doubleword load forwards two bytes from an older store and is dropped in cycle r behind four fillers of its
       cluster. Then, in six rounds, an older store to the load's other four bytes searches in r+1 or in r, or an
       older load of those bytes is taken in r and checks order in r+1. A search or check in r+1 must not mark the
       load, and after the store in r+1 the load's bytes 4 to 7 must be the store's. The store in r must mark it.
   * - ``lsu_resp_error_kill_reuse``
     - a wrong-path load answered with an error in the cycle of the kill that removes it. The first load after the
       branch, split in odd rounds, takes its LQ entry and must complete with its value and no fault.
   * - ``lsu_drain_overlap_reject``
     - four rounds of eight stores to overlapping bytes of two doublewords, two of them split, committed
       together while every lane rejects 40% of the time, each round read back by loads. At least 8 cycles must
       have an older store rejected while a younger store to its bytes waits, and 4 a split store with one half
       taken.
   * - ``lsu_drain_split_halves``
     - four rounds of a split store whose second half (in odd rounds the first) the cache rejects for 14 cycles,
       behind it a plain store rejected for 6, and younger stores that meet one half each, a split store whose
       second half alone meets the plain store, and a split store that meets nothing. At least 12 cycles must have
       a split store with one half taken, 16 an older store rejected while a younger one of its bytes waits, and
       4 a younger store taken while an older one is rejected.
   * - ``lsu_drain_refill``
     - a burst of stores to four lines (44, or 8 at the smallest queues) with every lane ready, which the cache
       must take four per cycle in consecutive cycles, then the same burst while one lane in turn rejects
   * - ``lsu_drain_stall_forward``
     - three rounds of four committed stores rejected for 120 cycles, while three loads forward every byte from
       them and must return their values, and two loads that need bytes of two stores must still wait. The drain
       then goes on with 40% stalls under more loads of the bytes.
   * - ``lsu_drain_flush_fence``
     - committed stores rejected while a mispredict kills wrong-path stores to the same bytes and a flush removes
       the correct-path stores behind them, then the stores answered 25 cycles late while a FENCE waits, and
       loads of the bytes after it
   * - ``lsu_sfence_drain``
     - run at the top level in ``make top-sfence-drain``, because SFENCE.VMA and the DTLB flush belong to the CSR
       unit, outside ``fl_lsu``

In ``make test-lsu`` every ``lsu_drain_`` case passed in both builds. With the default queues
``lsu_drain_refill`` took its 44 stores in 11 consecutive cycles, ``lsu_drain_overlap_reject`` counted 17 cycles
with an older store rejected while a younger one of its bytes waited, and ``lsu_drain_split_halves`` counted 19
cycles with one half of a split store taken and 8 with a younger store taken while an older one was rejected.
The same cases also passed on seeds 2 to 5, which ``make test-lsu`` does not run. The cases were then run against
the deliberate drain faults below.

Eight deliberate test faults of ``fl_sq_drain`` were each applied alone to a copy of the tree, never to the
product, and none is a row of ``dv/mutants/mutants.tsv``. The five ``lsu_drain_`` cases were run on each with the
default queues and seed 1. Every fault failed at least one case, each time on a testbench check
before any assertion fired, so ``make test-lsu`` and ``make top-lsu-drain-order`` were not run against them and the
small queues were not tried. The last column gives ``lsu_drain_overlap``, ``lsu_drain_width`` and random seeds 1 to
6 with the testbench as it was before the drain cases and the store offer checks.

.. list-table:: Deliberate drain faults
   :header-rows: 1

   * - Fault
     - Drain cases that fail, with the first message
     - Older tests
   * - hold-back compares a slot only with the next older one (``v = w - 1``)
     - ``overlap_reject`` and ``split_halves``: a lane offers a store while an older store that shares a byte with
       it is not taken
     - random seeds 2, 4, 5 and 6 fail
   * - hold-back ignores the second half of a younger split store (``h == 0`` alone)
     - ``overlap_reject``: a lane offers a store while an older store that shares a byte with it is not taken
     - all pass
   * - packing runs youngest first
     - all but ``flush_fence``: a lane offers an older store than a lower lane
     - all pass
   * - a slot with both halves closed offers (the ``open != '0`` term dropped)
     - all but ``flush_fence``: a lane offers a store with an empty mask that is no committed store waiting
     - every random seed fails
   * - lane 3's accept is ignored
     - ``refill``: a lane offers a store that is no committed store waiting
     - ``lsu_drain_width`` and every random seed fail
   * - an accept closes the slot of the lane's number (``slot_accept[k]``)
     - all but ``flush_fence``: a lane offers a store that is no committed store waiting
     - every random seed fails
   * - the entries read behind the window fill only slots that were empty at the start of the cycle, so a window
       taken whole refills a cycle late
     - ``overlap_reject``, ``split_halves`` and ``refill``: the drain offers fewer stores than the window allows
     - ``lsu_drain_width`` fails
   * - a split store's offer takes the half from ``open[1]``, so its halves go out in the wrong order and an open
       first half is offered again as the second
     - ``overlap_reject``, ``split_halves`` and ``flush_fence``: a lane offers a store that is no committed store
       waiting
     - every random seed fails

``lsu_drain_split_halves`` alone passes with the fault that ignores a younger split store's second half, because
the younger split store enters the window only when the split store at its head is fully taken, 14 cycles into the
round, and the plain store it meets is taken by then. That fault is caught
by ``lsu_drain_overlap_reject`` only. Random seeds 1 to 6 with the current testbench also pass with that fault and
with youngest-first packing, so for these two faults the drain cases are the only unit tests that fail.

The ``lsu_resp_`` cases place an event in the cycle after a load's cache response, and their ``_same`` controls
place it in the cycle of the response. The three cases without a ``_same`` control place their events in the
cycles their rows give. The cache model holds the responses of the chosen loads until the case releases them in a
chosen cycle, up to four in one cycle, and it can put them on the lowest lanes in a chosen order or answer a chosen
doubleword a fixed number of cycles after its take. The ROB model can flush in a chosen cycle, and a mispredicted
branch can be held until a chosen cycle. Each case runs four rounds (``lsu_resp_drop_store_search`` six) and checks
the load queue's free count exactly in every cycle. An event counts only when it and the responses around it came in
their planned cycles. Each case prints every count with its minimum and fails on a count below it. The testbench
sees a dropped answer only as the load's next request and a mark only as a completion with ``replay`` set, because
the LQ's records and flags have no port. ``make test-lsu-response`` runs only these thirteen cases, in both builds.
In ``make test-lsu`` with ``JOBS=2`` all 26 response runs passed and every count reached its minimum.

.. list-table:: Events counted by the response cases
   :header-rows: 1

   * - Test
     - Event
     - Minimum
   * - ``lsu_resp_kill_next``, ``_same``
     - kill after the response of a load that it removes
     - 4
   * -
     - kill after the response of an older load that it spares
     - 4
   * -
     - removed split load whose second half is answered four cycles after the kill
     - 4
   * - ``lsu_resp_flush_next``, ``_same``
     - flush after the response of a load that it removes
     - 4
   * -
     - flushed load that asks the cache again
     - 4
   * - ``lsu_resp_drop_next``, ``_same``
     - drop after the response of another load of the cluster
     - 4
   * -
     - dropped response of a load that forwarded bytes from an older store
     - 2
   * - ``lsu_resp_second_next``, ``_same``
     - other half of a split load after its first half
     - 4
   * -
     - other half of a split load after an error on one half
     - 4
   * -
     - half of a split load dropped and sent again
     - 4
   * -
     - resent half after the other half
     - 4
   * - ``lsu_resp_store_mark_next``, ``_same``
     - store's address search after the response of the load it marks
     - 4
   * - ``lsu_resp_drop_after_accept``
     - answer in the cycle after the take, dropped and sent again
     - 4
   * - ``lsu_resp_drop_store_search``
     - store search in the cycle after the drop, without a mark
     - 2
   * -
     - older load's order check in the cycle after the drop, without a mark
     - 2
   * -
     - store search in the cycle of the drop, with a mark
     - 2
   * - ``lsu_resp_error_kill_reuse``
     - error answer in the cycle of the kill that removes its load
     - 4
   * -
     - load on the LQ entry of such a killed load
     - 4

Each "after" is the next cycle in the ``_next`` case and the same cycle in the ``_same`` case.

The four cases added for review rows that had none (``lsu_tag_reuse_fault`` and the three response cases without a
``_same`` control) were run against deliberate test faults. Each fault below was applied to a copy of one RTL file,
not to the shipped file, and only the matching case was run on the default build with seed 1. These faults are not
rows of the planted-fault table. Every case failed on its fault and passed on the unchanged RTL.

.. list-table:: Test faults for the added review cases
   :header-rows: 1

   * - File
     - Change
     - Case
     - Failure
   * - ``fl_lsu_tags.sv``
     - ``owner_faulted`` registered instead of combinational, so the flag is read in t from the slot's previous owner
     - ``lsu_tag_reuse_fault``
     - the older load at the ROB head never completes
   * - ``fl_lq_resend.sv``
     - ``o_skip`` starts from zero, so the loads taken in the previous cycle are not left out
     - ``lsu_resp_drop_after_accept``
     - the cache model sees a held filler of the first round taken again in cycle 13
   * - ``fl_lq_resend.sv``
     - the entry on offer is not left out of the next pick
     - ``lsu_resp_drop_after_accept``
     - the cache model sees the load's doubleword taken again in the cycle of the first resend's answer
   * - ``fl_lq_status.sv``
     - a dropped answer with forwarded bytes leaves ``passed`` set
     - ``lsu_resp_drop_store_search``
     - a store search in the cycle after the drop marks the load
   * - ``fl_lq_status.sv``
     - ``o_passed`` driven from ``passed_r``, so readers in r+1 do not see the records of r
     - ``lsu_resp_drop_store_search``
     - a store search in the cycle after the drop marks the load
   * - ``fl_lq_status.sv``
     - the allocation does not clear ``fault_r``
     - ``lsu_resp_error_kill_reuse``
     - the load on the killed load's entry completes before its address generation
   * - ``fl_lq_status.sv``
     - the allocation keeps ``fault_r`` with the records of its cycle applied instead of clearing it
     - ``lsu_resp_error_kill_reuse``
     - the load on the killed load's entry completes before its address generation

The fifth load of a round cannot show the first ``fl_lq_resend.sv`` fault, because its full result buffer already
keeps it out of the resend pick in the cycle after its take. The fault shows on the held fillers, which have room
then. Without a check on the fillers, only the LQ's assertion on a resend of a half that the cache has taken caught
it, so the case also gives every filler doubleword a single outstanding request in the cache model. With that
assertion removed as well, the cache model fails the run in cycle 13. The two faults of ``passed`` stop the run in
its first round, so the order-check rounds were not reached under them.

Design review coverage
----------------------

The table below pairs each row of the design review with the tests that exercise its failing case, in the order of
the review. A test is named only where its stimulus builds the case and its checker would see the failure. Three rows
(the steering chain, the area split and the layout units) have no test in ``make test`` and are checked only by
runs outside CI. Two more rows are covered only by a measurement that reports a figure and fails on nothing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Review case
     - Covered by
   * - Older store and younger load to one address in the search stage on two clusters in one cycle
     - ``lsu_same_cycle_store_load_hit`` and ``lsu_same_cycle_store_load_miss`` in ``make test-lsu``
   * - Interrupt after a head SC or AMO was sent, and a woken WFI
     - ``make top-corner-irq-atomic`` for the AMO and SC, and ``corner_irq_wfi`` in ``make top-corner-irq`` for the
       WFI
   * - Reset with a miss outstanding, and a new load that reuses its tag
     - ``lsu_reset_outstanding`` in ``make test-lsu`` and ``make top-reset-miss``
   * - Eight releases at the ring's end reaching one bank twice with 44 or 100 registers per subset
     - ``make test-rename`` at SUBSET_SIZE 44 and 100, where the free list's bank assertion is on
   * - Killed wrong-path load holding its LQ entry until a late response
     - ``lsu_kill_late_response`` in ``make test-lsu``, ``make top-rand-mem-wrong-path``, and ``make
       formal-lsu-tags``, which proves that the response of a killed request is dropped and never reaches the
       entry's next owner
   * - Mispredict figure counted from a rename stage that is always flushed
     - ``make top-mispredict`` measures the restart, and the kill-in-pick cases of ``make test-rename`` check the
       restore in the kill cycle. ``make top-restart`` fails the same runs on the figure of 2 cycles, which is not
       met, so it stands on the known-issues list.
   * - Steering chain of about 4.6 ns
     - only ``make synth-steer``, outside CI. No test in ``make test`` checks timing.
   * - Committed store that never drains while the program spins on loads
     - ``lsu_store_then_spin`` in ``make test-lsu`` and ``make top-drain-loads``. ``make top-store-drain`` bounds
       the drain time of its one store, but that store is taken with fewer than three loads offered.
   * - Register file, wakeup comparators and bypass muxes at about 42% of cell area
     - the area split of the whole back end in ``make synth`` (``synth-area``), outside CI. The README gives the
       figure.
   * - Register-file subset, ROB and LSU too large for one layout run
     - no test. The cell count of every layout unit comes from ``make synth`` or ``make synth-unit``, and ``make
       pnr-unit`` has laid out only part of the units of ``make pnr``, both outside CI. The README gives the figures
       of the finished runs, and the known issues list the others.
   * - Kernel that starves cluster 3 under an occupancy-only bias
     - only ``make top-unbalance``, which reports the unbalance degree of the kernel and fails on nothing
   * - Load after an acquiring AMO reading data the lock protects
     - ``lsu_acquire_forward`` in ``make test-lsu``
   * - SFENCE.VMA neither waiting for the page-table store nor discarding younger translations
     - ``make top-sfence-drain`` and ``make top-sfence-remap``
   * - Two loads of one address returning values out of order around a remote write
     - ``lsu_load_load_retry`` and ``lsu_load_load_forward`` in ``make test-lsu``
   * - Owner of the LR/SC reservation, and remote writes to it
     - ``lsu_lr_remote_write`` in ``make test-lsu``
   * - Load after FENCE taking its bytes from the store queue early
     - ``lsu_fence_forward`` in ``make test-lsu``
   * - Data part of an AMO or SC writing the SQ entry of an older committed store while its address part waits in
       rename
     - ``make test-steer`` (data parts in the last and the middle slots) and ``make top-amo-cut``, with the
       assertions of steering, rename and the SQ on data parts in every LSU and top-level run
   * - Checkpoint freed by an AUIPC clear and set again by the restore of a younger mispredict
     - ``make top-ckpt-clear-kill`` (see Release checks), with the assertions of ``fl_rename_group`` on cleared
       and restored masks
   * - Exception record of a killed wrong-path load reported for a younger correct-path fault
     - ``make top-killed-fault`` (see Release checks)
   * - ROB payload window held across a drain and a refill two cycles later
     - ``make top-br-nested``, where every run must see the ROB refilled 1, 2 and 3 cycles after a drain 30 times
       each (Internal cases) and the checker compares every committed PC and value with the golden log, and
       ``make test-rob`` and ``make test-ram`` in random traffic

Release checks
--------------

Every rule that verification needs is listed below with the target that reaches it and what in that target's run
shows that the case occurred. The rules are the requirement's corner cases, invariants and reset rule, the rows of
the design review, and the places where the interface specification gives an outcome or a free order for requests
that meet on one address or resource. A case counts as reached only where the run counts it, hits a cover point or
makes a check that fails when the case does not occur. Cover-point hits are those of the target's own runs, read
from the coverage data that ``make test`` writes (``build/coverage/data``).

.. list-table:: Requirement and interface rules
   :header-rows: 1
   :widths: 34 22 44

   * - Rule
     - Target
     - How the run shows the case
   * - All 31 architectural registers mapped into one subset
     - ``top-subset-fill``
     - 223, 504 and 237 cycles with every committed mapping in one subset (88 registers, 40, and 88 with mispredicts),
       the same total as ``corner_all_registers_one_subset``. ``top-one_subset`` has no hit of that point.
   * - A two-source instruction with both sources in one subset
     - ``top-dyadic_same``
     - 454 hits of ``corner_fixed_pair_one_subset``
   * - A mispredict while an exact-count pick is in flight
     - ``top-corner-pick``
     - 768 hits of ``corner_kill_during_exact_pick`` in ``pick_default`` and 382 in ``pick_s40d8``
   * - An interrupt on the cycle the oldest instruction faults
     - ``top-corner-irq``
     - 3 hits of ``corner_interrupt_on_faulting_head``, and the program fails unless one round took the interrupt in
       place of the fault
   * - An SC after a wrong-path store to its reservation
     - ``top-corner-sc``
     - 48 hits of ``corner_sc_after_wrong_path_store``
   * - Every physical register in exactly one of its free list, the map table or a live allocation
     - ``test-rename``, ``formal-rename``, ``formal-sim-owner``
     - a check of every cycle, which needs no count. ``formal-sim-owner`` passed at SUBSET_SIZE 40 and 41 on two
       seeds, and the others were not run again for this table.
   * - A cluster writes only its own subset
     - every top-level run
     - the checker compares every write port's subset with its cluster
   * - A cluster reads each operand only from its allowed pair
     - every top-level run
     - the operand read check asserts the subset, the copy port's row and the lane value of every source in
       register read, which needs no count
   * - A load returns the youngest older store's bytes
     - every top-level run
     - the checker compares every committed load with the reference model and every byte that the cache takes with the
       oldest queued store byte
   * - A reset in mid-traffic. The block has one reset, ``rst_n``, which the cache and DTLB share.
     - ``top-reset``, ``top-reset-miss``
     - the checker fails a second reset that meets no running program. The resets came after 47, 120 and 5,263
       instructions, and in ``top-reset-miss`` with 16 and 5 cache requests outstanding (2 hits of
       ``review_reset_with_request_outstanding``).
   * - No port transfers during reset
     - every top-level run
     - the checker fails any valid or ready at the ports in every reset cycle after the first edge
   * - An access in the first cycle after each reset
     - every top-level run
     - the checker fails when the bundle offered in that cycle is not taken, after every reset. ``top-reset-miss``
       drives noise on the cache response lanes during reset and in the cycle after it, and the DTLB model answers
       every cycle without a lookup with noise.
   * - A bundle that is not taken may be changed or withdrawn
     - every top-level run with ``+fe_bubble`` or ``+fe_partial``
     - the front-end model forms its offer again in every cycle, with a new size, new holes or none, but no run
       counts the offers that changed
   * - A bundle offered in a redirect cycle is not taken
     - every top-level run
     - the checker fails ready in a redirect cycle. Ready does not depend on valid, so every redirect is checked (84
       in ``rand_mix_5`` of ``top-rand-mem-wrong-path``).
   * - A rejected cache request is offered again, and answers come in any order
     - ``top-rand-mem-wrong-path``
     - 15 bank conflicts and 335 misses of random latency in ``rand_mix_5``, with every value checked
   * - Stores to one byte in program order, no two overlapping stores in a cycle, atomics after the older stores are
       answered
     - every top-level run
     - the checker tests every request that the cache takes, but no run counts overlapping stores
   * - A load requested in the cycle of its kill, and a load requested again after a dropped answer
     - ``top-lsu-kill-near``
     - counted there with minimums (Load-store programs), not run again for this table
   * - A committed store drains while loads take the other lanes
     - ``top-drain-loads``
     - 96 and 23 stores taken beside three loads. ``top-store-drain`` takes its one store with fewer loads offered and
       has no hit of ``review_store_among_loads``, also with stalls, one or two banks, or loads sharing a doubleword.
   * - DTLB flush after SFENCE.VMA, with the older stores written
     - ``top-sfence-drain``
     - every run requires 8 SFENCE.VMA that found stores unwritten at the head, and 24 hits of
       ``review_sfence_waits_for_drain``
   * - DTLB flush after a write of satp, mstatus or sstatus
     - ``top-csr-flush``
     - 176 writes checked in each ``csr_flush`` run, and 10, 8 and 5 in ``priv_csr``, ``irq_timer`` and
       ``sfence_remap``
   * - An interrupt against a sent AMO or SC, and a woken WFI
     - ``top-corner-irq-atomic``, ``top-corner-irq``
     - 285 hits of ``review_interrupt_after_atomic_sent`` and 525 of ``review_interrupt_at_woken_wfi``
   * - An interrupt with an empty reorder buffer is taken at the next instruction to commit
     - ``top-irq``
     - ``irq_timer.S`` enables a pending interrupt with a CSR write, whose serializing redirect leaves the ROB empty,
       and fails unless mepc holds the instruction after the write
   * - Interrupt priority among pending interrupts
     - ``top-irq-priority``, ``top-irq``
     - ``irq_priority.S`` waits in every round until mip shows all six interrupts, then fails unless they are taken
       in the order MEI, MSI, MTI, SEI, SSI, STI. ``irq_timer.S`` does the same for MEI, MSI and MTI.
   * - A checkpoint freed by a clear and set again by a restore
     - ``top-ckpt-clear-kill``
     - 28, 28 and 22 kills whose broadcast also clears a checkpoint, and 215, 213 and 169 with a clear within four
       cycles, at 16, 16 and 2 checkpoints
   * - The exception record of a killed wrong-path access
     - ``top-killed-fault``
     - 71 and 64 kills after a wrong-path page fault, and every round's cause, epc and tval checked by the program and
       the reference model
   * - A store and a younger load to one address in the search stage in one cycle
     - ``top-reset-miss``
     - 156 hits of ``review_same_cycle_store_load``, and the unit cases below
   * - A mispredict kill with a load outstanding
     - ``top-rand-mem-wrong-path``
     - 84 hits of ``review_kill_with_load_outstanding``
   * - Rename takes a group one or two cycles after a restore
     - ``top-mispredict``
     - no hit of ``review_group_renamed_after_restore``, because the first group comes 4 cycles after the branch
       executes (known issues)
   * - Loads behind an acquiring atomic and behind FENCE
     - ``top-rand-mem-wrong-path``
     - 2,022 hits of ``review_load_behind_acquire`` and 1,550 of ``review_load_behind_fence``
   * - Two loads of one doubleword out of order
     - ``top-reset-miss``, ``top-store-drain``
     - 141 and 150 hits of ``review_loads_out_of_order``
   * - The review cases of the load-store unit
     - ``test-lsu``
     - each directed run on seed 1 hits the point of its case: 5 hits of ``review_same_cycle_store_load`` in each of
       ``lsu_same_cycle_store_load_hit`` and ``lsu_same_cycle_store_load_miss``, one of ``review_reset_with_request_outstanding``,
       ``review_kill_with_load_outstanding``, ``review_store_among_loads``, ``review_load_behind_acquire``,
       ``review_loads_out_of_order`` and ``review_load_behind_fence`` in ``lsu_reset_outstanding``,
       ``lsu_kill_late_response``, ``lsu_store_then_spin``, ``lsu_acquire_forward``, ``lsu_load_load_forward`` and
       ``lsu_fence_forward``, and one SC failure (``lsu_sc_failure``) in ``lsu_lr_remote_write``.
       ``lsu_load_load_retry`` hits no point, because its older load generates its address first. The run builds the
       case step by step instead. It waits for the cache to take the younger load before the remote write, and
       releases the older one only after it.
   * - Eight releases at the ring's end with a subset size that is not a multiple of 8
     - ``top-sweep-s44``
     - 56 hits of ``review_eight_releases_odd_ring`` at 44 registers per subset
   * - An AMO or SC data part that leaves its address part waiting in rename
     - ``top-amo-cut``
     - ``amo_cut_hit`` counts no group that ends with a data part, because steering now keeps a data part in the
       first three slots. The case cannot occur, and the SQ's assertion on data parts is the check.
   * - The ROB payload window after a drain and a refill
     - ``top-br-nested``
     - 83 to 179 refills 1 cycle after a drain, 66 to 128 after 2 cycles and 1,576 to 1,958 after 3 cycles per
       run, counted by the event probe (Internal cases)

The targets of ``dv/tb/release.mk`` below were written for the rules that no run reached. Their counts come from a
probe bound into ``fl_backend`` and from the SFENCE.VMA checker, and each run fails when a count stays below the
minimum that it is given. The counts are reported at the first ECALL that commits, which is the exit call in these
programs.

.. list-table:: Release targets (``dv/tb/release.mk``)
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Program and stimulus
     - Count required in every run
   * - ``top-subset-fill``
     - ``subset_fill.S`` derives every register from one register with two-source micro-ops only, whose sources share
       a subset. Stressed front end and cache at 88 and at 40 registers per subset, and with 30% mispredicts.
     - 100 cycles with all 31 registers in one subset
   * - ``top-ckpt-clear-kill``
     - ``ckpt_clear_kill.S`` places an AUIPC and a correct branch ahead of a mispredicted branch that reads the same
       chain of 0 to 7 additions, 192 times. Clean and stressed at 16 checkpoints, clean at 2.
     - 192 chosen mispredicts, 20 kills with a clear in their broadcast (16 at 2 checkpoints) and 150 within four
       cycles (120)
   * - ``top-killed-fault``
     - ``fault/killed_fault.S`` mispredicts a branch behind two divides, and its wrong path loads from or stores to
       the DTLB's faulting page. The correct path then stores to or loads from that page a few instructions on.
       Stressed and clean.
     - 24 kills after a wrong-path page fault
   * - ``top-drain-loads``
     - ``drain_among_loads.S`` stores once among sixteen independent loads in each of 128 passes. All-hit cache
       answering in one cycle, and the stressed front end and cache, each with a drain bound of 64 cycles.
     - 60 stores beside three loads with the all-hit cache, 10 with the stressed one
   * - ``top-csr-flush``
     - ``csr_flush.S`` writes satp, mstatus and sstatus in every CSR form, back to back and apart. Stressed with 20%
       mispredicts and clean, then ``priv_csr``, ``irq_timer`` and ``sfence_remap`` with the check on.
     - 176 checked writes in each ``csr_flush`` run
   * - ``top-irq-priority``
     - ``irq_priority.S`` sets SSIP and STIP and raises the four lines with interrupts masked, eight times. Stressed
       with 10% mispredicts, and clean.
     - none, the program waits until all six are pending and checks the order in which they are taken

The first five targets and the case targets of their programs (``top-subset_fill``, ``top-ckpt_clear_kill``,
``top-drain_among_loads`` and ``top-csr_flush``) passed and took 35 s in all with ``JOBS=2``, run one after
another on the shared machine. ``make -j 2 top-irq-priority top-irq_priority JOBS=2`` passed in 5 s. Each count
fails its run when it falls short. ``one_subset`` with ``+one_subset_min=1`` failed with 0 cycles,
``lsu_store_then_spin`` with ``+store_among_loads_min=1`` failed with 0 stores, and ``csr_flush`` with
``+csr_flush_min=177`` failed with 176 writes. A copy of ``irq_priority.S`` that expected SSI ahead of SEI failed
at its exit call.

.. list-table:: Release counts
   :header-rows: 1

   * - Plusarg
     - Case counted
   * - ``+one_subset_min``
     - cycles in which x1 to x31 have all committed since reset and their committed registers lie in one subset
   * - ``+kill_clear_min``
     - mispredict kills whose branch broadcast also clears a checkpoint
   * - ``+kill_clear_near_min``
     - mispredict kills with a checkpoint clear in their cycle or in the four cycles before it
   * - ``+killed_fault_min``
     - mispredict kills after a DTLB page fault answered since the previous redirect. Kills of wrong-path branches
       inside a wrong path count as well.
   * - ``+store_among_loads_min``
     - cycles in which the cache takes a store while the other three lanes offer loads
   * - ``+csr_flush_check``, ``+csr_flush_min``
     - check that every retired write of satp, mstatus or sstatus is followed by a DTLB flush of every entry in the
       next cycle, and count those writes

Kills, faults and waiting loads
-------------------------------

The targets of ``dv/tb/resolve.mk`` aim at the load response path into the LQ and at the scheduler's branch masks.
A response that the LQ records a cycle late or loses, a wrong fault cause, and a mask bit that is not cleared or
is cleared for the wrong branch each fail one of them. A lost response stops commit, which the watchdog catches. A
wrong cause or tval disagrees with the reference model at the trap record, and the fault program also checks its
own log. A stale mask bit either lets a wrong-path load through or kills a live one, as the third program below
arranges.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Program
     - Cases
   * - ``lsu_resp_kill.S``
     - 256 rounds of a mispredicted branch behind one or two multiplies and 0 to 7 additions, so that its kill moves
       across the answers of the 12 wrong-path loads behind it, which issue at once. They read four pages that only
       wrong paths touch: ``killed`` (plain data), ``err_page`` (cache errors), ``fault_page`` (DTLB page faults)
       and ``access_page`` (DTLB access faults), four of the loads split. Four loads older than the branch wait for
       its first multiply, so their answers also reach the kill cycle. The correct path loads other data into the
       same registers, so it takes the LQ entries that the kill left, four of its loads behind three more
       multiplies. No two correct-path loads share a byte, so that the load order check replays nothing. User mode,
       compared with the QEMU log.
   * - ``fault/fault_causes.S``
     - On each of the error, page-fault and access-fault pages, every load size, loads inside, into and out of the
       page, LR.D, LR.W, two AMOs and SC.D, a misaligned LR, AMO and SC, and four stores on the DTLB pages. Then 24
       groups of a good load followed by one faulting load of each page, each page first in turn, and 7 pairs of
       split loads into the error page and the page-fault page. Last, 16 rounds of a branch behind two divides whose
       wrong path makes faulting loads of all three pages, followed on the correct path by good loads and one
       faulting load of each page. The handler appends cause, epc and tval to a log, and the program checks all 193
       records and exits with a0 = 0. M mode, compared with the reference model.
   * - ``br_mask_loads.S``
     - 128 rounds of two divides whose result is zero, chained through the previous round's sum, and 15 loads and
       five additions that wait for it. A correct branch (B1) ahead of them resolves after 0 to 7 additions, and
       twelve independent micro-ops between them put the waiting ones into DS a few cycles after B1 issues. A second
       correct branch sits among the waiting micro-ops. B2 behind them is always mispredicted, and its wrong path
       loads ``dead_data`` behind two divides of its own. B3 on the correct path is mispredicted as soon as it
       issues and takes the lowest free checkpoint, often B1's, while the loads behind B1 still wait. A load that
       kept B1's bit is killed by B3 and never commits, and a wrong-path load that lost B2's bit looks up
       ``dead_data``. User mode, compared with the QEMU log.

.. list-table:: Targets (``dv/tb/resolve.mk``)
   :header-rows: 1
   :widths: 22 40 38

   * - Target
     - Stimulus
     - Count required
   * - ``top-lsu-resp-kill``
     - ``lsu_resp_kill`` with every round mispredicted and the four pages given to the cache and DTLB models: an
       all-hit cache answering in one cycle, hits up to 6 cycles with 40% misses up to 60, answers held for batches
       of 8 cycles, and one bank with the ``top-rand-mem`` stimulus
     - 256 chosen mispredicts in every run. All-hit: 50, 45 and 35 cycles with wrong-path answers in the cycle
       before a redirect, in it and after it, 110 redirect cycles with answers to other loads, 55 wrong-path errors
       in or after their redirect. Latency: 6 answers in the redirect cycle, 40 errors, 70 late answers after a new
       load was taken. Batch: 45 answers in the redirect cycle, 90 late answers after a new load, 900 cycles with
       four load answers and the LSU cover point ``lsu_result_dropped`` in 100 cycles. One bank: 15, 60 and 90.
   * - ``top-fault-causes``
     - ``fault/fault_causes`` with the three pages given to the models: the stressed front end and cache with 10%
       mispredicts, an all-hit cache answering in one cycle, 60% misses up to 40 cycles, and batches of 4 cycles
     - 16 chosen mispredicts, and every record of the log as the program expects
   * - ``top-br-mask-loads``
     - ``br_mask_loads`` with B2 and B3 always mispredicted and ``dead_data`` given to the DTLB as dead: clean and
       with the recovery stimulus and 10% mispredicts at 16 checkpoints, and clean at subset size 40 with 8
       scheduler entries and 2 checkpoints
     - 256 chosen mispredicts. 50 loads of ``wait_data`` taken after two mispredicts and 70 kills of a checkpoint
       that a correct branch freed within 32 cycles, 20 and 40 at 2 checkpoints

.. list-table:: Counts of these targets
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Case counted
   * - ``+kill_before_min``, ``+kill_same_min``, ``+kill_after_min``
     - cycles in which an answer to a load of the kill pages (``+kill_page``, ``+kill_pages``) arrives in the cycle
       before a redirect, in the redirect cycle and in the cycle after it
   * - ``+keep_same_min``
     - redirect cycles with an answer to a load outside the kill pages
   * - ``+kill_error_min``
     - error answers to loads of the kill pages that arrive in the cycle of a redirect or after a redirect that
       followed their request
   * - ``+kill_reuse_min``
     - late answers to loads of the kill pages (taken before the last redirect, arriving after it) once the cache has
       taken a load of other data after that redirect. The LQ is a ring whose tail a kill moves back, so in
       ``lsu_resp_kill`` that load holds one of the entries that the killed loads left.
   * - ``+four_answers_min``
     - cycles with answers to four loads
   * - ``+wait_page``, ``+wait_pages``, ``+wait_kills_min``
     - loads of the wait pages that the cache takes with two or more mispredict redirects since its previous take of
       a wait-page load
   * - ``+kill_reused_min``
     - mispredict kills whose checkpoint a correct branch cleared within the 32 cycles before, counted by the
       recovery probe from ``branch``

Two of the counts stand in at the ports for internal events. ``+kill_reuse_min`` relies on the LQ's ring order,
and ``+wait_kills_min`` shows that the loads of a round went to the cache only after both of its kills, not that
they waited in the scheduler rather than in rename. Rename seldom waits in ``br_mask_loads``, because the waiting
micro-ops of one round fill only part of the schedulers. In its clean run, 15 of the 256 restarts waited in rename
for room. The counts show that the cases were reached, and the checker's other checks decide the outcome.

Each target passes on the current RTL. With ``JOBS=2``, ``make top-lsu-resp-kill`` takes 21 s, ``make
top-fault-causes`` 40 s and ``make top-br-mask-loads`` 72 s, and the case targets ``top-lsu_resp_kill`` and
``top-br_mask_loads`` 8 s and 24 s. The runs count:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Run
     - Counted on the current RTL
   * - ``resp_hit``
     - 102, 91 and 76 cycles with wrong-path answers before, in and after a redirect, 221 redirect cycles with other
       answers, 115 wrong-path errors
   * - ``resp_latency``
     - 21, 31 and 29, 133, 121 errors and 205 late answers after a new load
   * - ``resp_batch``
     - 108, 100 and 89, 105, 549 errors, 591 late answers after a new load, 2,073 cycles with four load answers
       and 200 cycles of ``lsu_result_dropped``
   * - ``resp_banks_1``
     - 30, 31 and 39, 123, 132 errors and 197 late answers after a new load
   * - ``mask_clean``, ``mask_stress``, ``mask_s40d8``
     - 103, 100 and 42 wait-page loads after two mispredicts, 138, 150 and 78 kills of a recently freed checkpoint

The checks can fail. ``br_mask_loads`` with ``wait_data`` named as the dead page failed at the first lookup of it,
``lsu_resp_kill`` with one load value of its golden log changed failed at that value, and ``fault_causes`` with the
page-fault and access-fault pages swapped exited with the number of its first failed check. While the program was
written, the checker's atomic check failed every DTLB access fault of an AMO or SC, because it took every access
fault of an atomic for a cache error and waited for its request. It now does so only for the error page.

Internal cases
--------------

Some cases that the top level provokes cannot be seen at the ports. The testbench binds an event probe
(``dv/tb/fl_tb_event_probe.sv``) into ``fl_backend`` in every top-level build, which counts them from internal
signals and drives nothing. The checker prints the counts at the end of every run, after the load-store cases, and
fails a run that asks for a minimum and falls short. A run that asks for a minimum in a build without the probe
fails as well. The bind statement names each event's signals once, by their path inside ``fl_backend``.

.. list-table:: Internal cases
   :header-rows: 1
   :widths: 24 40 36

   * - Plusarg
     - Case counted
     - Signals read
   * - ``+mispredict_pair_min``
     - cycles in which two or more clusters resolve a mispredict
     - ``resolve``
   * - ``+retry_kill_pick_min``
     - cycles in which the LQ picks a load to search again while a kill or flush is broadcast. The report also
       gives how many of those picks the kill or flush removed.
     - ``u_lsu.u_lq.u_status.retry_found_nxt`` and ``o_retry_valid``, ``branch``, ``flush``
   * - ``+forwarded_drop_min``
     - load answers that found no room in their result buffer and held forwarded bytes, one per cache lane
     - ``u_lsu.u_lq.u_status.i_resp`` and ``i_resp_kept``
   * - ``+rob_refill1_min``, ``+rob_refill2_min``, ``+rob_refill3_min``
     - drains of the ROB followed by its first dispatch write 1, 2 or 3 cycles later. A drain is a cycle in which
       commit retires every live entry, with no kill or flush, and a kill or flush before the write ends it
       uncounted.
     - ``u_rob.count_r``, ``commit_count`` and ``dispatch_fire``
   * - ``+kill_write_min``
     - ALU writes in a kill cycle by micro-ops that the kill removes, on clusters that resolve no mispredict in that
       cycle. Such a micro-op executed beside the mispredicted branch, and its row takes its real value. The probe
       keeps the branch mask of each register's latest issued writer, clears resolved checkpoints from it, and
       tests the kill's bit. The report also gives the count over all clusters.
     - ``issue``, ``o_trace_write``, ``branch``, ``resolve``
   * - ``+kill_write_reuse_min``
     - registers of those writes written again within 16 cycles of the kill
     - ``o_trace_write``

.. list-table:: Internal case minimums
   :header-rows: 1
   :widths: 26 40 34

   * - Target
     - Minimum in every run
     - Counted on the current RTL
   * - ``top-br-nested``
     - 120 cycles with two mispredicts at 16 checkpoints, half of the 240 rounds, and 30 at 2 checkpoints, one
       round in eight. 30 refills at each distance, one round in eight.
     - 544, 597, 527 and 79 cycles with two mispredicts. Refills after 1, 2 and 3 cycles: 90, 74, 1,686 in
       ``nested_1``, 83, 66, 1,958 in ``nested_2``, 141, 96, 1,801 in ``nested_3`` and 179, 128, 1,576 in
       ``nested_s40d8``.
   * - ``top-lsu-retry-kill``
     - 12 retry picks in the cycle of a kill or flush, about one in ten of the 128 chosen mispredicts
     - 40, 30, 167 and 43, of which the kill or flush removed 9, 8, 131 and 5
   * - ``top-lsu-drop``
     - 6 dropped answers that held forwarded bytes, one in about 20 of the 128 rounds
     - 21, 17, 33 and 21
   * - ``top-br-kill-write``
     - 1,000 killed writes in the kill cycle on clusters without a mispredict, and 1,000 of their registers written
       again within 16 cycles, one each per chosen mispredict
     - 3,134, 3,009, 3,149 and 2,723 writes on clusters without a mispredict (3,742, 3,577, 3,754 and 3,264 on
       every cluster), and 3,288, 2,829, 3,298 and 2,506 registers written again, in ``kill_write_clean``,
       ``kill_write_stress``, ``kill_write_flip`` and ``kill_write_s40d8``

Each minimum is a fraction of the program's rounds or chosen mispredicts, set so that the lowest run count is at
least twice the minimum, because a count just above its minimum fails after a harmless change of timing. Every run
of the four targets passes it. The programs had a third of these rounds (a quarter for the two load-store programs)
when the minimums were first set, and then the lowest runs counted 13 cycles with two mispredicts at 2 checkpoints
against 10, 24 refills after 2 cycles against 16, 9 retry picks against 8 and 3 forwarded drops against 2.
``br_nested`` with ``+mispredict_pair_min=100000`` and ``+rob_refill2_min=100000`` failed both counts at its exit
call. With ``JOBS=2``, ``make top-br-nested`` now takes 112 seconds against 46 before, and ``make
top-lsu-retry-kill`` and ``make top-lsu-drop`` take 21 and 26 seconds against 8 and 11.

``br_kill_write`` with ``+kill_write_min=100000`` and ``+kill_write_reuse_min=100000`` failed both counts at its exit
call, and ``make top-br-kill-write`` takes 50 seconds with ``JOBS=2``. The mask that the probe keeps was checked once
against the commit trace in the clean and stressed runs, with a copy of the probe that was not kept: no register
of a counted write was committed before its next write, so every counted write belonged to a micro-op that never
committed.

Other targets reach the cases without a minimum. ``make top-rand-lsu-drop`` counts 0 to 4 cycles with two
mispredicts, 17 to 149 retry picks in a kill or flush cycle and 1 to 6 forwarded drops per run, and ``make
top-br-rand`` 0 to 49 cycles with two mispredicts. ``make top-lsu-drop-flush`` counts 2 and 12 retry picks in a
flush cycle, all removed by it. Outside ``top-br-nested``, the ROB is refilled 3 cycles after most drains. This
fits a drain at the commit of a mispredicted branch that is the oldest entry, 2 cycles after it executes, and a
correct path that reaches rename 4 cycles after it executes (``make top-mispredict``), but it was not traced. Among
the other targets run, only ``top-br-rand`` showed refills after 1 and 2 cycles (0 to 4 per run).

The operand read check was on in every run named in this section, and in ``make top-rand-alu``, ``top-ipc``,
``top-rand-mem``, ``top-c_mix``, ``top-mispredict`` and ``top-sweep-s40d8``, which all passed with ``JOBS=2``.
``top-ipc`` still measures 7.73. The other top-level targets have not been run with the probe and the check bound.

Coverage
--------

Every Verilator build of ``make test`` is compiled with ``--coverage-line`` and ``--coverage-user``, so each run
counts the lines, branches and cover points that it reaches and writes its own data file. The files of one make
command go into a folder of their own under ``build/coverage/data``, so stale data never enters a merge.
``make coverage`` runs ``make test``, merges the files of its own folder with ``verilator_coverage``, judges the
result with ``dv/coverage/coverage_report.py`` and then removes the folders of earlier commands. No separate coverage build or
rerun is needed, and the tests run exactly as in ``make test``. The formal wrappers' random runs keep their data in
``build/coverage/formal``, outside the figures.

A line counts as reached when any instance in any run executes it, so the unit tests and the top-level tests add up.
A branch is each arm of an ``if``, a ``case`` and a ``?:`` as Verilator counts them, so the arms inside a loop
that a build unrolls (one of four passes or fewer) count once per pass. Only the files of ``rtl/`` are
counted. The report prints the figures per unit and writes the figures per file and the hits of every cover point
to ``build/coverage/report.txt``. Annotated sources, where ``%000000`` marks a line that no run reached, are written
to ``build/coverage/annotated``.

.. list-table:: Coverage targets
   :header-rows: 1

   * - Figure
     - Target
   * - RTL lines reached, all units together
     - at least 90%
   * - RTL branches taken, all units together
     - at least 90%
   * - Cover points of ``dv/coverage`` hit
     - every one

``make coverage`` fails when a figure is below its target, when a cover point has no hit or is missing from the
data, and when the data, the merged file or a line of it cannot be read. A cover point that no test reaches yet is
listed with its reason in ``dv/coverage/known_misses.tsv``, and the known-issues list names it. The report prints
such a point as a known miss and does not fail on it, and it says so when a listed point is hit after all. It also
fails when an RTL file in the data belongs to none of its units, and when a file of the shipped build that holds an
``always`` block has no data, because a module that no build instantiates would otherwise drop out of the figures.
Files of declarations and instances alone (the packages, ``fl_backend`` and the macro shells) get no coverage points.

Exclusions
~~~~~~~~~~

Each exclusion is a row of ``dv/coverage/exclusions.tsv``, which names the files, a pattern of the source line and
the reason. The report counts the lines and branches that each row removes.

No line or branch is excluded. Verilator places no coverage point in the concurrent assertions at the end of each
module, and the RTL has no simulation models of macros, so nothing had to be argued away.

Cover points
~~~~~~~~~~~~

The cover points are cover properties in modules that ``dv/coverage`` binds into the RTL, so no RTL file changes.
They watch ports, apart from the free counts (``free_count``) and the pick strobe (``pick``) of ``fl_rename``. Each
cover file is compiled into the top-level builds and into the unit build of the module that it binds to
(``test-lsu``, ``test-rename`` and ``test-rob``). The report lists the hits of every point.

.. list-table:: Corner cases
   :header-rows: 1

   * - Cover point
     - Bound in
     - Event
   * - ``corner_all_registers_one_subset``
     - ``fl_rename``
     - x1 to x31 have all been committed since reset, and their committed registers lie in one subset
   * - ``corner_fixed_pair_one_subset``
     - ``fl_rename``
     - a non-commutative micro-op with both sources in one subset is dispatched
   * - ``corner_kill_during_exact_pick``
     - ``fl_rename``
     - a mispredict kill in the cycle of a free-list pick or the cycle after it
   * - ``corner_interrupt_on_faulting_head``
     - ``fl_rob``
     - an interrupt is taken while the oldest entry holds a fault
   * - ``corner_sc_after_wrong_path_store``
     - ``fl_lsu``
     - the cache takes an SC to the doubleword of the latest LR, after a store younger than the LR generated its
       address to that doubleword and was killed by a mispredict

.. list-table:: WSRS cases
   :header-rows: 1

   * - Cover point
     - Bound in
     - Event
   * - ``wsrs_group_on_all_clusters``
     - ``fl_rename``
     - one dispatched group has micro-ops on all four clusters
   * - ``wsrs_swap_taken``
     - ``fl_rename``
     - a micro-op is dispatched with its sources swapped
   * - ``wsrs_swap_refused``
     - ``fl_rename``
     - a non-commutative pair is dispatched to a cluster other than the one that a swap would give
   * - ``wsrs_commutative_pair_one_subset``
     - ``fl_rename``
     - a commutative micro-op with both sources in one subset, where a swap cannot help, is dispatched
   * - ``corner_kill_during_exact_pick``
     - ``fl_rename``
     - as above, the exact-count pick in flight
   * - ``wsrs_subset_exhaustion_stall``
     - ``fl_rename``
     - a group waits in R because it needs more registers of a subset than its free list holds

.. list-table:: Load-store cases
   :header-rows: 1

   * - Cover point
     - Bound in
     - Event
   * - ``lsu_forward_full``, ``lsu_forward_partial``
     - ``fl_lsu_pipe``
     - the store-queue search of an unsplit load forwards every byte it reads, or some of them
   * - ``lsu_split_load``, ``lsu_split_store``
     - ``fl_lsu``
     - an address generation whose access crosses an aligned doubleword
   * - ``lsu_replay``
     - ``fl_lsu``
     - a completion asks the ROB for a replay
   * - ``lsu_result_full``, ``lsu_result_dropped``
     - ``fl_lsu``
     - a cluster's result buffer has no free entry, and a load response finds no room and is dropped
   * - ``lsu_fault_side_port``
     - ``fl_lsu``
     - a load fault leaves the LQ on its side port
   * - ``lsu_sc_success``, ``lsu_sc_failure``
     - ``fl_lsu``
     - the cache answers an SC with 0 or with another value
   * - ``lsu_amo_swap`` to ``lsu_amo_maxu``
     - ``fl_lsu``
     - the cache takes an AMO of each of the nine operations

.. list-table:: Design-review cases
   :header-rows: 1

   * - Failing case of the design review
     - Cover point
     - Event
   * - Older store and younger load in the search stage in one cycle
     - ``review_same_cycle_store_load``
     - a store and a younger load to one doubleword generate their addresses in one cycle on two clusters
   * - Interrupt after a head SC or AMO was sent, and a woken WFI
     - ``review_interrupt_after_atomic_sent``, ``review_interrupt_at_woken_wfi``
     - the CSR unit reports an interrupt while the head atomic is sent, or while a WFI wakes
   * - Reset with a cache miss outstanding
     - ``review_reset_with_request_outstanding``
     - a reset after the first one begins while a cache tag is outstanding
   * - Eight releases at the ring's end
     - ``review_eight_releases_odd_ring``
     - eight registers of one subset are released in one cycle, at a subset size that is not a multiple of 8
   * - Wrong-path load that misses and is killed
     - ``review_kill_with_load_outstanding``
     - a mispredict kill while a load is outstanding at the cache
   * - Mispredict figure counted from a flushed stage
     - ``review_group_renamed_after_restore``
     - rename takes a group one or two cycles after a restore
   * - Cluster choice coupled through the slot order
     - ``review_full_group_steered``
     - a group of eight micro-ops is steered and dispatched in one cycle
   * - Store that never drains behind a spinning load
     - ``review_store_among_loads``
     - the cache takes a store while loads are offered on the other three lanes
   * - Load after ``amoswap.w.aq``
     - ``review_load_behind_acquire``
     - a load younger than an AMO, LR or SC with aq generates its address before that atomic leaves the ROB
   * - SFENCE.VMA that does not wait for the drain
     - ``review_sfence_waits_for_drain``
     - an SFENCE.VMA commits after stores were still undrained while it was at the head
   * - Two loads of one address out of order
     - ``review_loads_out_of_order``
     - a load generates its address after a younger load to the same doubleword
   * - LR/SC reservation held in the LSU
     - ``lsu_sc_failure``
     - as above
   * - Load after FENCE forwarding early
     - ``review_load_behind_fence``
     - a load younger than a FENCE generates its address before the FENCE leaves the ROB

Seven rows of the design review have no cover point. In three of them no simulation event shows the case. The
latch-array register file and the layout units are checked by ``make synth`` and ``make pnr``, and the cluster
balance of the 3/4 ``addi`` kernel is the unbalance degree that ``make test`` reports. The four rows of the third
review (the AMO or SC data part, the checkpoint set again by a restore, the record of a killed faulting load and the
ROB payload window) have no cover point yet.

Results
~~~~~~~

The figures below come from the run of ``make coverage`` inside ``.ci/run`` on a clean clone of the current RTL,
which merged 471 data files from every test target. It passed, with all 42 cover points hit.

.. list-table:: Line and branch coverage (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - csr
     - 253 of 282 (89.7%)
     - 576 of 634 (90.9%)
   * - decode
     - 449 of 450 (99.8%)
     - 1,148 of 1,150 (99.8%)
   * - execute
     - 419 of 423 (99.1%)
     - 2,728 of 2,760 (98.8%)
   * - lsu
     - 1,545 of 1,549 (99.7%)
     - 12,500 of 12,774 (97.9%)
   * - muldiv
     - 158 of 158 (100%)
     - 440 of 441 (99.8%)
   * - recover
     - 47 of 47 (100%)
     - 346 of 346 (100%)
   * - regfile
     - 23 of 23 (100%)
     - 377 of 384 (98.2%)
   * - rename
     - 372 of 372 (100%)
     - 10,500 of 10,570 (99.3%)
   * - rob
     - 433 of 452 (95.8%)
     - 1,091 of 1,210 (90.2%)
   * - sched
     - 362 of 362 (100%)
     - 5,520 of 5,520 (100%)
   * - steer
     - 308 of 318 (96.9%)
     - 798 of 826 (96.6%)
   * - all
     - 4,369 of 4,436 (98.5%)
     - 36,024 of 36,615 (98.4%)

The CSR unit is the only unit below 90% of its own lines. The targets apply to all units together.

Two points that earlier runs missed are hit by the targets below.

.. list-table:: Cover points that earlier runs missed
   :header-rows: 1

   * - Cover point
     - Reason for the earlier miss
     - Hit by
   * - ``corner_sc_after_wrong_path_store``
     - The test missed the case. The LR generates its address only at the ROB head, and the point starts from that
       address generation, but in ``corner_sc_wrong_path.S`` the wrong-path store ran and was killed before its LR
       reached the head. ``corner_sc_late_store.S`` makes the store wait for the LR value.
     - ``make top-corner-sc`` (48 hits in ``corner_sc_late_store``, none in ``corner_sc_wrong_path``)
   * - ``review_sfence_waits_for_drain``
     - The point read the wrong cycle. ``o_commit_sfence`` is registered, so when it is high the head has already
       moved past the SFENCE.VMA, and the point compared the waiting entry with that new head. It now records an
       SFENCE.VMA that waits at the head, from the micro-ops dispatched into the ROB, and compares it with the head
       of the cycle before ``o_commit_sfence``.
     - ``make top-sfence-drain`` (8 hits in each run)

Planted faults
--------------

``make mutants`` checks the tests themselves. Each row of ``dv/mutants/mutants.tsv`` is one line of RTL drawn at
random, with a one-line fault from a fixed list of operators and the checks that must catch it. The script copies the
tree, applies the fault to the copy and runs the row's checks there in order, so the product never carries a fault or
a switch for one. A test catches the fault when it fails. A build error or a run that passes its time limit is not a
catch, but a testbench's own cycle watchdog is. A row leaves the table only if it does not build or its line is gone,
and later draws only add rows.

A fault that survives gets a new test or a proof that it is equivalent. A check named ``equiv`` is such a proof on the
module of the row's file, and ``equiv:fl_a:fl_b`` names the modules to prove, for a fault in a package. The script
elaborates the original and the faulty copy with slang and Yosys, without their assertions, and the proof closes at
once when the two netlists are the same apart from source locations. Otherwise Yosys flattens both copies, matches
their nets by name with ``equiv_make`` and proves every match with ``equiv_simple`` and ``equiv_induct`` over two
steps. The proof assumes only that both copies start in the same state, whatever it is, so registers that reset leaves
unknown are covered. Undefined bits become free inputs, so a proof holds for every value they can take. The faulty copy
is read with slang's ``range-oob`` and ``index-oob`` errors turned off, because a read past the end of a vector is
legal SystemVerilog and returns X. A proof that leaves a net unproven, or runs past 30 minutes, leaves the row a
survivor.

A check named ``miter:NAME`` is a proof for a module that is equivalent only while its neighbors keep a rule. It runs
``make formal-miter-NAME`` in the faulty copy with ``MITER_GOLD`` set to the original file, and the row is proved when
every SymbiYosys task of the target passes. The miter, its assumptions and where the RTL asserts them are described in
the formal proofs chapter, under Load queue status miter.

``make mutants`` runs every row, the waived and known rows included, prints each outcome as the row ends and closes
with one count per outcome and the time taken. It runs ``MUTANT_JOBS`` rows side by side and starts the rows with the
longest checks first, by a rough cost per check in the script. Every top-level target costs as much as
``top-rand-alu``, because each builds the same top-level testbench, and that row took 2 min 37 s alone. Each row's
make gets two jobs, for the top-level build (``BUILD_JOBS_top``) as for every other, so a run compiles on at most
twice ``MUTANT_JOBS`` cores. Without that, the top-level build of a row took one job per core, as in ``make test``.

.. list-table:: Outcomes of a planted fault
   :header-rows: 1

   * - Outcome
     - Meaning
     - Fails ``make mutants``
   * - caught by test
     - a test of the row failed on the faulty copy
     - no
   * - proved equivalent
     - a proof of the row closed
     - no
   * - waived
     - nothing caught the fault, and the row carries a written waiver
     - no
   * - known survivor
     - nothing caught the fault, and the row's ``known`` reason stands on the known-issues list
     - no
   * - survivor
     - nothing caught the fault
     - yes
   * - does not build
     - the faulty copy does not build or elaborate, so the row must leave the table
     - yes
   * - cannot run
     - the original does not elaborate, the line is gone, a target is missing or a tool is not found
     - yes

At most two rows may carry a written waiver, and two do (rows 31 and 33). No row is a known survivor.

Rows 61 to 63 put back the faults of rows 20, 35 and 53, which had left the table while they survived or were proved
only by a check that CI stopped running when they left. Each keeps the first row's old and new text, on the line that
now does the same job. No fault was rewritten and no line redrawn. Row 31 gained an ``equiv`` check after its test,
row 46 a ``miter:lq-status`` check after its test, and row 19 is now proved by induction. It had been proved by
ABC's ``dsec``, which started both copies with every register at 0.

.. list-table:: Faults that survived their first tests
   :header-rows: 1

   * - Row
     - Unit
     - Fault
     - Outcome
   * - 15
     - ``fl_rob_pointers``
     - sets, whenever no allocation fires, the register that lets the dispatch assertion accept a dispatch after
       a dropped allocation
     - caught by ``test-rob``, whose directed case dispatches with no allocation and passes only if the dispatch
       assertion stops the run
   * - 19
     - ``fl_cluster``
     - widens the declaration of the issue register array past the entries used
     - proved by induction. The extra entries are written and never read.
   * - 31
     - ``fl_steer_bias``
     - selects a bit past the width of the rank counter as part of the rank index
     - waived. The copies differ when the undefined bit reads 1, because the index then leaves the array and the
       rank is not written, and the proof fails.
   * - 33
     - ``fl_decode_crack``
     - widens a generate bound so that one lane of each compaction stage reads past the end of its array
     - waived. The copies differ when the undefined read returns 1, because the lane then takes a micro-op from past
       the array. In ``make mutants MUTANT_ROWS="19 31 33 61 62 63" MUTANT_JOBS=3`` the proof had left 155 of the
       compaction network's valid bits unproven and was still running after 8 minutes, so the row runs its test
       only.
   * - 46
     - ``fl_lq_status``
     - sets the replay-sent flag of a new entry
     - proved by ``make formal-miter-lq-status``. The flag is read only with the entry's sent flag, which a load's
       send sets while it writes the flag, and an LR's dispatch sets on an entry that is never marked before the
       entry is allocated again.
   * - 61 (first row 20)
     - ``fl_rob_dispatch``, ``fl_rob_payload``, ``fl_rob_status``
     - widens the row slice of a ROB base pointer in ``rob_bank_row``, whose argument width cuts it back
     - proved, each module elaborates to the same netlist
   * - 62 (first row 35)
     - ``fl_rename_group``
     - widens the declaration of the writer ranks past the slots used
     - proved by induction
   * - 63 (first row 53)
     - ``fl_sq``
     - widens the slice of the loop index that names a drain offer's slot, which the slot's width cuts back
     - proved, the same netlist
   * - 75
     - ``fl_regfile_slice``
     - lets a read index one past the last row read past the array
     - caught by ``test-cluster`` once the subset test read indexes past the last row, which must read zero
   * - 78
     - ``fl_lq_status``
     - keeps a load that lost its forwarded bytes marked as passed until it searches again
     - caught by ``test-lsu`` once ``lsu_lost_forward_check`` was added for it. Before, the fault only added
       replays, which no test counted.

Row 22 widened the free list's run of window and next slots, from which picked entries were shifted out. The free
list now reads its window from the ring at the head, and no such run is left, so the row stays out. Rows 6, 8, 10,
11, 16, 45, 49 and 55 left because their lines were gone, after their tests had caught them. Row 55's line moved
into the LQ's record of the previous cycle's responses with new text, and rows 77 and 78 were drawn in that module
when it changed. Row 63 left after its proof, when the SQ drain stopped packing its offers into registers. The line
that named an offer's slot for the next cycle is gone, and the packing now runs on the registered slots.

Row 64 was placed by hand, not drawn, to target the read half of the second invariant. It makes read lane 3 of
every cluster take its own subset's value whatever the operand's subset, and its test is ``top-rand-alu``. On a
copy with the fault, ``rand_alu_1`` and ``rand_alu_2`` stopped at the operand read check within the first 31
cycles, the first at cluster 0 taking its own subset's value for a source in subset 2.

.. list-table:: Planted-fault runs
   :header-rows: 1

   * - Run
     - Result
     - Time
   * - ``make mutants MUTANT_ROWS="19 31 33 61 62 63" MUTANT_JOBS=3``, stopped while row 33's proof was still
       running after more than 8 minutes
     - rows 19, 61, 62 and 63 proved, row 31 waived after its test passed and its proof left 423 nets unproven
     - not complete
   * - ``make mutants JOBS=2 MUTANT_JOBS=3``, every row
     - 45 caught by test, 4 proved equivalent (19, 61, 62, 63), 2 waived (31, 33), 1 known survivor (46), no survivor,
       no row that does not build and no row that cannot run, so the run passed
     - 20 min 9 s
   * - ``make mutants JOBS=2 MUTANT_JOBS=4`` in ``.ci/run`` on a clean clone, every row, beside ``make formal``
     - the same counts, so the run passed
     - 9 min 47 s on the idle machine, 14 min 47 s with synthesis and a layout run beside it
   * - ``make mutants MUTANT_ROWS="64" JOBS=2 MUTANT_JOBS=1``, added after the runs above
     - caught by ``top-rand-alu``
     - 3 min 28 s
   * - ``make mutants JOBS=2 MUTANT_JOBS=2`` on the six rows of ``fl_lsu_complete`` and ``fl_lq_order_mark``
       (65 to 70)
     - 6 caught by ``test-lsu``, so the run passed
     - 23 min 30 s
   * - ``make mutants MUTANT_ROWS="13 71 72 73 74" JOBS=2 MUTANT_JOBS=2``, the scheduler's rows after its own logic
       moved into ``fl_sched_dispatch`` and ``fl_sched_state``
     - 5 caught by ``test-sched``, so the run passed
     - 4 min 29 s
   * - ``make mutants MUTANT_JOBS=1`` on the two rows drawn for the register-file copy (75 and 76) after its rows
       moved to the high phase
     - 76 caught by test, 75 a survivor, because no test read past the last row
     - 5 min 46 s
   * - ``make mutants MUTANT_JOBS=2`` on rows 1, 19, 28, 34, 61, 75 and 76, the rows whose lines moved with that
       change and the two new rows, after the subset test began to read past the last row
     - 5 caught by test (1, 28, 34, 75, 76), 2 proved equivalent (19, 61), no survivor
     - 2 min 32 s
   * - ``make mutants JOBS=2 MUTANT_JOBS=2`` on rows 77 and 78, drawn when the LQ began recording responses a
       cycle late, before ``lsu_lost_forward_check`` was added
     - row 77 caught by test, row 78 a survivor, so the run failed
     - 10 min 55 s
   * - ``make mutants JOBS=2 MUTANT_JOBS=2`` on rows 77, 78, 44, 47 and 52, with ``lsu_lost_forward_check``, the
       new rows and the moved rows of ``fl_lq_status`` that a test catches
     - 5 caught by test, so the run passed
     - 9 min 51 s
   * - ``make mutants MUTANT_ROWS="64" MUTANT_JOBS=1``, after each row's top-level build was held to two jobs
     - caught by ``top-rand-alu``
     - 2 min 37 s
   * - ``make mutants MUTANT_ROWS=46 MUTANT_JOBS=1``, after the row gained ``miter:lq-status``
     - ``test-lsu`` passed, then proved equivalent by ``make formal-miter-lq-status`` at LQ_DEPTH 16 and 64, so the
       run passed
     - 2 min 8 s
   * - ``make mutants JOBS=2 MUTANT_JOBS=4`` in ``.ci/run`` on a clean clone, every row of the current table (row 63
       gone with its line, row 79 added)
     - 60 caught by test, 4 proved equivalent (19, 46, 61, 62), 2 waived (31, 33), no known survivor and no
       survivor, so the run passed
     - 12 min 33 s beside ``make formal``, two layout runs and a gate-level build

The whole run shared the 8-core machine with other builds, synthesis and a layout run at a load average of 16 to 24,
so its time is longer than in CI on an idle machine. Rows 64 to 78 were added after the two runs of every
row, and each was run under the id it had when it was drawn, before the tables of parallel changes were joined.

Gate-level runs
---------------

The gate-level runs take the netlist that synthesis writes and check it in two ways. ``make gate-sim`` builds the
top-level testbench under Verilator around the joined netlist of ``fl_backend`` and runs ``mem_ldst`` with the
stressed front end and cache (seed 1). The checker compares every committed PC, destination value and store with the
QEMU log of the program, as in the RTL runs. The mispredict probe, the event probe and the operand read check read
internal signals of the RTL and are left out.

``make gate-reset`` starts the same netlist from X in Icarus. The testbench holds every input idle, with no bundle,
no cache response and no interrupt, asserts the reset for 4 cycles and then requires all 34 control bits to be known
at each falling edge of the 64 idle cycles that follow. These bits are ``o_bundle_ready``, ``o_redirect_valid``, the
3 bits of ``o_redirect_kind``, the 4 cache and 4 DTLB request valids, the DTLB flush valid, and the valid bits of the
8 commit and 12 write trace ports. It also prints how many were unknown before the first edge, so that you can see
that the run did start from X.

Both runs take the function of each cell from the ASAP7 Liberty files (typical corner, RVT). Yosys reads them and
writes one model per cell into ``build/gate``, and ``dv/gate/inline_cells.py`` puts that function in place of every
cell instance of the netlist. Verilator gets a continuous assignment for each combinational cell and keeps the flops
and latches as instances of their models. Icarus gets a UDP instance for every cell. A flop's UDP takes its data on
each rising clock edge, including the edges from 0 to X and from X to 1, and holds on every other change. A latch
follows its data while its enable is 1 and holds while the enable is 0 or X, as the always block of its model does.
Every UDP starts at X. The clock gate has no function in the Liberty file, so ``dv/gate/asap7_clock_gate.v`` models it.
The netlist's attributes are dropped.

Verilator needs most of the memory limit just to read the whole inlined netlist, and in its hierarchical mode the
run of every block reads the whole netlist again. The script therefore also writes each of the 18 units below
``fl_backend`` to a file of its own, with the modules under it. Each unit is verilated alone into a library
(``--lib-create``), and the top-level build reads ``fl_backend`` itself and the libraries' wrappers. A unit is named
after its library, so the scheduler of cluster 0 (``fl_sched$c0`` in the netlist) becomes ``fl_sched_c0``. A unit
that is placed more than once, such as the register-file subset, is built once. The load-store unit, with its LQ and
SQ inside, is the largest build.

Each simulator process may use at most ``GATE_MEMORY_GB`` of address space, 8 by default. A run that reaches the
limit fails with an allocation error, which is reported as a failed build.

.. list-table:: Gate-level results
   :header-rows: 1

   * - Target
     - Netlist
     - Result
     - Time
     - Peak memory
   * - ``make -j 2 gate-sim JOBS=2``
     - ``fl_backend``, 1,808,671 cells
     - pass, 257 instructions retired in 1,502 cycles and 17,693 checks against the golden log
     - 21 min 45 s on the loaded machine, of which 20 min 15 s built the 18 unit libraries (``fl_lsu`` alone
       12 min 28 s)
     - 4.4 GB
   * - ``make gate-reset``
     - ``fl_backend``, 1,808,671 cells
     - pass, 21 of 34 control bits unknown before reset and all known in each of the 64 cycles after it
     - 2 min 16 s, of which the Icarus compile 87 s and the simulation 42 s
     - 4.9 GB
   * - ``make gate-reset-csr``
     - ``fl_csr``
     - pass, 16 control bits unknown before reset and known in each of the 64 cycles after it
     - under 1 s of compile and simulation
     - 0.2 GB
   * - ``make gate-csr JOBS=2``
     - ``fl_csr``
     - pass on three seeds
     - 85 s
     - 0.4 GB

The runs were made on a machine shared with other builds and layout runs.

Continuous integration
----------------------

``.ci/run`` installs ``gcc-riscv64-unknown-elf``, ``qemu-user`` and ``ccache`` from Debian, fails if one of the other
tools of the README's Use section is missing, and runs ``make -j N elab lint test coverage JOBS=2`` with one make job
per core.
It then runs ``make mutants`` with ``make -j 2 formal`` beside it. The time limits of the proofs leave room for a
full machine, because the longest proof took less than half of its limit at a load average of 34 to 41 (formal
chapter, Results). Because ``make test`` writes the coverage data as it runs, ``make coverage`` adds only the
merge and the report.

Every Verilator build, the reference model's included, takes its flags from one place, the ``verilate`` function of
the ``Makefile``. Every build keeps loops of more than four passes as loops, which gives a quarter of the C++ of
full unrolling and also runs faster. The kind of a build selects only its C++ optimization (``-O1`` for the unit
and top-level builds, none for the size sweeps). Verilator writes one C++ file per part of the model, and the
function compiles these files with a make that joins the job server of the calling make, so the compilers of all
builds share its job slots. The default top-level build is the exception. Every top-level test waits for it, so it
compiles with one job per core of its own. A make without ``-j`` compiles each of the other builds with ``JOBS``
jobs.

Each top-level test waits only for the build it runs on, so the long tests of the default build start while the
five sweep builds still compile. The default top-level build, the LSU tests and the rename tests start first, and
the top-level tests come ahead of the unit tests. Every test runs ``JOBS`` simulations side by side.

A planted-fault run passes ``STOP_AT_FAILURE=1``, so that ``test-lsu`` starts no more runs after the first one that
fails. One failing run is enough to catch the fault, and a fault that survives still runs every run.

``.ci/run`` on a clean clone of the current RTL with an empty HOME took 27 min 16 s on the 8-core machine while
two layout runs and a gate-level build shared it (load average 6 to 18), against the requirement's aim of half an
hour. ``make -j 8 elab lint test coverage JOBS=2`` ran its 147 test targets and took 14 min 39 s, with 98.6% of
lines and of branches and 42 of 42 cover points, and ``make mutants`` and ``make -j 2 formal`` then ran side by side
and both ended after 12 min 34 s. The mutants run gave 60 rows caught by test, 4 proved equivalent, 2 waived, no
known survivor and no survivor, of 66 rows. On the RTL before the last LSU changes, with nothing else
running, the same script took 22 min 28 s.
