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
     - ``lsu_store_then_spin`` in ``make test-lsu``, ``make top-drain-loads``, and the LSU pipeline model in
       ``make model``.
   * - With flop-based register-file copies, the register file, wakeup comparators and bypass muxes are about 42%
       of cell area.
     - major
     - The register-file copy is a latch array with gated row enables and write data from flops.
     - Area split by module of the whole back end in ``make synth`` (``synth-area``).
   * - The register-file subset, ROB and LSU exceed what one layout run routes at default sizes.
     - major
     - The register-file copy's bit slices, the ROB status and payload, the LQ and the SQ are separate modules, laid
       out one by one.
     - ``make pnr`` per unit, outside CI. Most units have not been laid out yet (known issues).
   * - A kernel of 3/4 ``addi`` from one loop-invariant register and 1/4 ``lui`` starves cluster 3 under a bias
       that looks only at scheduler occupancy.
     - major
     - The free-bit bias also uses the per-cluster counts steered in the current window of 128.
     - Unbalance degree of that kernel in ``make top-unbalance``, and of every kernel in ``make test``.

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

A third review covered the PC table with AUIPC checkpoints, partial group placement for the LQ and SQ, the split of
the ROB with its payload in RAM macros, and the load-store ordering chapter. The fix column below was then checked
against the RTL, which already handled three of the four cases, and the fourth was fixed afterwards. The last column
names the test that covers each case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The SQ is full of committed stores that the cache has not yet taken. A group holds ``add``, then the data
       part and the address part of an ``amoadd.d``. Rename places up to the first store that does not fit, so the
       ``add`` and the data part go and the address part is held. The data part records the SQ tail, which is the
       SQ head and holds the oldest committed store. When the data part executes, it writes its rs2 value into that
       store, and the store drains with the AMO operand. A group cut between the two parts (the data part in slot
       7) reaches the same state without partial placement.
     - critical
     - Fixed. Rename places a data part only while the SQ has room for the entry that its address part takes
       next, so the data part never names an older store's entry. Steering keeps a data part only in the first
       three slots of a group, where its address part always follows, so the two are placed in the same cycle and
       the address part never waits in R while its data part executes.
     - ``make test-steer`` with data parts in the last and the middle slots, some ahead of address parts that would
       be the fifth micro-op of a cluster. Steering and rename assert that a data part never leaves its address part's group, and the
       SQ asserts that a data part writes only an allocated AMO or SC entry, in every LSU and top-level run.
       ``make top-amo-cut`` places AMOs and SCs where a cut would fall between the two parts.
   * - ``NUM_CHECKPOINTS`` is 2. An AUIPC takes checkpoint 0 and a later branch takes checkpoint 1, whose saved
       mask is {0}. Both execute in cycle t on two clusters, the AUIPC as correctly predicted and the branch as a
       mispredict. In t+1 the AUIPC clear frees checkpoint 0, and at the end of the same cycle the live mask is
       loaded from the branch's checkpoint, which sets bit 0 again. Checkpoint 0 has no owner and is never cleared.
       Repeating this with checkpoint 1 leaves none free, and the next branch waits in R forever. The same leak
       occurs when the AUIPC clears a few cycles before the branch resolves, because nothing removes cleared bits
       from the masks that ``fl_ckpt`` has saved.
     - critical
     - Already in the RTL. ``fl_ckpt`` removes every clear from its saved masks, and rename removes the clears of
       the kill cycle from the restored mask.
     - The assertions of ``fl_rename_group`` on cleared and restored masks, in every top-level run, and ``make
       top-ckpt-clear-kill``, where AUIPCs and correct branches clear their checkpoints in the cycle of a younger
       mispredict and in the cycles before it, at 16 and at 2 checkpoints.
   * - A wrong-path load at ROB entry 45 takes a DTLB page fault and completes, so ``fl_rob_exception`` keeps entry
       45 with cause 13. The branch at entry 40 mispredicts, and the kill moves the tail to 41, which alone is said
       to remove the younger entries. On the correct path a store at entry 47 faults with cause 15. The kept record
       is older by age, so the new fault is not kept, and the trap at entry 47 writes cause 13 and the wrong-path
       address to mcause and mtval. A record left by a trap survives the flush in the same way.
     - critical
     - Already in the RTL. ``fl_rob_exception`` drops its record, this cycle's completions included, when a kill
       removes its entry, and a flush clears it.
     - ``make top-killed-fault``, where a wrong-path load or store takes its page fault before the kill and a
       younger correct-path store or load then faults, checked against the reference model.
   * - The head window of ``fl_rob_payload`` is read when the head moves and held otherwise, as the wrapper's hold
       between reads allows. The ROB drains, the head moves to entry 16 and the read returns the old contents of
       rows 16 to 23. Two cycles later DS writes entries 16 to 23 at an edge with no read, so the forwarding flops
       do not apply. Entry 16 commits with the held data and releases a stale previous mapping, which breaks
       register conservation, and its trace record has a stale PC. After reset the held output is unknown.
     - major
     - Already in the RTL. The ROB reads its payload window in every cycle out of reset, and the wrapper
       forwards a write at the read edge.
     - ``make top-br-nested``, where every run must see the ROB refilled one, two and three cycles after a drain at
       least 30 times each, as the testbench's event probe counts them, and every committed PC and value is checked.
       ``make test-rob`` and ``make test-ram`` reach the case in random traffic.

