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
     - Verilator ``-Wall`` and slang on the shipped build, with the waivers of ``rtl/lint_waivers.vlt``
   * - ``make test``
     - every unit test, the reference model against QEMU, and every top-level test
   * - ``make elab``
     - Yosys reads the whole design and checks for latches outside the register file, loops, and undriven or
       multiply driven nets
   * - ``make mutants``
     - the planted faults of ``dv/mutants/mutants.tsv``, each on a copy of the tree against its test
   * - ``make formal``
     - the SymbiYosys proofs of the formal chapter and their wrappers under random stimulus, outside CI
   * - ``make model``
     - the Murphi models of the load-store chapter, outside CI
   * - ``make synth``
     - synthesis and timing of the steering unit with the OpenROAD flow, outside CI

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Main checks
   * - ``test-decode``
     - ``fl_decode``
     - every encoding against a table-driven decoder, illegal words, cracking, producer distances, queue handshake,
       flush and reset in mid-traffic
   * - ``test-steer``
     - ``fl_steer``
     - cluster legality against a register-comparing model, swap forms, group cut, writer counts, vectors and restore,
       all registers in one subset, two sources in one subset, the unbalance degree of two streams
   * - ``test-rename``
     - ``fl_rename``, ``fl_freelist``
     - every renamed field against a model, no register handed out twice, conservation per subset every cycle, sizes
       40, 41, 44, 88, 100 and 128, a group that waits for registers, flush and checkpoint restore
   * - ``test-rob``
     - ``fl_rob``
     - commit order and width, trace records, LQ and SQ release bits, traps, interrupts in place of the oldest entry
       and after a sent atomic or a WFI, replay and serializing redirects, FENCE held for the store drain, must-be-oldest
       entries, cracked instructions, kill and flush
   * - ``test-csr``
     - ``fl_csr``
     - every CSR read and its legality against a model of the privileged rules, writes with read-modify-write,
       traps with delegation and vectored interrupts, MRET and SRET, the interrupt choice, privilege outputs,
       translation context and DTLB flush, counters with mcountinhibit, flushed accesses
   * - ``test-sched``
     - ``fl_sched``, ``fl_wakeup``
     - cycle-exact select against a model, readiness timing for own and neighbor tags, lanes, multiplier and divider
       slots, must-be-oldest entries, kill, flush, depths 8, 28 and 32
   * - ``test-alu``
     - ``fl_alu``, ``fl_bru``
     - every operation in all swap and immediate forms against a reference computation, branch targets and
       mispredicts
   * - ``test-cluster``
     - ``fl_cluster``, ``fl_regfile_subset``
     - cycle-exact bypass timing within and across clusters, subset ownership of writes and reads, register-file
       write and read timing at sizes 40, 41 and 128
   * - ``test-muldiv``
     - ``fl_muldiv``
     - every multiply and divide against 128-bit arithmetic, slot alternation, divider busy and writeback slot,
       kill and flush, reset in mid-traffic
   * - ``refmodel-test``
     - reference model
     - every program against the QEMU log, and 537 directed privileged-mode checks
   * - ``refmodel-priv``
     - reference model
     - the recovery, privileged, interrupt and corner-case programs, user-mode ones against the QEMU log and
       machine-mode ones by their own checks

Top-level tests
---------------

The checker pairs each committed instruction with the last write of its physical register and compares the PC, the
destination and its value with the QEMU log of the same program and with the reference model. It also checks at the
ports that every destination register lies in the subset of the cluster that executed the instruction, that each
register-write port writes only its own cluster's subset, and that nothing moves during reset. A cycle watchdog
fails a run that stops committing.

The programs live in ``dv/tests/cases``. ``dv/tb/tb.mk`` lists the top-level targets, the parameter sweeps and the
tests that are expected to fail until the missing units exist.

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
fails a run that reaches its exit call with fewer than N chosen mispredicts.

