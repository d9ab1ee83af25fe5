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
   * - Cover points ``corner_sc_after_wrong_path_store`` and ``review_sfence_waits_for_drain``
     - No run of ``make test`` hits them. ``make coverage`` lists them in ``dv/coverage/known_misses.tsv`` with their
       reasons, reports them and does not fail on them. Whether the tests miss the cases or the points read the
       wrong ports has not been found.
   * - AMO or SC data part ahead of its SQ entry
     - Steering can cut a group between the data part and the address part of an AMO or SC. Rename places the data
       part only while the SQ has room for the entry that the address part takes next, so the data part never writes
       an older store's entry. If the address part then waits in R for other resources until the data part has
       executed, the data part writes an entry that is not allocated yet, and the allocation clears the entry's
       pending data part, so the data part would never complete. The SQ asserts that a data part writes only an
       allocated entry, and no run of ``make test`` has fired it, but no directed test builds the case.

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
     - ``make top-load-rate`` measures 2.89 committed loads per cycle on independent all-hit loads, against the
       plan's 4. With the oldest rejected load sent ahead of younger pipe loads and whole groups placed in rename,
       the same run measured 3.08, and with partial placement alone 2.50, so partial placement costs load rate in
       this kernel. Why has not been traced. One candidate is that the rest of a partly placed group is offered
       alone in the next cycle rather than with younger micro-ops. The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename
       to reuse, a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. Loads that the cache rejects for a bank conflict (595 of 12800
       requests in the 3.08 run) still hold their entries longer, and every younger load waits behind them to commit,
       although the oldest rejected load now takes a lane ahead of younger pipe loads. Rename places the leading
       part of a group when the LQ lacks room for all of it. Steering single sources by load
       rank spreads these loads evenly over the clusters (unbalance 0%), so the memory issue ports and the split
       over clusters are not the limit. Note that the figure counts cycles from the program's first commit,
       pipeline fill included, so a back end with no stall at all would still report slightly less than 4.00.
   * - Replays behind stores with late data
     - ``make top-lsu-forward`` measures 1,218 replay redirects for the 2,476 instructions of ``mem_sizes`` with an
       all-hit cache, and 0.05 instructions per cycle. A store sends its address together with its data, and loads do
       not wait for older store addresses, so a younger load of the same bytes that ran before the store's data was
       ready is marked when the store executes. How the replays divide between this check and the load order check
       at acceptance has not been measured. The results are correct, but a program that stores a multiply result and
       reads it back soon after runs at the replay rate.
   * - CI time
     - The requirement aims at half an hour for the six CI targets. On a clean clone with an empty HOME and no other
       large job on the 8-core machine, ``make -j 4 elab lint test coverage JOBS=2`` in ``.ci/run`` ran for 26 minutes
       and stopped at two formal-simulation targets whose file lists were out of date. After that fix, a second run
       that kept the first run's build folder passed the same step in 11 min 17 s, then ``make mutants`` (40 rows) in
       6 min 36 s and ``make formal`` in 6 min 39 s. A whole run on a clean clone is therefore expected near 40
       minutes, above the half-hour aim, but it was not measured in one piece. Most of the first step is C++
       compilation of the Verilator builds, all of which now carry coverage instrumentation.
   * - Area split and full-design timing
     - The share of the register-file copies, wakeup comparators and bypass muxes, and the setup slack of the whole
       design at 384 MHz, are not recorded yet because ``make synth`` has not finished. It was not run again after the
       LQ and SQ were rebuilt, so the figures below are from the last run. Before synthesis it merges
       instances that elaborate to the same module, so the eight register-file copies, the sixteen bypass networks, the
       eight ALUs and the other repeated units are each mapped once (253 modules instead of 1,018). At default sizes on
       a loaded 8-core machine the run then takes about 55 minutes and 5 GB to reach technology mapping. There the load
       queue (``fl_lq``) enters ABC as 588,882 generic gates and was still being mapped after 68 minutes, more than two
       hours into the run, with the SQ, rename, the ROB and the four schedulers (about 12 minutes each) still
       to come. That run then stopped without writing a netlist. The unit runs in the README give each unit's own slack.
   * - Load-store unit timing
     - The LQ is built from the modules of the load queue structure in the microarchitecture chapter, and the split
       has not yet been measured in its final shape. ``make synth-unit UNIT=fl_lq`` ran on an earlier cut of it, with
       the footprint in two 63-bit slices, the virtual address in four 16-bit slices, the data in four slices of two
       byte lanes and each order check in one piece. It wrote its netlist in 49 minutes on the loaded eight-core
       machine (66 before the split) and gave 378,936 cells: 26,127 in ``fl_lq_fields``, 17,689 in ``fl_lq_status``,
       2,602 in ``fl_lq_pick``, 1,498 in ``fl_lsu_ring``, 4,578 in the forwarded-lane slice, 13,174 per order check,
       17,626 per address slice, 16,024 per data slice, 40,230 per footprint slice and 5,990 in ``fl_lq`` itself.
       The first five are unchanged since. The footprint slice was above the 40,000 cells of a layout unit, and ABC
       spent about 15 of the 49 minutes on the order check, so the footprint is now cut into six slices of 21 bits, the
       address and the data into eight byte slices, and each order check into four 16-entry compare slices that are
       mapped once. Their cell counts are not known yet, because the run of the whole LSU below had not ended. The
       earlier run was stopped before its timing step, so the LQ's setup slack after the split is not known either. Before the
       split it was +37.9 ps at 384 MHz on the path from a pipe update through a store check's mark to
       ``o_sent_replay``. One memory pipe (``make synth-unit UNIT=fl_lsu_pipe``) meets timing.
   * - Store queue timing and the whole LSU
     - ``make synth-unit UNIT=fl_sq`` finishes in 23 minutes on the loaded machine with two threads: 303,767 cells
       with the four-wide drain and +54.7 ps at 384 MHz on the slow corner before placement, on the path from the
       drain pointer through the window reads and the overlap check to ``o_drain``. ``make synth-unit UNIT=fl_lsu
       SYNTH_THREADS=4`` was started on the final LQ while the machine ran at a load average of 30 to 45. Its generic
       synthesis took 29 minutes before technology mapping began. ABC then mapped the LQ's modules in 39 minutes,
       most of them in ``fl_lq_fields`` (13), ``fl_lq_status`` (7), one footprint slice (6), one address slice (3),
       ``fl_lq`` itself (3) and one data slice (3). An order check and its compare slice took under a minute
       each, where the undivided check had taken about 15. The rest of the LSU was still being mapped when this was
       written, so the run had not ended. The LSU's time against the 30-minute aim, its cell count and its setup
       slack are therefore not known, and the paths between the LQ, the SQ and the pipes are not timed. On this
       loaded machine the generic synthesis alone is near the aim, so the aim needs either a quieter machine or a
       smaller LSU netlist.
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
       pointers. With its payload banks in 32 RAM macros, ``make synth-unit UNIT=fl_rob`` gives 69,595 cells for the
       whole ROB, 22,025 of them in ``fl_rob_payload``, so every ROB layout unit is under the limit. Each scheduler
       (60,275 cells) is built from layout units of at most 38,556 cells, its payload (``make synth-unit
       UNIT=fl_sched``). The SQ is built from layout units of at most 31,608 cells (``make synth-unit UNIT=fl_sq``).
       The LQ's modules that have been measured are under the limit (see the load-store unit timing), but its
       narrower footprint, address, data and order-check slices have not been synthesized yet. No LQ or SQ field
       sits behind the RAM wrapper, because each is read at several indices in the cycle of its pick, and the LQ's
       footprint and the SQ's addresses are also read at every entry by the order checks and searches.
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
     - Clearing the retry that a store event sets for a load waiting on store data was not caught by ``make test-lsu``
       because its random runs never had a load waiting when a store event arrived. An AMO or SC issues only at the
       ROB head, after the older stores have committed, and is sent once they have drained, which leaves a younger
       load to its bytes a short window to wait in. A copy with the fault and a trace of each cleared wait ran seeds
       11 to 13 of the small build and saw none. The directed case
       ``lsu_wait_atomic_data`` now holds the AMO in the cache while an older store drains, so the load waits through
       a store event, and the fault leaves the load uncompleted at the ROB head in that case.
   * - Planted faults 31 and 33
     - Waived, the two waivers that the fault rules allow. Fault 31 selects a bit beyond the declared width of the
       steering bias's rank counter, and fault 33 widens a generate bound so that one lane of decode's compaction
       network reads past the end of its array. Simulation reads the missing bits as 0, so no test can see either
       fault. slang rejects both reads when it elaborates, which is a build failure rather than a kill, and eqy
       cannot prove them equivalent because the bits are undefined for synthesis.
   * - Planted faults 15, 19, 46 and 53
     - They survive their tests and are listed in the fault table's ``known`` column, which ``make mutants`` reports
       without running. Faults 15 and 19 look equivalent on reading (a register only an assertion reads, and an
       array declaration widened past the entries used), but eqy did not close the proof on ``fl_cluster``, and
       on ``fl_rob`` its partition step alone ran for more than 18 minutes without ending. Fault 46 sets the LQ's
       replay-sent flag at allocation, but the flag is read only after the load's completion, which rewrites it, so
       it also looks equivalent on reading and has not been given to eqy. Fault 53, drawn from the rebuilt SQ, widens
       the slice of an integer loop index below four whose result is cut back to the same two bits, so it looks
       equivalent on reading and has not been given to eqy either.