For the PC table, the cases that showed no further fault were the reuse of a checkpoint after a clear (the owner
reads in RR at t-1, the new owner writes in DS at t+3), a killed DS group writing its entry, the flush, the PC users
other than ALU 0 (trace, mepc, mtval and the replay and serialize redirects all read the ROB payload), a second
PC-needing micro-op in one group, 16 live checkpoints with an AUIPC waiting (every owner is older and still
resolves) and the rate of two checkpoints per six cycles at a count of 2. For partial placement, the exact-count pick
and the recount of the held writers, a kill or flush in the placement cycle and the cycle after it, a branch in the
held part, producer distances after the move to slot 0, the steering vectors and the ROB allocation showed no fault
beyond the AMO and SC row. For the ROB macros, a read and write of one row at one edge, the group dropped in DS and
reads after reset with an empty ROB showed no fault beyond the hold row. The load-store chapter in this tree searches
by byte with the youngest older store per byte rather than by doubleword, and a split load with bytes from a store
and from the cache, an older store address known late, and a rejected request that keeps its forwarded bytes
showed no fault.

A fourth review covered the tag slot's recorded destination and fault flag and the LQ's registered retry pick, with
the load-store chapters of the plan only. It reported the two cases below, both from the plan's wording that the
tag pool read the fault flag "ahead of the response". The RTL was then read for both. The tag pool reads the flag in
the response's own cycle, from the slot as it stands then and the LQ's registered flag, so neither case fails, and
the plan now says when the flag is read.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Tag 0 last served a load in LQ entry 9, and entry 9 now holds load Q, which took a DTLB page fault and waits
       to trap. An older load M is taken on tag 0 in cycle t and the cache answers in t+1. If the flag were read in
       t, the slot would still name entry 9, M's answer would be dropped as that of a faulted load, M would never
       complete and Q would never trap.
     - critical
     - Already in the RTL. The flag is read in t+1, when the slot names M's entry.
     - ``lsu_tag_reuse_fault`` in ``make test-lsu`` builds the case with M in entry 8 and requires tag 0 for the
       load of entry 9 and for M with no other use between, the answer in t+1, M's value and a single request, and
       cause 13 and one trap for Q. ``make top-lsu-retry-fault`` covers page faults found on a second lookup.
   * - A split load that forwarded nothing has both parts taken. The second part is answered with an error in t and
       the first part in t+1. If the flag for the first answer were read in t, the first part would take a result
       buffer entry that waits for a second part that never comes, and four such loads of one cluster would fill
       its buffer.
     - major
     - Already in the RTL. The error sets the fault flag at the end of t, and the answer in t+1 reads it then.
     - ``lsu_resp_second_next`` in ``make test-lsu`` answers either part of a split load with an error a cycle
       ahead of the other part and requires a load access fault (cause 5) and no wakeup tag. ``make top-fault-split``
       runs split loads with access faults at the top level.

