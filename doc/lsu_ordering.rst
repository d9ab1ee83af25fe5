Load-store ordering and replay
==============================

The load-store unit (``fl_lsu``) executes loads speculatively and out of
order, and keeps a single hart's view of memory correct by forwarding from the
store queue and by replaying loads that turn out to have read too early. Stores
write the data cache only after they commit, in program order for any one
byte. This chapter gives the rules that keep loads, stores, atomics and fences
in order, as they were settled by two Murphi models of the unit. You need them
to write the LSU, its reference model and its directed tests.

Cache port
----------

The data cache port has four request lanes and four response lanes. A request
is accepted on a cycle where its lane has valid and ready both high. A lane
whose ready is low (bank conflict or stall) has not taken the request, and the
LSU presents it again later from its LQ or SQ entry.

.. list-table:: Request lane fields
   :header-rows: 1

   * - Field
     - Contents
   * - ``op``
     - LOAD, STORE, AMO, LR or SC
   * - ``addr``
     - physical address
   * - ``size``, ``mask``
     - access size and byte mask
   * - ``data``
     - store, AMO or SC data
   * - ``amo_op``
     - AMO operation
   * - ``tag``
     - outstanding-request slot

Responses carry a tag and data and have no ready. The rules of the port are
these:

#. Every accepted request, stores included, gets exactly one response with its
   tag, after any number of cycles, in any order and on any response lane. A
   store's response means that its write has been performed.
#. A slot becomes busy on the cycle its request is accepted. A rejected request
   holds no slot. Requests accepted on several lanes in one cycle take
   different free slots.
#. A slot records the LQ or SQ entry it serves. A killed or flushed access
   frees its queue entry at once, and its slot is marked to drop the response.
   The slot is free again once that late response has arrived and been
   dropped.
#. A response frees its slot for the next cycle, not for the cycle in which it
   arrives.
#. The cache performs accepted requests to one address in acceptance order,
   lane 0 first within a cycle. A load takes its value when it is accepted.
#. The cache holds the LR/SC reservation. The SC response data is 0 on success
   and 1 on failure, and the LSU writes it to ``rd``.
#. The cache shares the back end's reset. A request outstanding when reset is
   asserted is abandoned and the cache returns nothing for it. A response whose
   tag has nothing outstanding is an error, and an assertion flags it.

Loads
-----

A load searches every older store in the SQ once its physical address is
known. The youngest older store that writes any byte of the load supplies
every byte of the load that it writes, and the other bytes come from the
cache, so a partial overlap with one store forwards instead of waiting. A
store whose cache write has been accepted no longer forwards, because the
cache already holds its bytes.

A load waits for the next SQ event and searches again in two cases:

* an older store writes a byte of the load that the youngest overlapping store
  does not write, so the bytes are covered only by several stores together,
* the youngest overlapping store is an AMO or SC, whose data is known only
  after the cache has performed it.

Every byte a load returns therefore comes from the youngest older store that
writes it, or from the cache when no store in the SQ writes it. A waiting load
has not passed its search, so no ordering check counts it. Each older store
that it waits for commits and drains without help from the load, and once it
has been accepted it no longer forwards, so the wait ends. The same rule
applies to the two halves of a split load, which are searched together and
take their forwarded bytes from one store.

Loads do not wait for older store addresses. A load has passed its search once
it holds forwarded bytes or has a cache request pending, accepted or answered.
The bytes that a load forwards travel with its first accepted cache request
and are written together with that request's response. A load whose request a
lane rejects therefore keeps its passed state only if it forwarded nothing,
and is then sent again from its LQ entry. A rejected load that forwarded bytes
searches again from the start. So does a load that forwards every byte when,
in the cycle after its search, responses take all four cache lanes or its
result buffer has no room. It counts as passed in that cycle.

A rejected load is sent again oldest first. It takes a lane that no pipe, atomic
or forced store uses, and otherwise the lane of a pipe load younger than itself,
which is then rejected in its place. Only older pipe loads, the atomic, a
forced store or a shortage of free tags can hold it back.

Replay
------

Two checks mark loads that may have read too early. Only the oldest candidate
is marked, because the flush discards every younger entry anyway.

#. When a store's address becomes known, it marks the oldest younger load to an
   overlapping byte that has passed its search, with or without data. Loads in
   the search stage of the other pipes in the same cycle are compared too. AMO
   and SC address parts do the same. This check ignores a kill or flush of the
   same cycle, both for the store and for the loads in the pipes. A removed
   store can then mark only a younger load, and a removed load has only younger
   loads behind it, and the same kill or flush removes all of them.
#. In the cycle after a load's or LR's cache request is accepted, it marks the
   oldest younger load to an overlapping byte that has passed its search,
   unless that load's first request was accepted in the same cycle. This keeps
   two loads to one byte from returning values out of order when another hart
   writes between them.

