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
       top-sweep-mem-s40d8``). It reports 87.5% and 100% for ``dyadic_same`` (its own target and ``make
       top-sweep-s44``), 92.3% for ``corner_irq_fault`` under ``make top-corner-irq``, and 90.6% for ``jalr_1`` under
       ``make top-br-jalr``. The chains, ``swap_forms``, ``dyadic_same`` and ``corner_pick`` are dependent sequences
       or fill one subset on purpose, so their sources fix the cluster and the bias cannot move them. The memory,
       privileged and corner programs are short directed programs of three to thirteen groups of 128, mostly address
       chains from one base register or multiply chains ahead of a serializing instruction. ``br_jalr`` loops over a
       short body of jumps through a table whose address and index registers each allow only their read pair.
   * - Load rate at the top level
     - ``make top-load-rate`` measures 3.08 committed loads per cycle on independent all-hit loads, against the
       plan's 4. The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename
       to reuse, a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. Loads that the cache rejects for a bank conflict (595 of 12800
       requests in this run) still hold their entries longer, and every younger load waits behind them to commit,
       although the oldest rejected load now takes a lane ahead of younger pipe loads. Rename also allocates LQ
       entries for a whole group at once, so some entries stand free while it waits. Steering single sources by load
       rank spreads these loads evenly over the clusters (unbalance 0%), so the memory issue ports and the split
       over clusters are not the limit. Note that the figure counts cycles from the program's first commit,
       pipeline fill included, so a back end with no stall at all would still report slightly less than 4.00.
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
     - Each LQ order check is an instance of ``fl_lq_order``, and ``make synth-unit UNIT=fl_lq_order`` maps one in
       about 11 minutes on a loaded eight-core machine, to 13,333 cells with a setup slack of +564.8 ps at 384 MHz,
       its ports budgeted as the shipped SDC sets them. ``make synth-unit UNIT=fl_lq`` finished its netlist in about
       66 minutes on the same loaded machine, 21 of them mapping ``fl_lq`` itself. It gives 389,594 cells in all:
       eight ``fl_lq_order`` of 13,227 cells, ``fl_lq_data`` of 63,948, ``fl_lsu_ring`` of 1,519 and 218,311 in
       ``fl_lq`` itself. Only the order checks and the ring are within the 40,000 cells of a layout unit. ``fl_lq``
       still holds every entry field in flip-flops with up to eight write ports, and the field reads of its resend,
       retry, replay and four load-port picks. The address fields written by the pipes and the fields written at
       dispatch must move into modules of their own, or behind the RAM wrapper where one index is read per cycle,
       and the data array must be split or placed in macros, before the LQ can be laid out. Timed at the slow corner
       by the timing step of the same target, the whole LQ has a worst setup slack of +37.9 ps at 384 MHz, on the
       path from a pipe update through a store check's mark to ``o_sent_replay``. One memory pipe (``make synth-unit UNIT=fl_lsu_pipe``) meets timing.
   * - Store queue timing
     - With the one-store drain, ``make synth-unit UNIT=fl_sq`` gave 263,512 cells and +967 ps. With the current
       four-wide drain the same run did not finish within 50 minutes on the loaded machine (most of it in technology
       mapping of ``fl_sq``), so the drain's timing is not known.
   * - ``make pnr`` and the gate-level run
     - Not run. One layout run takes at most 40,000 cells. Rename is built from layout units of at most 24,167 cells
       (``make synth-unit UNIT=fl_rename`` lists them), and ``fl_rename`` itself holds no logic. Decode (122,479
       cells, ``make synth-unit UNIT=fl_decode``) has its queue in three slices of 31,434 cells and eight decoders of
       958, but its crack, compaction and distance logic (20,513 cells) is still in ``fl_decode`` beside those
       instances rather than in a module of its own. These units are above the limit (cell counts from ``make
       synth-unit``): the SQ (263,512 with the one-store drain), the ROB (247,757) and each of the four schedulers
       (94,597). In the ROB, the eight payload banks of ``fl_ram_1r1w`` are 175,328 cells (71%). Each bank holds 28
       rows of 143 bits, and the wrapper is still a flip-flop model that maps to no PDK macro, so each bank is 4,147
       flip-flops with its write enables and read multiplexer. In each scheduler, 84,460 cells lie outside the wakeup
       arrays and select, with 7,900 flip-flops for the 28 entries and the multiplexers that read them at issue. The
       SQ keeps its 48 entries in 15,333 flip-flops, and most of the rest is expected in its per-byte search for the
       youngest older store. These units need macros for their storage, a split or reduced sizes before layout. The
       LQ is not counted yet.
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
   * - Retry of a load waiting for store data
     - Clearing the retry that a store event sets for a load waiting on store data was not caught by ``make test-lsu``
       because its random runs never had a load waiting when a store event arrived. An AMO or SC issues only at the
       ROB head, after the older stores have committed, and is sent once they have drained, which leaves a younger
       load to its bytes a short window to wait in. A copy with the fault and a trace of each cleared wait ran seeds
       11 to 13 of the small build and saw none. The directed case
       ``lsu_wait_atomic_data`` now holds the AMO in the cache while an older store drains, so the load waits through
       a store event, and the fault leaves the load uncompleted at the ROB head in that case.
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