A fifth review took two later changes with the plan only: register-file rows that open in the high phase from write
destinations sent a cycle ahead of the data, and the LQ's record of a cache response in the cycle after it. It read
the plan and the list of tests, not the RTL or the testbench, and ran nothing. Each table lists the cases worked
cycle by cycle whose outcome a test should show, with the test that covers each where one exists.

The register-file change showed no fault. Below, a result's destination goes out in cycle p and its row is written in
p+1, and a mispredicted branch executes in t and kills in t+1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - An ALU micro-op is in EX in the cycle of a kill or flush that removes it. Its destination still goes out,
       and its row opens in the next cycle and takes zero.
     - not failing
     - None needed. The register was allocated after the killing branch and returns to its free list with the kill,
       and every micro-op that reads it is younger and removed by the same kill.
     - ``make test-cluster``, which cancels one write in eight after its destination.
   * - A younger micro-op on another cluster executes in t beside the mispredicted branch, so the kill comes in the
       cycle of its write. The row takes the real value.
     - not failing
     - None needed. The value lands on a freed register, as it did before the change.
     - ``make top-br-kill-write`` (``br_kill_write.S``), whose every run must count 1,000 such writes on clusters
       that resolved no mispredict and 1,000 of their registers written again within 16 cycles (Internal cases in
       the verification plan). The top-level checker fails any write to a register that a commit still holds, here
       and in every other run with mispredicts (``make top-br-rand``).
   * - A multiply is killed while its product is in the multiplier's last stage, and a quotient leaves the divider
       in the cycle of its kill.
     - not failing
     - None needed. Both send their destination and write zero, like an ALU result. A divide takes the ALU 1 slot
       of a killed multiply only when the kill came before that slot, so that multiply sends no destination, and
       the ALU 1 micro-op in EX, a product and a quotient never meet in one cycle.
     - ``make test-muldiv`` (result destinations before the kill of their cycle) and the multiplier and divider
       slots of ``make test-sched``.
   * - The LSU sends a load value in the cycle of the kill or flush that removes the load, as its port rules
       allow.
     - not failing
     - None needed. The cluster does not filter load values, so the row takes the value on a freed register.
     - ``make top-lsu-kill-near`` and ``make top-lsu-kill-flush``, which require load-port writes within a cycle of
       a redirect and fail a write to a register that a commit holds.
   * - A register freed by the kill in t+1 is allocated again at once, and two destinations of one cycle would name
       its row.
     - not failing
     - None needed. Every stray write of the kill lands by t+2 (a killed result, a quotient leaving in t+1, a load
       value sent in t+1), because the divider stops a killed divide a cycle after the kill. A group renamed in
       t+2 writes no earlier than t+7, and the first correct-path group reaches rename in t+4. A flush restarts
       fetch, so its gap is no shorter.
     - ``make top-corner-pick`` (a mispredict in a group that takes a whole free-list window, with both paths
       writing the subset again) and ``make top-br-nested``, with the copy's assertion on two destinations of one
       row in every run.
   * - A dependent reads the row in p, in p+1 while the row is open, and after it.
     - not failing
     - None needed. A read in p or p+1 belongs to a dependent that executes in p+1 or p+2 and takes a bypass stage,
       the neighbor's through its copy of the second stage. From p+2 on the row has been closed since the middle of
       p+1. The load port and the multiplier keep these distances from their tags.
     - ``make test-cluster`` (cycle-exact bypass timing within and across clusters, and register-file write and read
       timing).
   * - Latch timing at 2,600 ps.
     - not failing
     - None needed. The enables are decoded from registered destinations over the whole of p and sampled by each
       row's gate in its low phase. The row opens at the rising edge of p+1 with the data launched from the result
       flops at that edge, and closes 1,300 ps later. The next data leaves the flops at 2,600 ps, so the close has
       half a cycle of hold margin, and a read of any other row starts at a rising edge.
     - No test in ``make test`` checks timing. ``make synth`` and ``make pnr`` check the copy outside CI.
   * - Reset is asserted while a destination is out. Its row opens at the first reset edge, and no destination is
       out in the first cycle after reset.
     - not failing
     - None needed. Register-file contents are not reset, and software writes a register before it reads it
       (interface specification, Reset).
     - ``make top-reset`` and ``make top-reset-miss``, and the reset in mid-traffic of ``make test-muldiv``.

