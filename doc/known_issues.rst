Known issues
============

Each line is a failing test, a missed target or a feature not built yet, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Load-store unit not built
     - The load and store queues, the four memory pipes and the cache and DTLB ports are designed (load-store
       ordering chapter) but have no RTL yet. Loads, stores, AMOs, LR, SC and FENCE never complete.
   * - Branch recovery not built
     - Checkpoints, the oldest-first mispredict pick and the kill broadcast have no RTL yet. A mispredicted branch
       is reported by its branch unit and not recovered.
   * - CSR and trap unit not built
     - CSR accesses never complete, and a trap stops commit. Interrupts are ignored.
   * - Mispredict restart of 4 cycles
     - The requirement is 2 cycles from resolution to the first correct-path micro-op in rename. With decode and
       steering in front of rename and a front end that answers on the next cycle, the design gives 4. Not measured
       yet, because recovery is not built.
   * - ``make synth``, ``make pnr``, coverage, formal and mutant runs
     - Not run yet for the whole design.
