Known issues
============

Each line is a rule not met, a failing or missing test, a missed target or a weakness, with its reason.

Rules not met
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Access fault of a committed store
     - A cache error on a store arrives after the store has committed, so no precise exception can be raised. The
       LSU frees the entry and drops the error, as the interface specification states.

Tests expected to fail or not written
-------------------------------------

``make test-known`` runs the tests listed in the make files' known-fail lists and reports them without failing, and
``make test-lsu-known`` does the same for the runs of the LSU unit test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - Two mispredicts on different clusters in one cycle
     - ``make top-br-nested`` provokes them, but which cycle they resolve in cannot be seen at the ports, so the
       top level does not prove that the case occurred. ``make test-recover`` drives it directly.

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mispredict restart of 4 cycles
     - The requirement is 2 cycles from resolution to the first correct-path micro-op in rename. ``make
       top-mispredict`` measures 4. Rename state is restored 2 cycles after the branch executes, but the first
       correct-path instruction still spends one cycle each in the redirect, decode and steering before rename.
   * - Unbalance above 85%
     - ``make test`` reports 100% for ``chain_cross`` (``make top-chain_cross``, ``make top-reset``), ``swap_forms``,
       ``corner_pick`` and the three runs of ``make top-corner-pick``, ``corner_irq_atomic``, ``corner_sc_wrong_path``,
       ``priv_csr`` (its own target and ``make top-priv``), ``priv_exc`` (``make top-priv``), and ``mem_ldst``,
       ``mem_amo`` and ``mem_forward`` (their own targets, ``make top-lsu-stress``, ``make top-reset-miss`` and ``make
       top-sweep-mem-s40d8``). The forwarding programs ``mem_fwd_merge``, ``mem_fwd_partial``, ``mem_split``,
       ``mem_sizes`` and ``mem_order`` report 100% in their own targets, ``make top-lsu-forward`` and ``make
       top-sweep-forward-s40d8``, except three runs at 66.7% (``mem_split`` with the all-hit cache and in the sweep,
       ``mem_order`` with eight banks). It reports 87.5% and 100% for ``dyadic_same`` (its own target and ``make
       top-sweep-s44``), 92.3% for ``corner_irq_fault`` under ``make top-corner-irq``, and 90.6% for ``jalr_1`` under
       ``make top-br-jalr``. The chains, ``swap_forms``, ``dyadic_same`` and ``corner_pick`` are dependent sequences
       or fill one subset on purpose, so their sources fix the cluster and the bias cannot move them. The memory,
       privileged and corner programs are short directed programs of three to nineteen groups of 128, mostly address
       chains from one base register or multiply chains ahead of a serializing instruction. ``br_jalr`` loops over a
       short body of jumps through a table whose address and index registers each allow only their read pair.
   * - Load rate at the top level
     - ``make top-load-rate`` measures 2.87 committed loads per cycle on independent all-hit loads, against the
       plan's 4. The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename
       to reuse, a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. When rename still took a group's LQ entries all at once, the
       run measured 2.56, a load held its entry for 22.5 cycles on average, and rename waited for LQ space in 64% of
       cycles with about six entries standing free, while it never waited for ROB space, scheduler room or free
       registers. About 10% of the loads (1261 of 12800) were rejected for a bank conflict. The LSU sends a rejected
       load again only on a lane that no memory pipe uses, so it waits until the pipes run dry, and every younger
       load waits behind it to commit. Rename now places the leading part of a group when the LQ or SQ lacks room
       for all of it, so no entry stands free while a load waits in rename. That run measured 2.50, and the drop from
       2.56 has not been traced. The rejected load that waits for an idle lane is not changed by partial placement.
       Steering single sources by load rank spreads these loads over the clusters (unbalance 7.8%, 2,928 to 3,607
       loads per cluster), so the memory issue ports and the split over clusters are not the limit. Note that the
       figure counts cycles from the program's first commit, pipeline fill included, so a back end with no stall at
       all would still report slightly less than 4.00.
   * - Replays behind stores with late data
     - ``make top-lsu-forward`` measures 1,218 replay redirects for the 2,476 instructions of ``mem_sizes`` with an
       all-hit cache, and 0.05 instructions per cycle. A store sends its address together with its data, and loads do
       not wait for older store addresses, so a younger load of the same bytes that ran before the store's data was
       ready is marked when the store executes. How the replays divide between this check and the load order check
       at acceptance has not been measured. The results are correct, but a program that stores a multiply result and
       reads it back soon after runs at the replay rate.
   * - CI time
     - The requirement aims at ten minutes for lint, test and elab. On a clean clone with an empty HOME on an 8-core
       machine with little else running, ``.ci/run`` took 17 min 10 s for ``make -j4 elab lint test JOBS=2``. Most of
       it is C++ compilation of the Verilator builds: six top-level configurations, two of the LSU testbench and 25
       unit builds, and every top-level test waits for all six top-level builds. ``make elab`` needs about 6.5 minutes
       of one core in Yosys.
   * - Area split and full-design timing
     - The share of the register-file copies, wakeup comparators and bypass muxes, and the setup slack of the whole
       design at 384 MHz, are not recorded yet because ``make synth`` has not finished. Before synthesis it merges
       instances that elaborate to the same module, so the eight register-file copies, the sixteen bypass networks, the
       eight ALUs and the other repeated units are each mapped once (253 modules instead of 1,018). At default sizes on
       a loaded 8-core machine the run then takes about 55 minutes and 5 GB to reach technology mapping. There the load
       queue (``fl_lq``) enters ABC as 588,882 generic gates and was still being mapped after 68 minutes, more than two
       hours into the run, with the SQ, rename, the ROB and the four schedulers (about 12 minutes each) still
       to come. That run then stopped without writing a netlist. The unit runs in the README give each unit's own slack.
   * - Load-store unit timing
     - The LQ has no cell count or slack yet, because it does not finish technology mapping in a unit run either.
       ``make synth-unit UNIT=fl_lsu`` was stopped after 66 minutes, the last 36 of them mapping the LQ. Its order
       checks compare eight footprints with all 64 entries in one cycle and each also reads the entry at four dynamic
       indices, which is where most of its gates are expected. One memory pipe (``make synth-unit UNIT=fl_lsu_pipe``)
       meets timing.
   * - Store queue timing
     - With the one-store drain, ``make synth-unit UNIT=fl_sq`` gave 263,512 cells and +967 ps. With the current
       four-wide drain the same run did not finish within 50 minutes on the loaded machine (most of it in technology
       mapping of ``fl_sq``), so the drain's timing is not known.
   * - Layouts not finished
     - ``make pnr`` has laid out two of its 14 units, the word decoder and the wakeup array, and both pass (figures
       in the README). The runs of the CSR unit and the free list (``make pnr-unit UNIT=fl_csr`` and
       ``UNIT=fl_freelist``) have no result yet, and the other ten units have not been run. A run of the
       4,040-cell wakeup array took 39 minutes on the loaded machine with two threads, and at most two runs go at
       once. The CSR unit's detailed route had 3,512 violations after its first pass, where the wakeup array had
       494.
   * - Gate-level run of the whole back end
     - ``make gate``, ``make gate-sim`` and ``make gate-reset`` have not been run, because ``make synth`` has not yet
       written the netlist of ``fl_backend``. The same flow has been run on the CSR unit's netlist only (``make
       gate-csr`` and ``make gate-reset-csr``, both passing), so the Verilator build of the top-level testbench on
       a netlist of the whole back end, its run time and its memory are not known. The mispredict probe that the
       testbench binds into ``fl_backend`` reads internal signals and is left out of the gate-level build.
   * - Units above the layout limit
     - One layout run takes at most 40,000 cells. Rename is built from layout units of at most 23,237 cells
       (``make synth-unit UNIT=fl_rename`` lists them), and ``fl_rename`` itself holds no logic. Decode (126,592
       cells, ``make synth-unit UNIT=fl_decode``) is built from three queue slices of at most 30,274 cells, the
       crack, compaction and distance logic in ``fl_decode_crack`` (27,746) and eight decoders of 956. That logic
       grew from 20,513 cells when it left ``fl_decode``, because the hierarchy is kept in synthesis and the fields
       that the queue does not store now leave the module. Outside its payload, the ROB (238,228 cells, ``make
       synth-unit UNIT=fl_rob``) is built from ``fl_rob_status`` (22,352), ``fl_rob_dispatch`` (10,643),
       ``fl_rob_commit`` (10,246) and ``fl_rob_exception`` (3,824), and ``fl_rob`` itself keeps 610 cells of
       pointers. The ROB payload keeps its banks in 32 RAM macros (``make synth-unit UNIT=fl_rob_payload``,
       20,081 cells). Each scheduler (60,275 cells) is built from layout units of at most 38,556 cells, its payload
       (``make synth-unit UNIT=fl_sched``). The SQ is above the limit (263,512 cells with the one-store drain). It
       keeps its 48 entries in 15,333 flip-flops, and most of the rest is expected in its per-byte search for the
       youngest older store. These units need macros for their storage, a split or reduced sizes before layout. The
       LQ is not counted yet.
   * - PC table read in RR
     - The path from the scheduler's payload read through the PC table (``fl_pc_table``) into the EX register of a
       cluster crosses three units, so no unit run times it whole. Each end meets timing in its own unit run, and the
       table adds a 16-to-1 multiplexer between them, but only ``make synth`` would time the path, and it has not
       finished.
   * - AUIPC checkpoints
     - AUIPC takes a checkpoint to own a PC table entry, so it ends its rename group, waits in R while every checkpoint
       is live and runs only on ALU 0. No kernel of ``make test`` loops on AUIPC, and its cost in IPC is not measured.
   * - RAM macro timing and behaviour
     - The ASAP7 register-file macros have one Liberty file for every corner, so the fast-corner timing of their
       pins is the same as the slow one. Their Liberty files give no function, so the hold of the read data while
       ``ren_in`` is low and the active-high write mask are the simulation models' rules, not the macros'. The ROB
       ties the read enable of its payload macros to ``rst_n``, and ``make synth-unit`` leaves those 32 ``ren_in``
       pins unconstrained because paths from reset are timed only after placement.
   * - Coverage
     - No coverage target exists yet. It joins CI once every unit runs at the top level.
   * - Formal proofs
     - ``make formal`` proves scheduler progress and the cache tag pool without bound, but register conservation in
       rename only to depth 4, because induction did not close. A fault in the release count shows only at depth 5,
       and ``make formal-rename-deep``, which runs the count check to depth 5, gave no answer within 8 minutes per
       task, so ``make formal`` does not reach that fault. The reorder buffer proof is bounded at depth 7 and runs at
       the full 224 entries, because ``fl_rob`` has no size parameter. Under the load of the shared machine
       ``make -j 2 formal`` takes about 19 minutes, against the 5 minutes planned (about 5.3 minutes of process time
       on two cores). The proofs read the RTL with its own assertions ignored, because ``read_slang`` does not take
       the ``|->`` and ``|=>`` forms that several units use.

Weaknesses found by review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Retry of a load waiting for store data
     - Clearing the retry that a store event sets for a load waiting on store data (the first ``retry_r[e] <= 1'b1``
       in ``fl_lq.sv``) is not caught by ``make test-lsu``. It was seen when a moved table row was applied to that
       line by mistake, and it is not a row of the fault table. Why the load still completes has not been found.
   * - Planted fault 31
     - Waived. It selects a bit beyond the declared width of the steering bias's rank counter. Simulation reads that
       bit as 0, so no test can see the fault, and eqy cannot prove it equivalent because the bit is undefined for
       synthesis.
   * - Planted faults 15, 19 and 46
     - They survive their tests and are listed in the fault table's ``known`` column, which ``make mutants`` reports
       without running. Faults 15 and 19 look equivalent on reading (a register only an assertion reads, and an
       array declaration widened past the entries used), but eqy did not close the proof on ``fl_cluster``, and
       on ``fl_rob`` its partition step alone ran for more than 18 minutes without ending. Fault 46 sets the LQ's
       replay-sent flag at allocation, but the flag is read only after the load's completion, which rewrites it, so
       it also looks equivalent on reading and has not been given to eqy.