When a marked load reaches commit, the back end is flushed and the front end is
redirected to that load.

The second check runs one cycle after the acceptance because the LQ takes the
accepts from a register. It reads the LQ state from before its own cycle. The
younger loads that it must leave out and those that it must mark are these:

.. list-table:: Younger overlapping loads at a load check
   :header-rows: 1

   * - Younger load
     - Check
     - Reason
   * - first request accepted in the same cycle as the older load
     - left out
     - it read the same memory, and any bytes it forwarded were taken in that
       cycle too
   * - passes its search in the check's cycle
     - not seen
     - its request is accepted in that cycle or later, after the older load
   * - first request accepted in an earlier cycle
     - marked
     - it read before the older load
   * - forwarded every byte, so it sent no request
     - marked
     - the store it forwarded from can be written and overwritten before the
       older load performs
   * - split, with its other half accepted in an earlier cycle
     - marked
     - its first half read before the older load
   * - waiting for a lane, or resent and accepted in the check's cycle
     - marked
     - the LQ learns of an accept only a cycle later, so the mark replays a
       load that reads in order, which costs time but never a wrong value
   * - lost its forwarded bytes in the previous cycle
     - marked
     - it still counts as passed for one cycle before it searches again, and
       the mark likewise only replays it

A younger load whose first request is accepted in the cycle after the older
load's therefore performs after it and is never marked, unless it was resent.
A load that forwards bytes always has its first request accepted in the cycle
of its search, or it searches again, so forwarded bytes are never older than
that first request.

Each check compares one key with every LQ entry. A key is the first doubleword
of the access and the byte lanes of both halves, and the second doubleword of a
split access is taken to be the next one in the same page. Two keys overlap
when they name the same doubleword and share a byte in either half, or when one
starts one doubleword after the other and its first half shares a byte with
the other's second half. The half of an access that lies in the next page is
compared by its page offset alone, so it can be marked by an access to the same
offset of any page. Such a mark replays the load needlessly but never misses an
overlap. The candidates of a check are the live loads at or after its position
in the LQ, and the oldest of them is found by searching from the LQ head.

A single hart needs the second check because the cache port lets another agent
write memory. The specification allows a store from another agent to clear the
LR reservation, and the testbench's cache model writes bytes remotely between
any two cycles. Without such writes two loads of one byte could read different
values only through a store of this hart, which the first check already
orders, and the second check could be removed.

Stores
------

A store moves to the committed part of the SQ at commit and writes the cache
later. Each cycle the SQ offers the four oldest committed stores that the cache
has not yet taken, and the drain places them, oldest first, on the lanes that
no load uses. A split store offers one half at a time. The offers are built a
cycle ahead from registers and include that cycle's accepts, so a store taken
in one cycle is not offered in the next, and a store committed in one cycle can
be offered in the next. A lane is forced for the
oldest committed store when any of these holds:

* it has been passed over by loads for 16 cycles,
* the SQ is at least half full,
* the micro-op at the ROB head (FENCE, AMO, LR or SC) was waiting for the drain in the previous cycle.

Stores that share a byte are never presented in the same cycle. A younger store
waits until every older store to an overlapping byte has been accepted, because
a lane can reject the older one while accepting the younger. The SQ compares
the whole younger store with each open half of the older one, so a split store
can also wait for an older store that overlaps only its other half. Stores to disjoint
bytes may go in one cycle and in any order, so a younger store can be taken
while an older one is rejected. The SQ entry is freed when the store's response
arrives, up to four entries per cycle from the head in program order.

Committed stores are never killed or flushed. A reset abandons every store that
has not been answered, as stated for the cache port.

Atomics, fences and SFENCE.VMA
------------------------------

AMO, LR and SC execute at the ROB head once every older store has been written
(its response has arrived). AMO and SC hold an SQ entry, LR holds an LQ entry.
LR sets the reservation in the cache when it is performed. A store never
affects the reservation before it commits, because it reaches the cache only
after commit. A head AMO, LR or SC that has been sent commits before a pending
interrupt is taken.

Both parts of an AMO or SC issue only at the ROB head, so the address part
reaches the SQ late. A younger load of the same bytes whose address is ready
earlier therefore searches before the atomic's address is known. It finds no
overlapping store, does not wait, and reads the cache before the atomic is
performed. When the address part passes the search stage, the first replay
check marks that load, and it replays at commit. The mark is required. Under
RVWMO each byte of a load returns the value of the store, latest in global
memory order, among those to that byte that precede the load in program order
or in global memory order. The atomic's write precedes the load in program
order, and a value read before that write was performed is older than it. A
load waits for an AMO or SC only when the atomic's address is already in the SQ
at its search, because loads do not wait for older store addresses. Every such
load therefore costs one replay flush.