The LQ's record showed no fault. Below, a load is answered in cycle r, and its record applies to the readers of r+1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - A kill or flush removes the load in r.
     - not failing
     - None needed. The arrival is kept or dropped as usual. The record then applies in r+1 to an entry that is no
       longer live, and the next allocation of that entry clears it.
     - ``lsu_resp_kill_same`` and ``lsu_resp_flush_same`` in ``make test-lsu``.
   * - A kill or flush removes the load in r+1.
     - not failing
     - None needed. The readers of r+1 see the record, and the kill or flush drops that cycle's retry pick and
       resend candidate.
     - ``lsu_resp_kill_next`` and ``lsu_resp_flush_next`` in ``make test-lsu``.
   * - The answer finds no room in r, with and without forwarded bytes, and another load of the cluster is answered
       in r+1.
     - not failing
     - None needed. In r+1 the resend pick sees ``sent`` cleared, or the retry pick sees ``passed`` cleared and the
       retry flag set, which is the cycle in which these picks saw the flags before the change.
     - ``lsu_resp_drop_same`` and ``lsu_resp_drop_next`` in ``make test-lsu``, and ``make top-lsu-drop``.
   * - The other half of a split load answers in r+1 after a kept half, a dropped half or an error in r, or both
       halves answer in r.
     - not failing
     - None needed. The tag pool's fault read and the last-part test take the record in r+1, so the half after an
       error takes no buffer entry and the load faults with cause 5, the half after a kept half finishes the load,
       and a dropped half alone is sent again. Halves answered together travel on the lower lane.
     - ``lsu_resp_second_same``, ``lsu_resp_second_next`` and ``lsu_error_split_tval`` in ``make test-lsu``.
   * - The answer's LQ entry is allocated in r or in r+1.
     - not failing
     - None needed. A live answer cannot meet this, because rename allocates nothing in a kill or flush cycle and
       a later answer to a killed load is dropped at its tag slot. A record whose entry is allocated in r is
       dropped, and an allocation in r+1 clears the entry over the record.
     - ``lsu_resp_kill_same`` and ``lsu_resp_kill_next``, whose wrong-path split load has its second half answered
       four cycles after the kill and whose later loads take the freed entries, and ``lsu_kill_late_response``, in
       ``make test-lsu``.
   * - The LQ's retry pick runs in r and in r+1.
     - not failing
     - None needed. A load with an answer outstanding has no retry flag, so the pick in r does not change. In r+1
       the pick sees the flag set by the record, leaves out the entry on offer and is dropped by a kill or flush of
       that cycle, so the load is offered in r+2, as before the change.
     - ``lsu_lost_forward_check`` in ``make test-lsu`` for a pass taken back, and ``make top-lsu-retry-kill``,
       which requires retry picks in kill and flush cycles.
   * - The cache answers in a+1 a request that it took in a, and the answer is dropped.
     - not failing
     - None needed. The accept record sets ``sent`` at the end of a+1 and the answer's record clears it in a+2, so
       the half is sent again. The resend pick leaves out the entry on offer and the entries taken in the previous
       cycle, so the half is never asked for twice at once.
     - ``lsu_resp_drop_after_accept`` in ``make test-lsu``.
   * - A store's search meets the load in r or in r+1, or an older load's order check runs in r+1.
     - not failing
     - None needed. A kept answer leaves the load passed, so it stays a candidate in either cycle. An answer
       dropped with forwarded bytes clears ``passed`` in r+1, so no check of r+1 marks the load, and its new search
       finds the store's address, which was written in T in r. A store in r still marks it, which costs only a
       replay, as before the change.
     - ``lsu_resp_store_mark_same`` and ``lsu_resp_store_mark_next`` in ``make test-lsu`` for a kept answer, and
       ``lsu_resp_drop_store_search`` for a dropped answer with a store in r or r+1 and an order check in r+1.
   * - An answer with an error arrives in the cycle in which its load is killed, and the entry later goes to
       another load.
     - not failing
     - None needed. The record sets the fault flag of an entry that is no longer live, and the allocation clears it
       long before the new load's request takes a tag, so the tag pool never reads it for that load.
     - ``lsu_resp_error_kill_reuse`` in ``make test-lsu``.

