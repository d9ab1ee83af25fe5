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
     - every program against the QEMU log, and 522 directed privileged-mode checks

Top-level tests
---------------

The checker pairs each committed instruction with the last write of its physical register and compares the PC, the
destination and its value with the QEMU log of the same program and with the reference model. It also checks at the
ports that every destination register lies in the subset of the cluster that executed the instruction, that each
register-write port writes only its own cluster's subset, and that nothing moves during reset. A cycle watchdog
fails a run that stops committing.

The programs live in ``dv/tests/cases``. ``dv/tb/tb.mk`` lists the top-level targets, the parameter sweeps and the
tests that are expected to fail until the missing units exist.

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
     - not yet, because branch recovery is not built
   * - An interrupt on the cycle the oldest instruction faults
     - reference model directed checks only, because the CSR unit is not built
   * - An SC after a wrong-path store to its reservation
     - not yet, because the load-store unit is not built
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
