Formal proofs
=============

Four properties of the back end are proved with SymbiYosys, at small sizes where the unit has a size parameter:
conservation of physical registers in rename and its free lists, progress of the cluster scheduler, exclusive
ownership of the cache tags in the LSU, and commit order in the reorder buffer. Each proof drives the unit from a
formal wrapper in ``dv/formal``. The wrapper builds every port value that the unit sees from free inputs, in the way
the neighboring units may legally drive it, keeps the shadow state that the checks need, and computes one result bit
per check. A small proof top per unit connects the wrapper to ``fv_proof_check``, which every proof shares. It holds
reset in the first step of each trace and asserts every result bit once reset is released. The same wrapper also
carries each check as a concurrent assertion, and its simulation top (``fv_*_sim.sv``) asserts every result bit in a
concurrent assertion of its own, which is the expression that the proof asserts. The two rename tops take their
stimulus and these assertions from ``fv_rename_stim``. ``make test`` runs these tops under Verilator with random
inputs, so every proved property also runs as concurrent SVA.

The unit RTL is read with its own assertions ignored, because the Yosys front end accepts only immediate assertions
and single-expression ``assert property`` statements. The unit assertions still run in the Verilator runs of the
wrappers.

Running the proofs
------------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make formal``
     - every proof below, in CI as ``make -j 2 formal``
   * - ``make formal-rename``
     - the rename proofs, one SymbiYosys task per subset size and check set (``dv/formal/fv_rename.sby``)
   * - ``make formal-sched``
     - the scheduler proof (``dv/formal/fv_sched.sby``)
   * - ``make formal-lsu-tags``
     - the cache tag pool proof (``dv/formal/fv_lsu_tags.sby``)
   * - ``make formal-rob``
     - the reorder buffer proof (``dv/formal/fv_rob.sby``)
   * - ``make formal-freelist``
     - the free list proofs, one task per subset size (``dv/formal/fv_freelist.sby``), not part of ``make formal``
   * - ``make formal-owner``
     - the rename ownership proof by k-induction (``dv/formal/fv_owner.sby``), not part of ``make formal``
   * - ``make formal-miter-lq-status``
     - the load queue status miter of a planted fault, at LQ_DEPTH 16 and 64 (``dv/formal/fv_lq_status_miter.sby``),
       run by ``make mutants`` on a faulty copy and not part of ``make formal``
   * - ``make formal-sim-owner``
     - the rename ownership wrapper under Verilator at SUBSET_SIZE 40 and 41, 5,000 random cycles on two seeds, in
       ``make test``
   * - ``make formal-sim-freelist``
     - the free list wrapper under Verilator at SUBSET_SIZE 40, 41 and 44, 5,000 random cycles on two seeds, in
       ``make test``
   * - ``make formal-sim-rename``
     - the rename wrapper under Verilator at SUBSET_SIZE 40 and 41, 5,000 random cycles on two seeds, in ``make test``
   * - ``make formal-sim-sched``
     - the scheduler wrapper under Verilator, 5,000 random cycles on two seeds, in ``make test``
   * - ``make formal-sim-lsu-tags``
     - the cache tag pool wrapper under Verilator, 5,000 random cycles on two seeds, in ``make test``
   * - ``make formal-sim-rob``
     - the reorder buffer wrapper under Verilator, 5,000 random cycles on two seeds, in ``make test``

Every task has a time limit in its ``.sby`` file. A task that runs out of time, or ends without a pass, fails
``make formal``.

Each proof writes its SymbiYosys directory and log under ``build/formal``. A failed proof prints the end of its log,
which names the failing check by its bit (``u_check.g_check[2].check_hold`` is ``RENAME_COUNT``) and the trace file.

Rename conservation
-------------------

The wrapper ``fv_rename`` instantiates the environment ``fv_rename_env``, which holds ``fl_rename``
(``fl_rename_group``, four ``fl_freelist``, ``fl_map_table`` and ``fl_busy_table``) at SUBSET_SIZE 40 or 41 and
SCHED_DEPTH 8. Size 41 is not a multiple of the rename width, so its free-list ring has unused slots.

Environment
~~~~~~~~~~~

Every cycle the environment may offer a group, commit, flush, save a checkpoint and restore it. All of these are
built from free inputs and are legal by construction:

* A group is a prefix of one to eight micro-ops with any cluster, destination and class (system or not), cut before
  the fifth micro-op of one cluster, with ``needs_ckpt`` only on its last micro-op and ``i_group_writers`` equal to
  its writers per cluster.
* A shadow ROB records the writers of every group that reaches DS, in order. It holds 40 writers in simulation and
  24 in the proofs, and offers ``i_rob_free`` no larger than its free space.
* Commits take the oldest writers of the shadow ROB, in order, up to eight a cycle, in any of the eight commit slots.
  The other slots carry commits without a destination and with any other field value. ``old_prd`` is the shadow
  retirement map of the destination, forwarded within the commit group.
* A flush may come in any cycle, together with commits.
* One checkpoint slot may save the state reported by ``o_ckpt_save_valid`` (map, heads and the shadow ROB position
  after its group). It is restored in any later cycle, or dropped when its branch resolves. While it is held, commits
  stop at its position, because the branch cannot retire before it resolves.
* ``i_sched_occupancy`` follows the entries that reached DS and frees any number of them.

Checks
~~~~~~

The wrapper follows one physical register (the focus register) and one architectural register. Both are free
constants in the proof, so a pass covers every register. In simulation they change every cycle.