A sixth review took two later changes: the store drain's offers packed in their own cycle from the window's
registers, and the multiply and divide pair's turns, request steering and result return moved into a leaf unit. It
read the plan, the microarchitecture description, the interface specification, the load-store ordering chapter, the
verification plan and the commit messages with their document changes. It did not read the RTL, the testbench or the
formal wrappers, and ran nothing. Each table lists the cases worked cycle by cycle whose outcome a test should show,
with the test that covers each where one exists.

The drain change showed no fault in the offers, their order or the effect of the accepts. The interface
specification still calls the drain request a registered offer, which the first row corrects. Below, the window
(``slot_r``) and the slots that offer (``slot_offer_r``) are registered at the end of cycle t-1, the offers are
packed from them and placed on the lanes in t, and the lanes' accepts of t apply at the end of t.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - The interface specification (Data cache port) says that every lane candidate except a pipe load comes from a
       register, and gives the drain's source as a registered offer built in the cycle before. The drain request now
       passes the SQ's packing in t on its way from ``slot_r`` and ``slot_offer_r`` to the lane arbitration, so
       both statements are untrue as written. The rules that a cache model relies on still hold. The packing reads
       only registers, so ``i_dc_req_ready`` reaches no output in its cycle and a model may still compute ready from
       the requests of that cycle. The packing also ends well before the pipe loads' requests, which follow the
       SQ's forwarding answer and decide which lanes are left to the drain.
     - minor
     - Name the drain's packing beside the pipe load in the specification's sentence on lane candidates, and give
       the drain's source as the window and its offering slots, registered in the cycle before and packed oldest
       first in the cycle. The load-store chapter ("built a cycle ahead from registers") and the microarchitecture's
       "the offers for the next cycle are built in the current one" should say the same.
     - No directed case checks that ready reaches no output. The top-level cache model computes ready from the
       requests of the same cycle whenever it has banks (``+dc_banks``, 8 by default).
   * - The accepts of t now reach only the window, its offering slots and the forcing age, and the packing sits in
       front of the lane arbitration in t.
     - not failing
     - None needed in the design, because the packing reads registers at the start of t. The README's figure for
       the whole load-store unit (−86.5 ps, worst path inside the SQ) was measured before the change, and the
       change names only the slack it removed (−89.5 ps in ``make synth``), so the unit should be timed again.
     - No test in ``make test`` checks timing. After the change, ``make synth`` gives the drain's slot registers
       +136.1 ps and ``make synth-unit UNIT=fl_lsu SYNTH_THREADS=4`` gives the whole unit +57.4 ps, both outside CI.
   * - Slots 0 to 2 offer in t on lanes 1 to 3, and lane 2 rejects slot 1. Slots 0 and 2 close, slot 0 is dropped
       from the front and the drain pointer steps by one, and the old slot 2 stays in the window with no open half.
     - not failing
     - None needed. ``slot_offer_r`` is formed from the window with the accepts of t applied, so in t+1 the old slot
       1 offers and the taken store does not. The accepts are mapped back to slots through the packing of t, which
       reads the same registers as the offers. Slot 2 could be taken ahead of slot 1 only because the two share no
       byte.
     - ``lsu_drain_refill`` (one lane in turn rejects), ``lsu_drain_overlap_reject`` and ``lsu_drain_split_halves``
       (a younger store taken while an older one is rejected) in ``make test-lsu``, under the Drain window and Store
       offers checks. The deliberate drain faults that ignore lane 3's accept or close the slot of the lane's number
       both fail ``lsu_drain_refill``.
   * - Slots 0 and 1 are taken in t, and the window shifts by two and takes two sources from the reads at
       ``fill_r``. One of them overlaps the store taken from slot 0, and another is a store committed in t.
     - not failing
     - None needed. The offer bits of the new slots are formed in t against the open halves of the older slots
       after the accepts, so the overlapping store offers in t+1, after the older one was taken, and the cache
       performs the two in that order. The store committed in t is offered in t+1, as before the change.
     - ``lsu_drain_refill`` (44 stores taken four per cycle in consecutive cycles) and ``lsu_drain_width`` in
       ``make test-lsu``. The deliberate fault that refills only the slots empty at the start of the cycle fails
       three drain cases.
   * - Slot 0 offers in t and its lane rejects it. Slot 1 shares a byte with it and is held back, while slots 2 and
       3 share none.
     - not failing
     - None needed. Slot 0's half stays open after the accepts of t, so slot 1's offer bit stays clear for t+1 and
       the two never share a cycle. Slot 1 offers in the cycle after the one in which slot 0's last overlapping
       half is taken. Slots 2 and 3 may go in t.
     - ``lsu_drain_overlap``, ``lsu_drain_overlap_reject`` and ``lsu_drain_split_halves`` in ``make test-lsu``, and
       ``make top-lsu-drain-order``, whose runs need at least 100, 50 and 20 cycles with an older store rejected
       while a younger one of its bytes waits. The two hold-back faults fail ``lsu_drain_overlap_reject``.
   * - Slot 0 holds a split store. Its first half is offered and taken in t, and its second half is offered in t+1,
       rejected, and taken in t+2. A younger split store shares a byte only with that second half.
     - not failing
     - None needed. The packing takes the first open half of each slot from ``slot_r``, which already holds the
       accepts of the cycle before, so the second half goes in t+1 and the first is never offered again. Slot 0
       keeps an open half until t+2, so the window does not shift before then. The whole younger store is compared
       with each open half of the older one, so it waits until t+3.
     - ``lsu_drain_split_halves`` and ``lsu_drain_overlap_reject`` in ``make test-lsu``. The fault that takes the
       half from ``open[1]`` fails three drain cases.
   * - A mispredict kills, or a flush removes, younger stores to the bytes of committed stores that are on offer
       in t.
     - not failing
     - None needed. The window holds committed stores only, and a flush sets the SQ tail to the commit pointer, so
       neither reaches a slot, an offer bit or the packing. The offers and accepts of t stand.
     - ``lsu_drain_flush_fence`` in ``make test-lsu``.
   * - Reset is sampled low at the edge that ends t, with drain offers on the lanes in t, and the cache takes one
       of them.
     - not failing
     - None needed. The store is abandoned with every other outstanding request, as the interface specification's
       Reset section allows. Reset clears ``slot_offer_r``, so no drain request is valid from that edge on. This
       holds only if the packing takes its valid bits from ``slot_offer_r`` alone and not from slot fields that
       reset leaves alone, which the RTL should be checked for.
     - No directed case resets in a cycle with an untaken drain offer. ``lsu_reset_outstanding`` resets with a store
       outstanding, the random runs of ``make test-lsu`` draw resets, every top-level run fails any valid at the
       ports in the reset cycles after the first edge, and ``make gate-reset`` (outside CI) requires the four
       request valids to be known after reset.
   * - A FENCE reaches the ROB head in t with committed stores unwritten, the oldest of them passed over by loads.
       An SFENCE.VMA does the same.
     - not failing
     - None needed. The FENCE forces the oldest offer onto lane 3. The oldest offer is slot 0, which offers while
       the window holds a store, because a slot with no open half at the front is dropped, so the packing changes
       nothing here. SFENCE.VMA and FENCE.I are not in the list that forces a lane, but the barrier they raise at
       dispatch holds every younger load before its search and every older load has completed, so no load competes
       for a lane and the drain takes all four.
     - ``lsu_drain_flush_fence`` and ``lsu_fence_forward`` in ``make test-lsu``, ``make top-lsu-drain-order`` (a
       FENCE after the rounds), and ``make top-sfence-drain``, which requires 8 SFENCE.VMA per run that found stores
       unwritten. ``lsu_store_then_spin`` and ``make top-drain-loads`` cover the lane forced by age.