The models settled the following rules. Each one removes a counterexample
listed below.

Acquire
   Memory micro-ops younger than an AMO, LR or SC with ``aq`` set wait before
   their store-queue search until that operation completes. Waiting only before
   the cache request is not enough. A younger load could forward a byte from an
   older store, that store could drain and another hart overwrite the byte,
   and the load would return a value older than the acquire.

Load order on one address
   The check runs when the older load's cache request is accepted, not when
   its address becomes known. A load whose request a lane rejects keeps
   retrying from its queue entry, so a younger load to the same byte can reach
   the cache first. A check made at address time cannot see that. Younger
   loads that hold only forwarded bytes are candidates as well, because the
   store they forwarded from can be written and then overwritten before the
   older load performs.

FENCE
   FENCE completes at the head once every older store has been written. Loads
   younger than a FENCE wait before their store-queue search, not only before
   the cache request, until it completes. The reason is the same as for
   acquire.

SFENCE.VMA
   SFENCE.VMA waits at the head until every older store has been written, then
   flushes the DTLB, then discards everything younger and redirects the front
   end to the next instruction. Younger accesses therefore translate again
   under the new mappings. The models do not cover this rule.

Models
------

Both models are in ``dv/murphi`` and are checked with rumur. Each rule that the
models settled has a boolean constant at the top of its model. Set to false,
it brings back the fault that the rule removes.

Port messages (``fl_lsu_msg.m``)
   Four queue entries, three slots and four request lanes. Loads and stores are
   allocated, presented on lanes in entry order, rejected or accepted per lane,
   answered in any order, and loads are killed at any time. Reset is shared
   with the cache. The cache side carries the owner of each request and whether
   it is still live as ghost state. The model checks that a response reaches
   exactly the access that sent it, that no tag is given to two accesses, that
   a late response is dropped and frees its slot, that nothing is lost or
   duplicated, and that the port can always drain (a liveness property). A
   response the LSU does not expect is an error.

LSU pipeline (``fl_lsu_pipe.m``)
   One cycle of the LSU is one step. It has two pipes and two cache lanes, a
   three-entry ROB, two LQ and two SQ entries, two slots and two bytes of
   memory. Two shapes of access are used by loads and stores (the halfword at
   byte 0 and the byte at byte 1), so every pair of them overlaps partially or
   fully. Atomics use byte 0 alone, so that the acquire rule can be told apart
   from same-address ordering. Rename allocates loads, stores, AMO (with or
   without ``aq``), LR with ``aq``, SC and FENCE in any order. Branch
   mispredicts kill younger entries. Another hart writes byte 1 between any two
   cycles. The drain age is scaled from 16 cycles to 2 and the half-full SQ
   threshold to 2 entries. A load whose two bytes would come from two
   different stores waits, as in the RTL. A load, LR or AMO accepted in one
   cycle runs its order check at the start of the next, against the loads that
   had passed their search by then, and leaves out the loads accepted in the
   same cycle as itself. A load that forwarded bytes and is not accepted in the
   cycle of its search searches again, as in the RTL. A response is taken
   between two cycles. The RTL records a load response's outcome in the LQ a
   cycle after the response, and every check of that cycle reads the LQ with
   the record applied, so no check sees a response later than in the model and
   the model's response step stands for both.

The pipeline model tracks, as ghost state, where each byte of a load came from
and how many writes that byte has seen since the value was current. It checks
at commit that an unmarked load returns, for every byte, the youngest older
store still waiting in the SQ, or else a cache value that is no older than the
last write by this hart, the last completed FENCE or acquire, and the value
returned by the previous committed load of that byte. It also checks that each
store is written exactly once and in order with overlapping stores, that every
response reaches the entry that holds its slot, that a committed store is not
passed over by loads for longer than the drain age, and that the pipeline can
always drain.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The pipeline model gives store data together with the store address, so a
  load waits on unknown data only behind an AMO or SC. Waiting on a separate
  store-data micro-op is not modelled.
* Misaligned splitting, the DTLB and its faults, exceptions and interrupts.
* The LQ data ports and the choice of a lane for a rejected load.
* The cycle in which the RTL still counts a load that lost its forwarded bytes
  as passed. A check in that cycle can only add a mark.
* Split loads, so the model has no load with one half accepted before the
  other.
* The one-load-result-per-cluster writeback limit, which holds results but
  does not change their order.
* The cycle by which the RTL's lane forced for a waiting head micro-op lags
  the wait. A cache that rejects the forced lane for a cycle has the same
  effect, and the model lets the cache reject any lane.
* SFENCE.VMA and the AMO operation itself (the value an AMO computes).
* Write counts saturate at one, so a fault that only shows after two writes by
  the other hart between two events is not seen.