The wrapper keeps the number of registers of each subset in its shadow ROB, at its checkpoint and in its retirement
map as counters that move with every group, commit, flush and restore, and it marks each place that holds the focus
register with a seen flag and a seen-twice flag. It does not add up the ROB or the ring in every cycle. With those
adder chains the count check alone gave no answer at depth 5 within 8 minutes, and with the counters it passes step
4 in 71 s of wall-clock time, even before the map table is mapped to flip-flops as described below. A concurrent assertion in the
wrapper compares the counters with a full recount in every simulated cycle. The proofs read the wrapper with its
assertions ignored, so they drop the recount. Each writer that enters the shadow ROB also keeps the ring slot from
which its register was picked, that is the committed head plus the number of older registers of its subset in
flight.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``RENAME_HANDOUT``
     - a register handed out in DS is in its cluster's subset and range, and the focus register, when handed out, is
       neither in the retirement map, nor in flight, nor handed out twice in the group
   * - ``RENAME_OWNER``
     - the focus register is in exactly one of: the free part of its ring, the retirement map, the shadow ROB or the
       group in DS, and the ring holds it between the committed head and the head exactly when it is in flight
   * - ``RENAME_COUNT``
     - every free count equals the ring distance from head to tail and the subset size less the retired and the
       in-flight registers of its subset
   * - ``RENAME_SPAN``
     - every pointer lies in the ring, the committed head, head and tail are in that order and span at most the
       subset size, the distance from the committed head to the head equals the registers of the subset in flight,
       and a held checkpoint's heads equal the committed heads plus its allocations
   * - ``RENAME_ORDER``
     - every copy of the focus register in the shadow ROB or in DS sits in the ring slot that the writer kept, so
       the in-flight registers follow the committed head in age order, and every retired, in-flight and free
       register of the focus subset is in range
   * - ``RENAME_WINDOW``
     - each window entry that can be picked is in range and equals the focus index exactly when the ring slot at the
       same position does
   * - ``RENAME_DISPATCH``
     - DS holds exactly the group that was taken, and the shadow ROB does not overflow
   * - ``RENAME_CHECKPOINT``
     - a held checkpoint lies inside the shadow ROB
   * - ``RENAME_MAP``
     - the map table entry of the focus architectural register equals the retirement map updated by the shadow ROB
       and DS, and a held checkpoint's entry equals it at the checkpoint
   * - ``RENAME_RETIRED``
     - the retirement map of the unit equals the shadow retirement map
   * - ``RENAME_OLD_PRD``
     - every ``old_prd`` in DS for the focus architectural register is its previous mapping
   * - ``RENAME_RING``
     - the kept subset counts equal a recount of the shadow ROB, its checkpoint and the retirement map, no writer
       in the shadow ROB names x0, every register handed out in DS is in its cluster's subset, and every in-flight
       register of the focus subset kept the ring slot of its age rank after the committed head and is still
       held there (simulation only)

``RENAME_HANDOUT``, ``RENAME_OWNER``, ``RENAME_COUNT``, ``RENAME_SPAN``, ``RENAME_ORDER``, ``RENAME_WINDOW``,
``RENAME_DISPATCH`` and ``RENAME_CHECKPOINT`` form the conservation proof, run once per size with any focus register,
so one task covers all four subsets. ``RENAME_MAP``, ``RENAME_RETIRED`` and ``RENAME_OLD_PRD``, with
``RENAME_DISPATCH`` and ``RENAME_CHECKPOINT``, form the mapping proof, also run once per size with any focus
register.

The rename proofs are bounded. The conservation and mapping tasks check all traces of depth 4 from reset, that is
reset and the three cycles after it, in which a group can be renamed, reach DS and enter the shadow ROB, commit,
flush and save or restore a checkpoint. The count tasks (``count40`` and ``count41``) check ``RENAME_COUNT``,
``RENAME_SPAN``, ``RENAME_DISPATCH`` and ``RENAME_CHECKPOINT`` on all traces of depth 5. The extra cycle is the one in
which a free list takes back the registers that the first commits release, so a fault in the release count is found
at step 4. Within depth 5 at most two groups enter the shadow ROB while a third waits in DS, so its 24 entries never
hold a group back.

Before the solver runs, each rename task maps the map table to flip-flops (``memory_map`` in
``dv/formal/fv_rename.sby``). Left as solver arrays, with one write port for every rename slot and every commit, the
two tables took most of the time of each step. Step 4 of ``RENAME_COUNT`` alone took 71 s of wall-clock time
without the mapping and 17 s with it, on the same loaded machine.

Depth 6 is not reached. With ``RENAME_COUNT`` alone, and with the count set, step 5 had not finished when the runs
were stopped after 3 to 4 minutes of solver process time, well beyond the time that ``make formal`` has for rename.
The whole conservation set at depth 5 had not finished step 4 after about 5 minutes of wall-clock time. Yices,
Boolector and ABC ``bmc3`` in place of Bitwuzla had not finished step 4 of the count set at depth 6 after 4 minutes.

The checks are not closed by induction. The counters of the wrapper are tied to the shadow ROB only by the recount,
which the proofs leave out. k-induction of depth 2 over the count set fails within about a minute, from an
unreachable state whose counters add up to 39 registers while the shadow ROB holds 13. Commits of more registers of
one subset than its counter holds wrap the counter, and ``RENAME_COUNT`` fails two steps later. Adding the recount
to the induction brings back the adder chains over the ROB. The earlier form of the wrapper, which added up the ROB
and the ring in every cycle, gave no answer to k-induction of depth 1 after 30 minutes with Bitwuzla, Yices and
Boolector, and ABC PDR did not converge in 10 minutes.

``RENAME_RING`` states the invariant that the first counterexamples to induction lacked. A writer that keeps a stale
ring slot outside the in-flight part passes ``RENAME_ORDER`` when the stale slot still holds the focus index, and a
group in DS whose register lies outside its cluster's subset passes the count set. With ``RENAME_RING`` added and
the shadow ROB cut to 8 entries, k-induction of depth 1 over the count set (``count40``) gave no answer within the
900 s limit with Bitwuzla or Yices, and neither did the conservation set (``conserve40``) with Bitwuzla. The check
therefore runs only in ``make formal-sim-rename``, and the rename tasks stay bounded. Long runs of the same checks
come from ``make formal-sim-rename``, which drains every free list to zero and refills it, with flushes, restores
and a reset in mid-traffic.