The move into ``fl_muldiv_route`` is structural by its commit messages and the microarchitecture's multiplier
section, and nothing in the documents changes a cycle. Each row below names what would change behaviour if the move
had added or lost a register or changed a reset value, which only a reading of the RTL can rule out.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Case
     - Severity
     - Fix
     - Test or run
   * - The turn count moves into the leaf. Another reset value, or a register where the turn leaves for the
       schedulers, would shift the pair's turns of three cycles against the cycles in which each scheduler selects
       multiplies, and a product could meet the other cluster's ALU 1 micro-op.
     - not failing
     - None needed if the count, its reset value and the turn output are unchanged and the schedulers and the
       multiplier read one count.
     - ``make test-muldiv`` (slot alternation, reset in mid-traffic), and every top-level program with multiplies,
       checked against the QEMU log.
   * - Each cluster's ALU 1 request goes to ``fl_mul`` or ``fl_div`` by class with its owner, and the other cluster
       takes the divider only in its own turn.
     - not failing
     - None needed if the steering stays between the bypass in EX and the registers at the shared unit's input,
       so the operands are still registered once.
     - ``make test-muldiv`` (every multiply and divide against 128-bit arithmetic, divider busy and writeback slot).
   * - The product and the quotient return on the owner's ALU 1 port, with the destination a cycle ahead, taken from
       the multiplier's last stage before the kill. A register at the leaf's output would move either by a cycle,
       and the register-file row would open in the wrong cycle.
     - not failing
     - None needed if the return stays without a register. Planted fault 79 swaps the owner of the product in the
       leaf.
     - ``make test-muldiv`` (result destinations before the kill of their cycle), against which fault 79 is listed,
       and the register-file copy's check that every write had its destination in the cycle before.
   * - A divide is killed. The divider registers the kill and stops a cycle after it, and a multiply killed after
       its select keeps its ALU 1 slot. A register on the kill's path through the leaf would let a quotient out a
       cycle after its kill.
     - not failing
     - None needed if the branch broadcast reaches the divider as before.
     - ``make test-muldiv`` (kill and flush).
   * - The new file must be in every source list.
     - not failing
     - None needed. ``rtl/fl_backend.f``, which lint, synthesis and the top-level and gate-level builds read, the
       multiplier unit test's sources, the coverage units and the layout units name it. No formal wrapper
       instantiates ``fl_muldiv``.
     - ``make lint``, ``make test-muldiv`` and ``make coverage``.
   * - The README still lists ``fl_muldiv`` among the parents with logic of their own, and gives its unit synthesis
       (33,799 cells, +493 ps) from a run before the move. The multiplier's coverage counts in the verification plan
       also predate it.
     - minor
     - List ``fl_muldiv`` with the parents that hold only connections, and give its cells, its slack and its
       coverage from new runs.
     - No test. ``make synth-unit UNIT=fl_muldiv`` outside CI, and ``make coverage``.
   * - The formal chapter's scheduler proof drives ``i_mul_slot`` toggling every cycle, while the microarchitecture
       gives turns of three cycles, which the leaf now counts. If the wrapper does what the chapter says, the proof
       covers a turn pattern that the block never makes. This predates the move, and the wrapper was not read.
     - minor
     - Drive the slot in the wrapper as the leaf counts it, or leave it free, and prove again, or correct the
       chapter if the wrapper already does so.
     - ``make formal`` (``fv_sched``).