* Sizes are two pipes and two lanes in the pipeline model, three slots and four
  lanes in the port model. The drain age and the half-full threshold are scaled
  as stated above.

Running the models
------------------

``make model`` builds each model into ``build/murphi`` and runs it, and fails
on any error, unexpected response, cover point not reached or liveness
violation. It needs rumur and a C compiler. ``make model-faults`` sets each
rule constant false in turn and fails unless the checker then finds a
counterexample. Neither target runs in CI.

.. list-table:: Results of ``make model``
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - ``fl_lsu_msg``
     - 33,381
     - 745,657
     - 3 s
   * - ``fl_lsu_pipe``
     - 1,016,951
     - 14,018,377
     - 160 s

Times were measured by ``make model`` with two checker threads on an eight-core
machine with nothing else running. The pipeline model has the delayed load
check and the search after a lost forward. The same run took 615 s at a load
average of about 35, with 4 min of processor time. With ``LOST_FORWARD_SEARCH`` set false, as ``make model-faults``
sets it, the checker reports the lost-forward counterexample below after
576,949 states and 165 s. With ``LOAD_ORDER_AT_ACCEPT`` set false it reports a
load that returns an overwritten value after 125,205 states. The other rule
constants were not set false again after the load check moved. Once the LQ
recorded responses a cycle late, which needs no change to the models, ``make
model`` gave the same counts, and the pipeline model took 528 s at a load
average of about 17. ``make model-faults`` was not run again.

Counterexamples and directed tests
----------------------------------

Each counterexample below is a directed case of the LSU unit testbench
(``dv/unit/lsu``).

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Counterexample
     - Directed test
   * - Shared reset
     - A store is accepted and reset is asserted. The cache keeps the request
       while the LSU has freed its slot, so the next response names a tag that
       has nothing outstanding or that a new access has taken after reset.
     - ``lsu_reset_outstanding``: reset with misses and a store outstanding,
       then a load in the first cycle after reset
   * - Late response dropped
     - A load is accepted and killed, and its slot is freed at once while the
       cache still holds the request. A new access can take the tag and receive
       the killed load's response.
     - ``lsu_kill_late_response``: a missing wrong-path load, then correct-path
       loads, checking data and that rename does not stall
   * - Distinct tags per cycle
     - Two lanes are accepted in one cycle and both take the lowest free slot.
     - ``lsu_two_lane_tags``: four loads presented in one cycle with two, three
       and four slots free
   * - Same-cycle compare
     - A store and a younger load to the same bytes are in the search stage in
       the same cycle on two pipes. The load hits and commits the old cache
       value.
     - ``lsu_same_cycle_store_load``: the pair on two clusters in one cycle,
       with the load hitting and with it missing
   * - Load order at acceptance
     - Two loads to the same bytes pass their search in order. A lane rejects
       the older, the younger is accepted, another hart writes, and the older
       is accepted with the newer value.
     - ``lsu_load_load_retry``: older load rejected by a bank conflict, younger
       accepted, remote write in between
   * - Load order with forwarded bytes (found while the model was written)
     - A younger load forwards byte 1 from a committed store. The store drains,
       another hart writes byte 1, and an older load to the same byte is
       accepted only then, so the two loads read out of order.
     - ``lsu_load_load_forward``: same sequence, checking that the younger load
       replays
   * - Search again after a lost forward (found when the load check moved to
       the cycle after acceptance)
     - A younger load forwards byte 1 from a committed store, and its request is
       rejected in the cycle in which the store drains. Another hart writes
       byte 1, and the older load and the younger one are accepted in one
       cycle, so the check leaves the younger one out and it returns the
       store's byte, which is older than the older load's.
     - ``lsu_lost_forward``: the younger load's request is held not ready while
       the store drains and the remote write lands, then both loads go
   * - Acquire before search
     - A load younger than an ``aq`` AMO forwards from an older store before the
       AMO executes. The store drains, another hart writes the byte, and the
       load commits the older value.
     - ``lsu_acquire_forward``: store, AMO with ``aq``, load of the stored byte,
       remote write while the AMO waits for the drain
   * - FENCE before search
     - The same sequence with a FENCE in place of the AMO.
     - ``lsu_fence_forward``: store, FENCE, load, remote write while the FENCE
       waits
   * - Forced drain lane
     - A committed store is passed over while loads take every lane, beyond the
       drain age.
     - ``lsu_store_then_spin``: one store, then a spin loop of loads, checking
       that the store reaches the cache within the bound
   * - Overlapping stores in order
     - Two committed stores to one byte are presented in one cycle. The older
       lane is rejected and the younger accepted, so the older value is written
       last.
     - ``lsu_drain_overlap``: two stores to one byte with the lower lane held
       not ready