Rename register ownership
-------------------------

The wrapper ``fv_owner`` is the conservation wrapper cut down for an unbounded proof. It drives ``fl_rename`` through
the same ``fv_rename_env`` and follows one physical register of one subset (the focus register) through the free part
of its ring, the shadow ROB, the group in DS and the retirement map. The proof top fixes the subset (subset 1) and
holds the index in a register with no reset, which starts from any value and keeps it, so a pass covers every register
of the subset. The random runs draw a focus register of any subset, in range or one past it, in every cycle. The
retirement map is the environment's own, which gives every commit its ``old_prd``. The unit's copy is compared with it
only in the mapping tasks.

The proof runs at the smallest sizes: SUBSET_SIZE 40, NUM_CHECKPOINTS 2, SCHED_DEPTH 8 and an 8-entry shadow ROB. The
random runs use SUBSET_SIZE 40 and 41 with 40 entries and the same checkpoint count. Nothing of the environment is
closed off. A group may ask for exactly the free count of a subset and takes its registers from the window by writer
rank, a restore may come while a picked group waits in DS, and a flush and up to eight commits in any commit slots
may come in any cycle.

The in-flight count is tied to the ring without a recount. Every shadow ROB entry keeps the ring position of each
subset before it, and the group in DS keeps the heads that it was picked from. The first entry is at the committed
head, each entry is one slot before the next one when it holds a register of the subset and at the same position
otherwise, and the last one leads to the start of DS, whose writers of the subset end at the head. A kept counter of
the subset's registers in the retirement map moves with every commit and release.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``OWNER_PLACE``
     - the focus register is in exactly one of the free part of its ring, the shadow ROB, the writers in DS and the
       retirement map, or in none of them when its index is outside the subset, and the ring from the committed head
       to the tail holds it at most once
   * - ``OWNER_SLOT``
     - the ring holds the focus register between the committed head and the head exactly when it is in flight, and
       then in the slot that its writer kept, on the same side of a held checkpoint's head as its writer is of the
       checkpoint
   * - ``OWNER_RING``
     - the pointers of the subset lie in the ring, the free count equals the distance from head to tail, the
       committed head, head and tail are in that order, and the ring from the committed head to the tail and the
       kept retired count add up to the subset size
   * - ``OWNER_LINK``
     - the kept ring positions follow each other as above, every entry lies between the committed head and DS, and a
       held checkpoint lies inside the shadow ROB, with its head at the position of its entry and every entry on its
       own side of that head
   * - ``OWNER_SHADOW``
     - no writer in the shadow ROB or in DS names x0, and the two together fit in the shadow ROB
   * - ``OWNER_COUNT``
     - the kept retired count equals a recount of the subset's registers in the retirement map

Before the solver runs, ``dv/formal/fv_owner.sby`` flattens the design and splits every register by the use of its
bits. The unused fields of the DS payload, the map table and the ring positions of the other three subsets then drop
out of the model, which keeps 2,009 flip-flop bits of the 5,680 that it had. The clean-up runs ``opt -keepdc``,
because without ``-keepdc`` Yosys replaces the focus register, whose next value is its own, by an undefined value
that each of its readers may see differently.

The task ``induct40`` (``make formal-owner``) asks for k-induction of depth 1. It does not close, so it stays out of
``make formal``. The base case passes within seconds. The first induction steps failed within a minute, from a writer
in DS that named x0 and from a ring of 40 registers that took a release because nothing counted the retirement map,
and the table holds the invariants added for them. With every check in place, the step gave no answer within its
900 s limit. The same task with a limit of 25 minutes gave no answer either, and ABC PDR in place of the
k-induction had not converged when it was stopped after 13 minutes.

To find the hard part, each check was also proved alone, with every check assumed one cycle earlier (a proof top
kept outside the repository). ``OWNER_LINK`` alone closed in 39 s of wall-clock time, before its entries were placed
against DS and the checkpoint. ``OWNER_RING`` without the retired count failed in 28 s on the state described above,
and with the count, from a recount or from the kept counter with ``OWNER_COUNT``, it gave no answer in runs of 2 to
5 minutes, also with commits cut to two slots. ``OWNER_COUNT`` alone gave none within 3 minutes with one commit slot.
``OWNER_PLACE`` and ``OWNER_SLOT`` gave no answer within 10 minutes, together with Bitwuzla, and each alone with Yices
on an earlier form of the wrapper. The count is the obstacle that these runs isolate. Without it a full ring can
take a release and overwrite the focus register's slot, and with it the solver must show that a recount of 31
retirement map entries moves exactly as the commits and releases of one cycle, which it does not find. Whether
``OWNER_PLACE`` and ``OWNER_SLOT`` close once the count is given is not known.

A bounded run of the ownership checks with a 24-entry shadow ROB passed steps 0 to 3 within 6 s and had not finished
step 4 after 5 minutes, when it was stopped. The deepest bound reached for rename therefore stays that of the
conservation tasks, depth 5 for the count set and depth 4 for the other checks.

The checks run as concurrent assertions in ``make formal-sim-owner``.

Free list ring
--------------

The wrapper ``fv_freelist`` instantiates one ``fl_freelist`` for subset 1 at SUBSET_SIZE 40, 41 or 44. Its ring has
40, 48 and 48 slots, so size 40 fills the ring, size 41 leaves seven slots unused, and size 44 is the size that the
ring rounds up to a multiple of 8 with four slots spare. The unit shows only its heads, so the wrapper reads the
tail and the ring slots from inside it.

Environment
~~~~~~~~~~~

