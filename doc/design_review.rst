Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each row is a
case that failed on the plan as written, worked through by hand. The fix is now part of the design, and the last
column names the test or run that covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An older store and a younger load to one address reach the search stage in one cycle on two clusters. Neither
       sees the other, so the load commits stale bytes.
     - critical
     - A store marks every younger load that has passed its own store-queue search, with or without data, and the
       search stages of the four pipes are compared with each other in the same cycle.
     - ``lsu_same_cycle_store_load_hit`` and ``lsu_same_cycle_store_load_miss`` in ``make test-lsu``, and the LSU
       pipeline model in ``make model``.
   * - A timer interrupt arrives after a head SC or AMO was sent to the cache. Taking the interrupt in its place
       applies the AMO twice or fails the SC. A woken WFI gets its own PC in mepc and sleeps again.
     - critical
     - A sent AMO, LR or SC and a woken WFI commit first, and the interrupt is taken at the next instruction.
     - ``make top-corner-irq`` (``corner_irq_wfi.S``) for the WFI and ``make top-corner-irq-atomic`` for the AMO and
       SC.
   * - Reset is asserted with a cache miss outstanding for tag 5. A new load after reset reuses tag 5 and gets the
       old response.
     - critical
     - The neighbors share the reset and abandon outstanding requests. An assertion flags a response whose tag has
       nothing outstanding.
     - ``make top-reset-miss`` and ``lsu_reset_outstanding`` in ``make test-lsu``, and the message model in
       ``make model``.
   * - With 44 or 100 registers per subset, eight releases at the ring's end reach banks 0 to 3 twice in one cycle.
     - critical
     - The ring has the subset size rounded up to a multiple of 8 slots.
     - ``make test-rename`` at sizes 40, 41, 44, 88, 100 and 128, with the bank assertion on.
   * - A wrong-path load misses for 40 cycles and is killed. Its LQ entry cannot be reused until the response, so
       rename stalls after every such mispredict.
     - major
     - Cache tags come from a pool of outstanding-request slots. A killed access frees its queue entry at once and
       its late response is dropped.
     - ``lsu_kill_late_response`` in ``make test-lsu``, ``make top-rand-mem-wrong-path``, and the message model in
       ``make model``.
   * - The mispredict figure was counted from a rename stage that is always flushed, so it could never be met as
       written.
     - critical
     - The free lists read their head windows from the ring at the start of R, so rename needs no separate pick
       stage. The figure is measured as written and the expected 4 cycles stand on the known-issues list.
     - ``make top-mispredict`` (rename state restored after 2 cycles, first correct-path micro-op renamed after 4).
       The rename unit test checks the restore in the kill cycle.
   * - Choosing the first legal cluster in a slot order couples the two cluster bits, and the in-group chain takes
       about 4.6 ns.
     - critical
     - Form and free bits are drawn per slot ahead of the group, and the two bits are chosen independently, as in
       the reference paper's random commutative policy.
     - Steering synthesis at 384 MHz (``make synth-steer``) and the IPC measurement (``make top-ipc``).
   * - A program stores to a watched address and spins. One committed store sits below half occupancy with nothing
       waiting on it, so it never drains.
     - critical
     - The drain takes every lane no load uses, and a store that has waited 16 cycles forces a lane.
     - ``lsu_store_then_spin`` in ``make test-lsu``, ``make top-store-drain``, and the LSU pipeline model in
       ``make model``.
   * - With flop-based register-file copies, the register file, wakeup comparators and bypass muxes are about 42%
       of cell area.
     - major
     - The register-file copy is a latch array with gated row enables and write data from flops.
     - Area split by module in ``make synth``, not measured yet (known issues).
   * - The register-file subset, ROB and LSU exceed what one layout run routes at default sizes.
     - major
     - The register-file copy, the ROB status and payload, the LQ and the SQ are separate modules, laid out one by
       one.
     - ``make pnr`` per unit, not run yet (known issues).
   * - A kernel of 3/4 ``addi`` from one loop-invariant register and 1/4 ``lui`` starves cluster 3 under a bias
       that looks only at scheduler occupancy.
     - major
     - The free-bit bias also uses the per-cluster counts steered in the current window of 128.
     - Unbalance degree reported by ``make test`` for every kernel.

A second review of the plan raised the cases below, also by hand.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A load after an ``amoswap.w.aq`` that takes a lock executes before the AMO and reads data that the lock
       was meant to protect.
     - critical
     - Memory micro-ops younger than an AMO, LR or SC with aq set wait before their store-queue search until it
       completes.
     - ``lsu_acquire_forward`` in ``make test-lsu``, and the LSU pipeline model in ``make model``.
   * - SFENCE.VMA neither waits for the page-table store to drain nor discards loads translated before it.
     - critical
     - SFENCE.VMA waits for every older store to be written, flushes the DTLB, discards everything younger and
       redirects to the next instruction.
     - ``lsu_sfence_drain`` in ``make top-sfence-drain``, and
       ``make top-sfence-remap``, where the DTLB model walks the page table that the program writes.
   * - Two loads of one address return values out of order when the younger runs first and another hart writes in
       between.
     - critical
     - When a load's address becomes known, it marks the oldest younger overlapping load that has already passed
       its search, as a store does.
     - ``lsu_load_load_retry`` and ``lsu_load_load_forward`` in ``make test-lsu``, and the LSU pipeline model in
       ``make model``.
   * - The owner of the LR/SC reservation was not stated, and a reservation held in the LSU misses remote writes.
     - major
     - The cache holds the reservation. LR and SC are cache operations and the SC response data gives success or
       failure.
     - ``lsu_lr_remote_write`` in ``make test-lsu``, and the LSU pipeline model in ``make model``, where a remote
       write clears the cache's reservation.
   * - A load after FENCE takes all its bytes from the store queue before the FENCE completes.
     - critical
     - Loads younger than a FENCE wait before their store-queue search until the FENCE completes.
     - ``lsu_fence_forward`` in ``make test-lsu``, and the LSU pipeline model in ``make model``.
