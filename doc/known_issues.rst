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
   * - Store drain width
     - The load-store ordering chapter lets the drain take every cache lane that no load uses. The SQ sends one
       committed store per cycle, in program order, so a burst of stores drains at one per cycle.
   * - Access fault of a committed store
     - A cache error on a store arrives after the store has committed, so no precise exception can be raised. The
       LSU frees the entry and drops the error, as the interface specification states.

Tests expected to fail or not written
-------------------------------------

No test is expected to fail at present. ``make test-known`` runs the ones listed in the make files' known-fail lists
and reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - The ROB's head closing in ``make test-lsu``
     - The LSU unit testbench holds ``i_head_closed`` low, so its ROB model never closes the head to an atomic. The
       rule is checked at the top level by ``make top-corner-irq-atomic``.
   * - ``lsu_sfence_drain``
     - Not written. SFENCE.VMA waits in the ROB for the LSU's drain and then flushes the DTLB from the CSR unit, so
       the test belongs at the top level with a DTLB model that returns the mappings the program writes, which the
       testbench does not have.
   * - Fetch access fault and load and store access faults at the top level
     - The front-end model injects only fetch page faults and the cache model's error response is not driven by any
       top-level test yet, so causes 1, 5 and 7 are covered by ``make test-lsu`` (load errors) and the reference
       model's directed checks only.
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
     - ``make test`` reports 89.1% for the IPC kernel (``make top-ipc``, ``make top-reset``), 87.5% to 100% for
       ``dyadic_same`` (default and every sweep size), and 100% for ``chain_cross``, ``swap_forms``,
       ``corner_pick`` (``make top-corner-pick``), ``mem_ldst``, ``mem_amo`` and ``mem_forward`` (in their own
       targets, ``make top-lsu-stress``, ``make top-reset-miss`` and ``make top-sweep-mem-s40d8``), ``c_mix`` under
       ``make top-mispredict``, and 90.9% for ``lsu_store_then_spin`` under ``make top-store-drain``. The chains and
       ``corner_pick`` are dependent sequences or fill one subset on purpose, so their sources fix the cluster and
       the bias cannot move them. The memory programs and ``c_mix`` are short directed programs of two to four
       groups of 128, mostly address chains from one base register. The IPC kernel issues runs of 25 operations that
       read one register, and each run has only three legal clusters, so a window of 128 cannot spread them evenly.
   * - Load rate at the top level
     - ``make top-load-rate`` measures 2.56 committed loads per cycle on independent all-hit loads, against the
       plan's 4. The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename
       to reuse, a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. In this run a load holds its entry for 22.5 cycles on average,
       and rename waits for LQ space in 64% of cycles while it never waits for ROB space, scheduler room or free
       registers. About 10% of the loads (1261 of 12800) are rejected for a bank conflict. The LSU sends a rejected
       load again only on a lane that no memory pipe uses, so it waits until the pipes run dry, and every younger
       load waits behind it to commit. Rename also allocates LQ entries for a whole group at once, so about six
       entries stand free on average while it waits. Steering single sources by load rank spreads these loads
       evenly over the clusters (unbalance 0%), and ``make top-load-rate`` still measures 2.56 with it, so the
       memory issue ports and the split over clusters are not the limit. Note that the figure counts cycles from
       the program's first commit, pipeline fill included, so a back end with no stall at all would still report
       slightly less than 4.00.
   * - Area split and full-design timing
     - The share of the register-file copies, wakeup comparators and bypass muxes, and the setup slack of the whole
       design at 384 MHz, are not recorded yet. ``make synth`` at default sizes with the hierarchy kept did not
       finish in 90 minutes on a loaded 8-core machine (about 3 GB, most of it in technology mapping, which runs once
       per module instance), and that run did not include the load-store unit, recovery or the CSR unit.
       ``make synth-unit`` times one unit in minutes. Of the units added since, only ``fl_recover`` has been timed
       (+766 ps). The load-store unit's longest paths are expected in the youngest-older-store search per byte over
       48 entries and in the LQ order checks, which compare eight addresses with every LQ entry in one cycle.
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
   * - Planted fault 31
     - Waived. It selects a bit beyond the declared width of the steering bias's rank counter. Simulation reads that
       bit as 0, so no test can see the fault, and eqy cannot prove it equivalent because the bit is undefined for
       synthesis.
   * - Planted faults 2, 15, 19, 33 and 46
     - They survive their tests and are listed in the fault table's ``known`` column, which ``make mutants`` reports
       without running. Faults 15 and 19 look equivalent on reading (a register only an assertion reads, and an
       array declaration widened past the entries used), but eqy did not prove them. Fault 46 sets the LQ's
       replay-sent flag at allocation, but the flag is read only after the load's completion, which rewrites it, so
       it also looks equivalent on reading and has not been given to eqy.
       Fault 33 lets one lane of the decode compaction network read past its end, which simulation reads as empty.
       Fault 2 fills one more free-list ring slot at reset, just past the tail, where nothing reads it before a
       release overwrites it.