The ports of the list are driven from free inputs. In the proof, each rule that the users of the list keep is an
assumption. In simulation the stimulus is built to keep them, and each rule is also a concurrent assertion, so a
fault in the stimulus stops the run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rule
     - Statement
   * - ``RULE_PICK``
     - a pick asks for at most 4 registers and at most the free count, because rename takes registers only from
       the window and waits in R when the count is short
   * - ``RULE_COMMIT``
     - the commits of the subset are at most the in-flight allocations, because only picked registers commit, oldest
       first
   * - ``RULE_RELEASE``
     - every released register is in range, held by the retirement map or committed in the same cycle, and released
       once, because ``old_prd`` is the retirement map entry forwarded within the commit group
   * - ``RULE_RESTORE``
     - a restored head lies in the ring between the committed head after this cycle's commits and the head, because
       it was saved by a live branch

A flush, a restore and a pick may come in any cycle, together with any commits. The wrapper keeps the retired and the
in-flight registers of the subset as two bit masks and its own copy of the three pointers. A commit moves the
registers in the ring slots after the committed head from in flight to retired, a release clears the retired bit, a
pick sets the in-flight bit of each window entry taken, and a flush or restore clears the in-flight bits of the ring
slots that it gives back.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``FREELIST_POINTERS``
     - the head, committed head and tail equal the copies kept from the picks, commits, releases, flushes and
       restores, so a pick moves the head by exactly the count asked for and a restore sets it. The free count
       equals the ring distance from head to tail, every pointer lies in the ring, and the committed head, head and
       tail are in that order and span at most the subset size.
   * - ``FREELIST_UNIQUE``
     - every register from the committed head to the tail is in range, and no register is there twice
   * - ``FREELIST_STATE``
     - every register between the committed head and the head is in flight, every register between the head and the
       tail is neither in flight nor retired, and no register is both
   * - ``FREELIST_PRESENT``
     - every register that is not retired is in the ring between the committed head and the tail
   * - ``FREELIST_WINDOW``
     - each window entry below the free count is the ring slot at that distance from the head
   * - ``FREELIST_PICK``
     - the registers that a pick takes are in range, neither in flight nor retired, and distinct
   * - ``FREELIST_TOTAL``
     - the ring distance from the committed head to the tail plus the retired registers is the subset size

``FREELIST_UNIQUE``, ``FREELIST_PRESENT`` and ``FREELIST_TOTAL`` together say that the banked writes of the
releases (the merge) and the rotated window read (the expand) lose and duplicate nothing. A released register
re-enters the free part exactly once, and a picked register cannot be picked again until it has been retired and
released. ``FREELIST_TOTAL`` and ``FREELIST_POINTERS`` are the relations between the pointers, the counts and the
ring contents that the induction needs.

The proof asks for k-induction of depth 1 (``mode prove``), so a pass covers every trace. It does not finish. The base
case passes in a few seconds, and before ``FREELIST_POINTERS`` bounded each pointer distance the induction step failed
within 10 s, from an unreachable state whose committed head lay after the head. With that bound, the step of
``ring40``, ``ring41`` and ``ring44`` gave no answer within the 600 s limit with Bitwuzla, the step of ``ring40`` gave
none within 7 minutes with Yices, and ABC PDR had not converged on ``ring40`` after 7 minutes. A bounded run of the
earlier checks to depth 10 had reached step 4 after 10 minutes. The free list tasks therefore stay out of ``make
formal``. The checks and rules run as concurrent assertions in ``make formal-sim-freelist``, which drains the list to
zero and refills it, wraps the ring many times, and restores, flushes and resets in mid-traffic.

Scheduler progress
------------------

The wrapper ``fv_sched`` instantiates ``fl_sched`` (``fl_sched_dispatch``, ``fl_sched_state``, ``fl_sched_select``,
``fl_sched_payload`` with its ``fl_sched_payload_slice`` slices, and ``fl_wakeup``) with SCHED_DEPTH 8 for cluster 1.

Environment
~~~~~~~~~~~

* Groups are formed as rename forms them, sent to DS a cycle later, and sent only when the registered occupancy and
  the group already in DS leave room. Each destination is new, and a group waits while one of its destinations is
  still held by an entry, a multiply or the divider.
* Sources are in the subset pairs the cluster may read. Neighbor tags, load tags, ready bits, ``must_be_oldest``,
  ROB ids and checkpoint bits 0 and 1 are free. Branch broadcasts and flushes may come in any cycle.
* ``i_mul_slot`` toggles every cycle. The pair gives each cluster turns of three cycles (multiplier section of the
  microarchitecture description), so the proof does not cover that pattern, which only the simulations run.
* The divider follows the sequence of ``fl_div``: busy from the cycle after a divide is selected, any run length up
  to four cycles, a done tag that waits while a multiply broadcasts its tag, then two write cycles. The other cluster of the
  pair may take the divider only in its own slot, and only after this cluster has had one of its slots with the
  divider free.
* The ROB head is free, except that it stays on a tracked must-be-oldest micro-op that has reached it.

Checks
~~~~~~

