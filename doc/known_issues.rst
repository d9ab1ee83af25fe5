Known issues
============

Each line is a failing test, a missed target, a weakness or a feature not built yet, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Load-store unit
     - The load and store queues, the four memory pipes and the cache and DTLB ports are designed (load-store
       ordering chapter) but have no RTL yet. Loads, stores, AMOs, LR and SC never complete.
   * - Branch recovery
     - Checkpoints, the oldest-first mispredict pick and the kill broadcast have no RTL yet. A mispredicted branch
       is reported by its branch unit and not recovered. The recovery unit already turns redirects decided at
       commit into the flush and the redirect.
   * - Commit redirects
     - The top ties the ROB's replay and serializing redirect and the CSR unit's trap and xRET redirect to zero,
       because neither unit drives them yet. Until then no redirect decided at commit reaches the front end.
   * - CSR and trap unit
     - CSR accesses never complete, a trap stops commit, and interrupts are ignored.

Tests expected to fail
----------------------

``make test-known`` runs these and reports them without failing. Each needs a unit that is not built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top-mem_ldst``, ``top-mem_amo``, ``top-lsu-stress``, ``top-page-fault``, ``top-reset-miss``
     - need the load-store unit
   * - ``top-priv_trap``
     - needs the CSR and trap unit
   * - ``top-mispredict``
     - needs branch recovery
   * - The eleven directed load-store tests of the verification plan
     - need the load-store unit, so they are specified but not written
   * - Interrupt tests
     - need the CSR unit and a program with a handler, so none is written

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mispredict restart of 4 cycles
     - The requirement is 2 cycles from resolution to the first correct-path micro-op in rename. With decode and
       steering in front of rename and a front end that answers on the next cycle, the design gives 4. Not measured,
       because recovery is not built.
   * - Unbalance above 85%
     - ``make test`` reports 89.1% for the IPC kernel (``make top-ipc``), 93.8% for ``dyadic_same``, 100% for
       ``chain_cross`` and 100% for ``swap_forms``. The last three are dependent chains whose sources fix the
       cluster, so the bias cannot move them. The IPC kernel issues runs of 25 operations that read one register,
       and each run has only three legal clusters, so a window of 128 cannot spread them evenly.
   * - Area split and full-design timing
     - The share of the register-file copies, wakeup comparators and bypass muxes, and the setup slack of the whole
       design at 384 MHz, are not recorded yet. ``make synth`` at default sizes with the hierarchy kept needs more
       than 90 minutes and about 3 GB on a loaded 8-core machine, most of it in technology mapping, which runs once
       per module instance. ``make synth-unit`` times one unit in minutes.
   * - ``make pnr`` and the gate-level run
     - Not run. Rename (about 96,000 cells) is above the 40,000 cells that one layout run takes, so it needs a split
       or reduced sizes first. Decode has not been counted with its queue in banked storage.
   * - Coverage
     - No coverage target exists yet. It joins CI once every unit runs at the top level.
   * - Formal proofs
     - ``make formal`` proves scheduler progress without bound, but register conservation in rename only to depth 4,
       because induction did not close. A fault in the release count shows only at depth 6. The proofs read the RTL
       with its own assertions ignored, because ``read_slang`` does not take the ``|->`` and ``|=>`` forms that
       several units use. ``make formal`` is not part of CI yet.

Weaknesses found by review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Branch kill in rename and steering
     - Rename and steering have no branch broadcast input, so a kill in the cycle a group is renamed would lose the
       group. Recovery must add it, and must fill in the branch masks, before it drives the broadcast.
   * - Unused free-list window entries
     - A group holds at most four writers of one subset, so entries 4 to 7 of each free list's head window are never
       picked.
   * - Planted fault 31
     - Waived. It selects a bit beyond the declared width of the steering bias's rank counter. Simulation reads that
       bit as 0, so no test can see the fault, and eqy cannot prove it equivalent because the bit is undefined for
       synthesis.
   * - Planted faults 2, 15, 19, 33 and 35
     - They survive their tests and are listed in the fault table's ``known`` column, which ``make mutants`` reports
       without running. Faults 15, 19 and 35 look equivalent on reading (a register only an assertion reads, and two
       array declarations widened past the entries used), but eqy did not prove 15 and 19 and has not finished 35.
       Fault 33 lets one lane of the decode compaction network read past its end, which simulation reads as empty.
       Fault 2 fills one more free-list ring slot at reset, just past the tail, where nothing reads it before a
       release overwrites it.