A mispredict redirect while the model is on the correct path is an error, unless ``+fe_diverge_ok=1`` is given.
Programs that read mcycle or mip can branch differently in the block and in the model's copy, so their targets set
it, and the model then waits for the committed state as it does after a trap.

The checker compares the value that the block read from mcycle with the cycles that passed since the last read or
write, with 16 cycles of slack for the distance between the read and the commit. A read while mcountinhibit.CY is
set must return the previous value. For a read of mip or sip, the checker gives the model the line levels of the
last eight cycles that explain the value read.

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

In ``refmodel-priv`` the reference model plays the interrupt source itself, with one instruction for one cycle, and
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
       first, and two branches on one multiply result, also with two checkpoints and subset size 40
   * - ``top-br-jalr``
     - ``br_jalr.S``: calls through a jump table, computed jumps and returns, with wrong JALR targets
   * - ``top-br-ckpt``
     - ``br_ckpt.S``: 48 branches behind two divides, so rename waits for checkpoints, at 16 and at 2 checkpoints
   * - ``top-corner-pick``
     - ``corner_pick.S``: a mispredicted branch in the group of four writers that take a whole free-list window,
       at subset sizes 88, 40 and 41
   * - ``top-priv``
     - ``priv_trap.S``, ``priv_exc.S`` and ``priv_csr.S``: every exception that needs no memory access in M, S and
       U mode with and without delegation, MRET and SRET, illegal CSR accesses, WARL fields, satp modes, counter
       enables, minstret, mcycle and mcountinhibit
   * - ``top-irq``
     - ``irq_timer.S`` and ``irq_nested.S``: timer, software and external interrupts, masking by mstatus.MIE and
       mie, WFI, priority, vectored mode, and an external interrupt nested in the timer handler through MPIE
   * - ``top-corner-irq``
     - ``corner_irq_fault.S`` and ``corner_irq_wfi.S``: 64 rounds each, one cycle of delay apart
   * - ``top-corner-sc``
     - ``corner_sc_wrong_path.S`` against QEMU

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Where it is tested
   * - All 31 architectural registers mapped into one subset
     - ``test-steer`` and ``test-rename`` (directed, at subset size 40), ``one_subset.S`` at the top level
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
     - not written yet, because it needs the load-store unit
   * - An SC after a wrong-path store to its reservation
     - ``top-corner-sc``
   * - Subset sizes that are not multiples of 8
     - ``test-rename`` at 41, 44 and 100, and the top-level sweeps

Load-store cases waiting for the load-store unit
------------------------------------------------

These directed tests follow from the Murphi models and from the second review of the plan. Each is specified in the
load-store chapter and cannot run until the load-store unit exists.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``lsu_same_cycle_store_load``
     - an older store and a younger load to one address in the search stage in one cycle, the load hitting and
       missing
   * - ``lsu_reset_outstanding``
     - reset with misses outstanding, then a load in the first cycle after reset
   * - ``lsu_kill_late_response``
     - a missing wrong-path load killed, then correct-path loads, without a rename stall
   * - ``lsu_two_lane_tags``
     - two lanes accepted in one cycle get different tags
   * - ``lsu_load_load_retry`` and ``lsu_load_load_forward``
     - two loads of one address with a remote write between them, with a rejected lane and with forwarded bytes
   * - ``lsu_acquire_forward``
     - a load after an acquire AMO that could forward from an older store
   * - ``lsu_fence_forward``
     - a load after FENCE that could take all its bytes from the store queue
   * - ``lsu_store_then_spin``
     - one store followed by a spin loop of loads, the store reaching the cache within a bound
   * - ``lsu_drain_overlap``
     - two overlapping committed stores drained in order
   * - ``lsu_sfence_drain``
     - a page-table store, SFENCE.VMA and a load through the page
   * - ``lsu_lr_remote_write``
     - LR, a remote write to the reserved word, then SC, which must fail