The environment may mark one micro-op (the tracked micro-op) as it enters DS, through a bit of its PC that only the
issue port shows. Any micro-op may be the tracked one, so a pass covers every micro-op.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``SCHED_ISSUE_ONCE``
     - the tracked micro-op leaves on at most one port, once, and only while the scheduler holds it
   * - ``SCHED_HELD``
     - while the tracked micro-op is neither issued nor killed, exactly one valid entry or one RR port holds it, and
       no marked entry is left behind
   * - ``SCHED_PROGRESS``
     - once the tracked micro-op is ready (both sources woken by the tags it can see, and at the ROB head if it must
       be oldest), it is selected within 8 offered cycles, and before that its wait plus the number of valid entries
       older than it stays below 8
   * - ``SCHED_ENTRY``
     - the entry of the tracked micro-op holds its class, sources, ROB id, checkpoint bits and ready bits as the tags
       broadcast so far make them
   * - ``SCHED_AGE``
     - the age order of the valid entries is transitive
   * - ``SCHED_FIELDS``
     - every valid entry holds a legal class and subsets, the occupancy counts the valid entries, and the group in
       DS is as it was formed, with its own micro-ops within the four write ports and each destination the one the
       environment gave its slot
   * - ``SCHED_STATE``
     - each RR port holds at most one granted entry, which is no longer valid, is granted on no other port and has
       a class that the port takes, a granted tracked copy matches the tracked micro-op, the multiply tag pipeline
       and the divider follow their grants, an ALU 1 slot held without a multiply broadcast follows a kill of the
       last three cycles, and the delayed neighbor and own tags of the wrapper equal those of the scheduler

The scheduler proof is unbounded. k-induction of depth 1 closes for all seven checks, so every state that satisfies
the checks leads only to states that satisfy them. ``SCHED_STATE`` and the DS part of ``SCHED_FIELDS`` hold the
invariants that this needs. Without them the induction needed four steps.

An offered cycle is any cycle for ALU, branch, jump, CSR and memory micro-ops. For a multiply it is a cycle of its
multiply slot with no multiply result and no divider result due, and not within three cycles after a kill or flush, since
a multiply killed in its select cycle keeps its result slot without showing at the issue port. A divide also needs the
divider free. With the toggling multiply slot, an ALU, branch or memory micro-op is therefore selected within 8
cycles of becoming ready and leaves on its issue port one cycle later.

Cache tag pool
--------------

The wrapper ``fv_lsu_tags`` instantiates ``fl_lsu_tags`` at its only size, 16 tags and 4 cache lanes. It depends on
these ports of the unit: ``o_lane_free``, ``o_lane_tag``, ``i_take``, ``i_owner``, ``i_resp_valid``, ``i_resp``,
``o_resp``, ``i_branch`` (``kill`` and ``lq_tail``) and ``i_flush``, and on the registers ``busy_r`` and
``owner_r`` and the per-tag ``dead`` flag (``drop_r``, or a kill in the cycle of the take) for the induction.

Environment
~~~~~~~~~~~

* Any lane that offers a tag may take it, with any owner (load, store, AMO or SC, either half, any queue position).
* The cache answers only tags that it holds, each on one lane at most, in any order and after any delay.
* A branch kill with any LQ bound and a flush may come in any cycle, also in the cycle of a take.

Checks
~~~~~~

The wrapper follows every request from its take to its response. A load is killed by a flush or by a kill whose bound
is at or before it, an AMO or SC only by a flush, and a committed store never.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``TAGS_OFFER``
     - a tag offered on a lane is held by no request, and no tag is offered on two lanes
   * - ``TAGS_COUNT``
     - the lanes that offer a tag are the lowest ones, as many as there are idle tags up to 4, so no tag is lost
   * - ``TAGS_RESPONSE``
     - a response is delivered exactly when its request was not killed before it arrived, with the owner's queue
       index, half, store and atomic bits, and the cache's data and error
   * - ``TAGS_STATE``
     - the busy, drop and owner registers of every tag match the request that holds it

The proof is unbounded: k-induction of depth 3 closes for all four checks.

Reorder buffer
--------------

The wrapper ``fv_rob`` instantiates ``fl_rob`` with its status and payload at the default size of 224 entries, since
the unit has no size parameter. It depends on these ports: ``i_alloc_valid``, ``i_alloc_count``, ``o_tail``,
``o_free``, ``i_dispatch_valid``, ``i_dispatch_slot_valid``, ``i_dispatch_uop`` (``cls``, ``op``, ``first``,
``last``, ``must_be_oldest``, ``rob_id`` and ``pc``), ``i_complete_alu``, ``i_complete_mem``, ``o_trace``,
``o_commit``, ``o_retired``, ``i_branch`` (``kill`` and ``rob_id``) and ``i_flush``. The trap, interrupt, store-drain
and privilege inputs are tied off.

Environment
~~~~~~~~~~~

* A group of one to eight ALU micro-ops is allocated when ``o_free`` has room and dispatched in the next cycle. Any
  of them may be marked must-be-oldest.
* The twelve completion ports complete any written entries that have not retired, in any order and more than once.
* A branch kill after any written entry that has not committed, and a flush, may come in any cycle.

Checks
~~~~~~

The environment may track one micro-op as its group is allocated, through bit 0 of its PC, with a generation number
in the bits above it so that an earlier tracked micro-op cannot be taken for it. Any micro-op may be the tracked one,
so a pass covers every entry.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``ROB_ORDER``
     - the commit slots in use form a prefix, and the tracked micro-op commits once, completed, in the slot that
       equals the number of live entries older than it. Once killed or flushed it never commits.
   * - ``ROB_TAIL``
     - ``o_tail`` is the position after the youngest live entry
   * - ``ROB_RETIRED``
     - ``o_retired`` counts the instructions committed in the cycle
   * - ``ROB_PROGRESS``
     - a completed tracked micro-op at the head commits within 2 cycles, unless a kill or flush comes first

Load queue status miter
-----------------------

This proof is not a property of the design. It shows that planted fault 46, which resets the replay-sent flag of a
new LQ entry to 1, cannot be seen at the ports of ``fl_lq_status`` while the rest of the LSU drives them as it does.
It is a SymbiYosys proof, not an eqy or mcy run as the requirement names, because the module is equivalent only
under an assumption on its inputs. Without that assumption the faulty copy differs at step 3 from reset.

The wrapper ``fv_lq_status_miter`` instantiates two copies of the module on the same inputs, the original
(``fv_lq_status_gold``) and the faulty one (``fv_lq_status_gate``). ``make formal-miter-lq-status`` copies the
file named by ``MITER_GOLD`` and the tree's own ``rtl/fl_lq_status.sv`` into a staging folder under these two names,
because one elaboration must see both copies for the checks to read their registers. ``make mutants`` sets
``MITER_GOLD`` to the original file and runs the target in the faulty copy of the tree. Run on a clean tree, both
copies are the same file.

Environment
~~~~~~~~~~~

Every input is free, except for two rules, which the proof top assumes in every cycle:

* Between two allocations of an entry, it is never both written as an LR (``i_lr_written``) and marked by an order
  check (``i_mark``). The order checks mark only open entries, and ``fl_lq_keys`` leaves the LR entries out of them.
  Before the LR is dispatched its entry could be marked only through a pipe pass of that entry, and the pipes drop
  every killed load before its entry can be allocated again.
* Every valid index names an entry, that is, it is below LQ_DEPTH: pipe passes, lost passes, accepted requests, load
  responses, completions sent and the fault taken. At LQ_DEPTH 64 this always holds.

``fl_lq_status`` asserts both rules as concurrent assertions, so every simulation that contains the LQ checks them.
For the first it keeps a record (``lr_held_r``) of the entries written as an LR since their allocation, which only
that assertion reads. Both held in ``make test-lsu`` (73 runs), ``make top-lsu-stress``, ``make top-rand-lsu`` and
``make top-corner-sc``, which include LR and SC programs.

Checks
~~~~~~

The outputs of the two copies are compared in full, except for a read at an index past LQ_DEPTH, which names no
entry, and the fault cause of an entry that holds no fault. The cause register is not reset, and the LQ reads it only
with the fault. The other three checks are the invariant that makes k-induction close.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``MITER_OUTPUTS``
     - every output of the two copies is equal, as above
   * - ``MITER_STATE``
     - every register of the two copies is equal, except the replay-sent flags, and the causes of the entries that
       hold no fault
   * - ``MITER_FLAG``
     - the replay-sent flags of an entry differ only while its sent flag is clear or the entry was written as an LR
       since its allocation
   * - ``MITER_SHADOW``
     - the replay mark of every entry equals the wrapper's record of a mark since its allocation, and no entry is
       both marked and an LR

The proof is unbounded: k-induction of depth 1 closes for all four checks, at LQ_DEPTH 16, the smallest that the
interface allows, and at the default of 64. It uses no other part of the LSU, so it also holds for any unit that
drives the ports within these rules.

Results
-------

Every task was run in one ``make -j 2 formal`` on the shared 8-core machine, under a load average of 15 to 19 from
other builds. The wall-clock time is what the time limit in the ``.sby`` file is checked against, and the
process time is the one that SymbiYosys reports for the task.

.. list-table::
   :header-rows: 1

   * - Proof
     - Tasks
     - Mode
     - Result
     - Wall clock per task
     - Process time per task
   * - rename conservation
     - SUBSET_SIZE 40 and 41, any focus register
     - bounded, depth 4
     - pass
     - 67 to 76 s
     - 37 to 40 s
   * - rename count
     - SUBSET_SIZE 40 and 41, count set
     - bounded, depth 5
     - pass
     - 69 to 85 s
     - 43 to 53 s
   * - rename mapping
     - SUBSET_SIZE 40 and 41, any focus register
     - bounded, depth 4
     - pass
     - 77 to 90 s
     - 48 to 50 s
   * - scheduler progress
     - SCHED_DEPTH 8, cluster 1
     - k-induction, depth 1
     - pass (unbounded)
     - 3 min 21 s
     - 2 min 11 s
   * - cache tag pool
     - 16 tags, 4 lanes
     - k-induction, depth 3
     - pass (unbounded)
     - 37 s and 42 s in two runs
     - 22 s
   * - reorder buffer commit order
     - 224 entries
     - bounded, depth 7
     - pass
     - 81 s
     - 47 s
   * - load queue status miter of planted fault 46 (``make formal-miter-lq-status`` on the faulty copy)
     - LQ_DEPTH 16 and 64
     - k-induction, depth 1
     - pass (unbounded)
     - 9 s and 2 min 2 s
     - 8 s and 1 min 19 s
   * - rename ownership (``make formal-owner``)
     - SUBSET_SIZE 40, subset 1, 8-entry shadow ROB
     - k-induction, depth 1
     - fail (time limit, base case passed)
     - 900 s limit reached
     - not reported, the solver was stopped
   * - free list ring (``make formal-freelist``)
     - SUBSET_SIZE 40, 41 and 44, subset 1
     - k-induction, depth 1
     - fail (time limit, base case passed)
     - 600 s limit reached
     - not reported, the solver was stopped

The time limits are 900 s for each rename task, for the scheduler and for the reorder buffer, and 300 s for the tag
pool. The free list tasks were run in one ``make -j 2 formal-freelist-ring40 formal-freelist-ring41`` at a load
average of about 15, and ``ring44`` alone beside them, outside ``make formal``, with a limit of 600 s each. ``make -j
2 formal`` runs the nine tasks two at a time and took 7 min 8 s under that load, within the aim of about 10 minutes.
The scheduler proof is the longest task, and most of its time is the induction step. At depth 4, before
``SCHED_STATE``, the same proof took 4 min 10 s at a load average of 4 to 12 (``make formal-sched``) and 11 min 41 s
at 34 to 41. The reorder buffer proof was also run once at depth 9, where an entry allocated after a kill can commit.
It passed in 16 min 33 s (6 min 24 s of process time) and stays out of ``make formal`` for its time.
``make formal-owner`` was run alone beside other builds at a load average of 17 to 24, with the 900 s limit of its
task. ``make -j 2 formal-rename`` passed its six tasks in 1 min 44 s beside it, each in 26 to 40 s of wall-clock
time. The status miter was run on a copy of the tree with planted fault 46 applied, at a load average of about 16,
outside ``make formal`` and with a limit of 900 s for each task.

Fault checks
------------

Each check was shown to fail by planting one fault in a copy of the RTL and running the proof on the copy. The faults
are not part of the design or of CI. The five rename faults were run against the current wrapper with the task of
``make formal`` named in the table.

.. list-table::
   :header-rows: 1
   :widths: 25 35 20 20

   * - Unit
     - Fault
     - Proof
     - First failing check
   * - ``fl_freelist``
     - the free count ignores the picks of a group
     - ``count40``, depth 5
     - ``RENAME_COUNT`` at step 2
   * - ``fl_freelist``
     - the head does not move on a pick
     - ``conserve40``, depth 4
     - ``RENAME_COUNT`` and ``RENAME_SPAN`` at step 2
   * - ``fl_rename_group``
     - every writer of a subset takes window entry 0
     - ``conserve40``, depth 4
     - ``RENAME_HANDOUT``, ``RENAME_OWNER`` and ``RENAME_ORDER`` at step 2
   * - ``fl_rename_group``
     - ``old_prd`` is not forwarded from an older writer in the group
     - ``map40``, depth 4
     - ``RENAME_OLD_PRD`` at step 2
   * - ``fl_freelist``
     - the free count ignores the releases of a commit in a cycle without a pick
     - ``count40``, depth 5
     - ``RENAME_COUNT`` at step 4 (not reached at depth 4)
   * - ``fl_sched``
     - a new entry is made older than the entries it joins
     - scheduler, depth 20
     - ``SCHED_PROGRESS`` at step 7
   * - ``fl_sched``
     - an issued entry stays valid
     - scheduler, depth 20
     - ``SCHED_HELD`` at step 4
   * - ``fl_lsu_tags``
     - a kill does not mark an outstanding load's response for dropping
     - cache tag pool, depth 8
     - ``TAGS_RESPONSE`` at step 3
   * - ``fl_lsu_tags``
     - a load killed in the cycle of its take keeps its response
     - cache tag pool, depth 8
     - ``TAGS_RESPONSE`` at step 2
   * - ``fl_lsu_tags``
     - tag 3 is never offered once idle
     - cache tag pool, depth 8
     - ``TAGS_COUNT`` at step 4
   * - ``fl_rob``
     - the committing run does not stop at the branch in a kill cycle
     - reorder buffer, depth 9 (step 5 is within depth 7)
     - a check at step 5, and ``ROB_ORDER`` in the Verilator run of the wrapper
   * - ``fl_freelist``
     - the head does not move on a pick
     - ownership wrapper in Verilator, SUBSET_SIZE 40, seed 1
     - ``OWNER_RING``
   * - ``fl_freelist``
     - the window is read one bank past the head
     - free list wrapper in Verilator, SUBSET_SIZE 41, seed 1
     - ``FREELIST_STATE``, ``FREELIST_WINDOW`` and ``FREELIST_PICK``
   * - ``fl_freelist``
     - a restore leaves the head where it was
     - free list wrapper in Verilator, SUBSET_SIZE 41, seed 1
     - ``FREELIST_POINTERS``, ``FREELIST_STATE``, ``FREELIST_WINDOW`` and ``FREELIST_PICK``
   * - ``fl_freelist``
     - each release is written one bank past its rank
     - free list wrapper in Verilator, SUBSET_SIZE 41, seed 1
     - ``FREELIST_UNIQUE``, ``FREELIST_STATE``, ``FREELIST_PRESENT``, ``FREELIST_PICK`` and ``FREELIST_TOTAL``
   * - ``fl_freelist``
     - reset leaves the last free register out of the ring
     - free list wrapper in Verilator, SUBSET_SIZE 41, seed 1
     - ``FREELIST_UNIQUE``, ``FREELIST_STATE``, ``FREELIST_PRESENT``, ``FREELIST_PICK`` and ``FREELIST_TOTAL``
   * - ``fl_lq_status``
     - a replay mark sent on its own leaves its replay-sent flag clear (planted fault 52)
     - status miter, LQ_DEPTH 16 and 64, bounded, depth 6 (8 with all checks on)
     - ``MITER_OUTPUTS`` at step 2 with the other checks off, and ``MITER_FLAG`` first with all of them on (LQ_DEPTH
       16)
   * - ``fl_lq_status``
     - planted fault 46, with the LR and mark rule left out of the assumptions
     - status miter, LQ_DEPTH 16, bounded, depth 10 (8 with all checks on)
     - ``MITER_OUTPUTS`` at step 3 with the other checks off, and ``MITER_SHADOW`` first with all of them on

The scheduler and cache tag pool faults were run as bounded proofs with only the named check enabled, so that each
failure comes with a trace from reset. The full k-induction does not pass on either copy. On the issued-entry fault,
the depth-1 induction of ``make formal`` fails as well, and a bounded run of all seven scheduler checks to depth 6
fails ``SCHED_FIELDS`` and ``SCHED_STATE`` at step 4. The release-count fault and the issued-entry fault also stop
the Verilator runs of the wrappers, through the concurrent forms of ``RENAME_COUNT`` and ``SCHED_FIELDS``, and so
does the second tag pool fault, through ``TAGS_STATE``.

The free list faults were run in the Verilator wrapper with the error limit raised, so that every check that fails in
the run is listed. The proof gives no answer on the correct RTL, so it was not run on the faults. The fault in the
ownership wrapper's run stopped it at the first failing check.

Store drain retiming check
--------------------------

The change "Pack the SQ drain offers from the slot registers at the start of the cycle" (b6071aa) moved the packing
of the drain offers in ``fl_sq_drain`` behind the registers. Before it, the offers were packed oldest first from the
next window into ``offer_r`` and ``offer_slot_r``. After it, only the offering slots are registered
(``slot_offer_r``), and the offers are packed from ``slot_r`` in the next cycle. The two forms were proved
equivalent once, for that change. The proof is not a make target and does not run in CI, because the old module is
not kept in the tree and a clean clone may not hold the commit before the change.

To run it again, give the old file to the generator, which renames its module to ``fl_sq_drain_before``, writes the
SymbiYosys file and the renamed copy under ``build/formal/drain_retime`` and runs the proof:

.. code-block:: shell

   git show b6071aa~1:rtl/fl_sq_drain.sv > old_fl_sq_drain.sv
   python3 dv/formal/fv_drain_retime.py old_fl_sq_drain.sv

The miter ``fv_drain_retime`` holds both drains at the same SQ depth, with every input and the reset shared and free
in every cycle. Accepts may come for offers that were not made, so the result does not rest on the lanes. The proof
top ``fv_drain_retime_proof`` holds reset in the first step through ``fv_proof_check``, and reset may come again in
any later cycle. The drain width is fixed at four by the package (``DC_LANES``), and the SQ depth was the smallest
allowed, 12 (``SQ_DEPTH_MIN``). The default depth of 48 was also run, with ``--size 48``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Statement
   * - ``DRAIN_WINDOW``
     - ``o_window_index`` is equal
   * - ``DRAIN_OFFER``
     - every offer's valid bit is equal, and every valid offer is equal in all its fields
   * - ``DRAIN_FORCE``
     - ``o_drain_force`` is equal
   * - ``DRAIN_POINTER``
     - ``o_drain_pointer`` is equal
   * - ``DRAIN_PAYLOAD``
     - ``o_drain`` is equal in every bit, except in the first cycle after a reset
   * - ``DRAIN_STATE``
     - the drain, refill and age registers, the slot count and the slots below it are equal, and the old
       ``offer_slot_r`` of every valid offer equals the slot that the new packing picks

The output checks alone do not close by induction. Without ``DRAIN_STATE``, k-induction failed at depth 1 and at
depth 3, from unreachable states in which registers that no output shows, such as the refill pointer or the slots,
differ between the two drains.

In the first cycle after a reset the two drains differ on ``o_drain``, and only there. The old drain's reset
cleared only the valid bits of ``offer_r``, so its invalid offers kept the other fields packed in the reset cycle,
while the new drain shows zeros. A bounded run with ``DRAIN_PAYLOAD`` in every cycle failed at step 1 on this
difference. No valid offer is affected, so the offers, their order and the effect of the accepts are the same in
every cycle.

.. list-table:: Store drain retiming runs (SymbiYosys with Bitwuzla)
   :header-rows: 1

   * - Run
     - SQ depth
     - Result
     - Wall-clock time
   * - k-induction of depth 1, all six checks
     - 12
     - passed, unbounded
     - 37 s and 42 s in two runs
   * - k-induction of depth 1, all six checks
     - 48
     - passed, unbounded
     - 45 s
   * - bounded, depth 4, all six checks
     - 12
     - passed
     - 10 s

Two one-line faults in the new drain, each run once and removed, showed that the checks can fail: the half of a split
store taken from the wrong open bit, and an accept applied to the slot with the lane's own number rather than the
offer's slot. Both failed a bounded run of depth 6.

What is not proved
------------------

* That the LSU keeps the two rules that the status miter assumes. They are concurrent assertions in
  ``fl_lq_status``, checked in every simulation that contains the LQ, and are argued above, but no proof takes in
  the order checks, the dispatch fields and the pipes together.

* Any property of ``fl_freelist`` alone. Its proof does not finish, and its checks run only in
  ``make formal-sim-freelist``.
* Rename conservation and mapping beyond depth 4 from reset, and the count, span, dispatch and checkpoint checks
  beyond depth 5. The ownership proof by induction does not close, so no rename check holds without bound. The
  random runs of both wrappers cover long traces but are not a proof.
* More than 40 writers in flight. The shadow ROB of the random runs holds 40 writers, enough to empty any one free
  list, but not every state with many registers of all four subsets in flight. The 24 entries of the proofs are more
  than any trace within their depth can fill.
* The kept subset counts of the wrapper. The recount that checks them runs only in simulation.
* Checkpoint restores other than to the one checkpoint the wrapper holds. Restoring an older checkpoint while a
  younger one exists is covered, since the wrapper may keep the older one.
* Rename fields other than destinations and ``old_prd`` (sources, ready bits, ROB ids) and the busy table. The unit
  testbench checks them.
* Scheduler sizes other than 8 entries and clusters other than 1. Checkpoint ids other than 0 and 1 are not broadcast.
* A cycle bound for a multiply or divide. Its bound counts offered cycles, and the number of cycles until its multiply
  slot and the divider are offered depends on the multiplier and divider pair.
* Wakeup of any micro-op other than the tracked one, the read-lane assignment, and the scheduler's freed and occupancy
  outputs beyond the occupancy count used by the environment.
* Cache tag pool sizes other than 16 tags and 4 lanes, and the requests that the LSU makes. The wrapper takes any
  request that a lane offers, so the LQ and SQ side of a tag (which entry asks, and when) is left to ``make
  test-lsu``. A reset with requests outstanding is not part of the proof, because the neighbors abandon them.
* Reorder buffer commit order beyond depth 7 from reset in ``make formal``, and any ROB size other than 224 entries.
  Within that depth a group can be allocated, dispatched, completed and committed, or killed or flushed first, but
  an entry allocated after a kill cannot yet commit, and the buffer never fills. The random runs of the wrapper fill
  it and run 5,000 cycles.
* Reorder buffer traps, interrupts, replays, serializing and system micro-ops, stores waiting for the drain, and
  cracked instructions. The wrapper dispatches ALU micro-ops only, and ``make test-rob`` covers the rest.
