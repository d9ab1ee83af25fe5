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
   * - Equivalence proofs of planted faults
     - The requirement names eqy or mcy for proving a planted fault equivalent. ``make mutants`` runs Yosys's own
       ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` on the two flattened copies of a module and does not run
       eqy, which did not finish on these modules. With its default partitioning, the partition step alone ran for more
       than 18 minutes on ``fl_rob``, and it cut ``fl_cluster`` into 7,371 first partitions and ``fl_sq`` into 71,220
       before merging them. With every matched net in one partition and X-propagation on, its induction step on
       ``fl_cluster`` gave no answer in 15 minutes on a heavily loaded machine. The Yosys passes, run on each module
       whole, close on the modules of every row that ``make mutants`` reports as proved, except row 46. Its fault is
       invisible only under an assumption on the inputs of ``fl_lq_status``, which neither these passes nor eqy take,
       so it is proved by a SymbiYosys miter (``make formal-miter-lq-status``) instead. eqy and mcy were not run on it.

       A later try, run by hand and not by a make target, ran eqy with one partition per matched net (``join *`` in its
       collect section), SAT of depth 3 and then PDR on each partition. It proved row 62's ``fl_rename_group`` over 73
       partitions in 1 min 52 s and the row 61 modules ``fl_rob_dispatch`` and ``fl_rob_status``, and did not finish on
       ``fl_rob_payload`` (1,798 partitions, and one proof past 3 GB when the RAM nets were joined). Its SAT step treats
       undefined bits of the original copy as constants and its PDR step every undefined bit, which is weaker than the
       Yosys passes, and with undefined bits free in both copies it found two partitions of ``fl_rename_group``
       different. ``make mutants`` therefore keeps the Yosys passes, and eqy is not part of it.

Tests expected to fail or not written
-------------------------------------

``make test-known`` runs the tests listed in the make files' known-fail lists and reports them without failing, and
``make test-lsu-known`` does the same for the runs of the LSU unit test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - A load that waits for an AMO at the top level
     - A load waits for an AMO or SC only when the atomic's address is already in the SQ at its search, and the address
       part issues only at the ROB head. The wrong-path AMO of ``lsu_retry_kill`` never reaches the head, and the
       correct-path load of the AMO's bytes searches before it in most rounds. A trace of the SQ search in the runs of
       ``make top-lsu-retry-kill``, when ``lsu_retry_kill`` had 32 rounds, found no search that waited on an atomic
       in ``retry_hit``, 3 in ``retry_latency`` and 12 in ``retry_banks_1``, and none in ``mem_amo``, ``lsu_drop_burst``
       (then 32 rounds) or ``lsu_amo_group_cut`` with an all-hit cache. No top-level run has a minimum for the case.
       ``lsu_wait_atomic_data`` in ``make test-lsu`` drives it directly.

Targets and measurements
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mispredict restart of 4 cycles
     - The requirement is 2 cycles from resolution to the first correct-path micro-op in rename. ``make
       top-restart`` measures 4 and is a known failing test. Rename state is restored 2 cycles after the branch
       executes, but the first correct-path instruction still spends one cycle each in the redirect, decode and
       steering before rename.
   * - Unbalance above 85%
     - ``make test`` reports 100% for ``chain_cross`` (``make top-chain_cross``, ``make top-reset``), ``swap_forms``,
       ``corner_pick`` and the three runs of ``make top-corner-pick``, ``corner_irq_atomic``, ``corner_sc_wrong_path``,
       ``priv_csr`` (its own target and ``make top-priv``), ``priv_exc`` (``make top-priv``), and ``mem_ldst`` and
       ``mem_forward`` (their own targets, ``make top-lsu-stress``, ``make top-reset-miss`` and ``make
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

       The release targets add ``subset_fill`` at 100% in every run (its own target and ``make top-subset-fill``),
       which keeps every register in one subset on purpose, ``drain_among_loads`` at 100% in its own target and 95.2%
       and 100% in ``make top-drain-loads``, whose loads all come from two base registers, ``csr_flush`` at 100% and
       ``priv_csr`` at 100% under ``make top-csr-flush``, with one to three groups of 128 each, and
       ``ckpt_clear_kill`` at 85.7% in the clean run of ``make top-ckpt-clear-kill``, whose chains each start from one
       register.

       ``br_kill_write`` reports 87.7% in its own target and 98.0%, 97.7%, 97.7% and 94.7% in the runs of ``make
       top-br-kill-write``. Over each whole run every cluster executes 23% to 27% of the instructions. Within a round,
       the reads of the loop counter and the trees of dependent additions that read the registers back fix the
       clusters, which is the likely cause, but it was not traced.
   * - Load rate at the top level
     - ``make top-load-rate`` is a known failing test. It measures 3.11 committed loads per cycle on independent
       all-hit loads, against the plan's 4, with the cache requests sent from registered candidates, the load
       results sent through the result buffers and the completions sent from a register. It measured 3.15 before
       that register was added, which makes each load hold its LQ entry one cycle longer. The analysis below was
       made on earlier RTL, which measured 2.82, and has not been repeated.

       The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename to reuse,
       a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. The completion register adds a sixth cycle to completion, and
       with 16 cycles the bound is 4.00. In this run rename sees 5.5 LQ entries free on average, so each
       load holds its entry for about 20.8 cycles.

       Partial placement lengthens that time in this kernel. Each group of eight loads reads eight consecutive
       doublewords, one in each cache bank, and steering gives each cluster two of them. A group that enters the
       schedulers whole is issued by the four clusters in step, and its loads rarely meet on a bank. When rename
       places a group in two or three parts, the clusters fall out of step, loads of neighbouring groups that use the
       same bank are sent in one cycle, and the cache rejects more of them (643 bank conflicts of 12,800 requests). A
       rejected load holds its entry longer, and every younger load waits behind it to commit. With rename changed to
       place only whole groups, the same run measured 3.05 loads per cycle, 362 bank conflicts and 7.1 entries free
       on average, about 18.6 cycles per load.

       The rest of a partly placed group is offered alone in the next cycle rather than with younger micro-ops, but
       that costs little. Over the whole run, the rests that were placed whole left 1,707 LQ entries unused for one
       cycle, on average 0.4 entries against the 58.5 in use. Steering single sources by load rank spreads these
       loads over the clusters (unbalance 4.9% to 7.8% over the runs measured), so the memory issue ports are not
       the limit. Dealing the loads of a group to the ranked clusters one at a time instead of two at a time was
       tried and measured 2.68, with 93% unbalance, so it was not kept. Placing only whole groups would raise this
       kernel's figure, but the micro-ops ahead of a load or store that does not fit would then wait with it, and the
       effect on other programs has not been measured.
       Note that the figure counts cycles from the program's first commit, pipeline fill included, so a back end with
       no stall at all would still report slightly less than 4.00.
   * - Result buffer drops
     - Each cluster's result buffer holds four loads. A burst of responses for one cluster beyond that is dropped
       and read from the cache again, and a dropped response that held forwarded bytes makes its load search the
       SQ again. Pipe loads of a full cluster are held back until it has room, and a split load that forwarded
       bytes sends its second part only after its first has arrived.
       ``lsu_result_full`` in ``make test-lsu`` checks that such loads still return the right values. The cover
       point ``lsu_result_dropped`` counts the cycles with at least one dropped arrival, and an arrival of a load
       killed in that cycle counts when it finds no room. In the runs of ``make top-lsu-split`` it gave 919, 771
       and 842 cycles (``split_latency``, ``split_busy``, ``split_hit``), in ``make top-lsu-fwd-halves`` 128, 226
       and 172, in ``make top-lsu-remote`` 1, 30 and 0, in ``make top-lsu-burst`` 6, 1 and 4, in ``make
       top-lsu-kill-miss`` 1 and 0, in ``make top-lsu-fault-page`` 0 and 0, and in ``make top-load-rate`` 8. What
       the drops cost in cycles has not been measured.
   * - Replays behind stores with late data
     - ``make top-lsu-forward`` measures 1,218 replay redirects for the 2,476 instructions of ``mem_sizes`` with an
       all-hit cache, and 0.05 instructions per cycle. A store sends its address together with its data, and loads do
       not wait for older store addresses, so a younger load of the same bytes that ran before the store's data was
       ready is marked when the store executes. How the replays divide between this check and the load order check
       at acceptance has not been measured. The results are correct, but a program that stores a multiply result and
       reads it back soon after runs at the replay rate.
   * - Replays of loads of one doubleword
     - ``make top-lsu-split`` measures 230 replay redirects for the 385 instructions of ``lsu_split_mix``, which
       stores nothing, with hits answered in one to six cycles, and 0.06 instructions per cycle (226 and 228 in its
       other two runs). ``make top-lsu-remote`` measures 103 for the 850 instructions of ``lsu_remote_order`` with an
       all-hit cache, and
       ``make top-lsu-kill-miss`` 48 for the 562 instructions of ``lsu_kill_miss``, which stores nothing either. The
       order check at acceptance marks a younger load to an overlapping byte once it has passed its search, as the
       Replay section of the load-store ordering chapter specifies, so loads of one doubleword that the cache takes
       out of program order replay even when no store or remote write came between them. The results are correct.
   * - Replays of loads behind an AMO
     - In ``make top-lsu-retry-kill`` (``retry_hit``), when ``lsu_retry_kill`` had 32 rounds, 32 of the 35 replay
       redirects marked the correct-path load of the AMO's bytes, one in every round. The run of the 128-round
       program counts 141 replays, which were not traced again. Both parts of the AMO issue only at the ROB head, so
       that load searches before the AMO's address is in the SQ, reads the cache and is marked when the address part
       passes the search stage. The Atomics section of the load-store ordering chapter requires this mark under RVWMO,
       so the replay is the specified cost. The other 3 marked the load that needs bytes of two stores, when the
       address of the second store passed the search stage in the same cycle as the load. Issuing the address part
       of an AMO or SC before it reaches the head would let such a load wait for the atomic instead, and has not been
       done. The results are correct.
   * - Layouts not finished
     - ``make pnr`` lists 63 units, ten of them further parameter sets of a module, and it fails, because not every
       unit has a passing run in one work folder. Seventeen units passed on the current RTL, config and SDC in one work
       folder: steering, the cluster, the multiplier, the divider, the multiply and divide routing, the scheduler's entry state,
       dispatch, select, both wakeup arrays and both payload slices, the free list, the ROB exception record and
       status, the LQ arrivals and the LSU write-back stages. Eleven more passed in an earlier work folder on RTL whose
       logic has not changed since: the word decoder, the CSR unit, rename's group control, the map table, the
       register-file slice, the ROB pointers, recovery, the LQ access-offset slice, the LQ resend candidate, the compare
       slice of an LQ order check and the LQ resend and fault picks. Their sources have changed only in comments of
       ``fl_lsu_pkg`` or not at all, and the config only in settings of other units and in lines that leave their pin
       layers as they were, but ``make pnr`` counts a run only by the digest of its inputs, so it runs them again.

       The other units that passed before predate the current RTL of their units (the atomic at the ROB head, the LSU
       result buffer, the LQ ring pointers, the LQ retry and side-port records, the SQ retry pick and the mark of an LQ
       order check) or the input insertion delay (the memory pipe, rename's busy table, the ROB's commit selection and
       dispatch routing, and the PC table). The units never laid out are the ROB payload, decode's crack logic and
       queue slices, the cache tag pool, the LQ's entry status, dispatch fields, footprint, byte and forwarded-lane
       slices, order-check keys and load-check mark, the cache lane arbitration, the pipe feed, the SQ's ring and
       every SQ unit but the retry pick. The runs that finished here took 4 to 113 minutes on the 8-core machine with
       three threads each, and their peak memory, which the report of ``make pnr`` gives, was 1.2 to 12.0 GB.

       The scheduler's entry state and dispatch have about 7,000 pins each and the LQ's order-check keys 16,564, so
       their cores are larger than the cells need (``FL_UTILIZATION_*`` in ``syn/config.mk``). The entry state passed at
       11% utilization with 7.1 GB of peak memory. The keys, not laid out yet, also take pins on M6 and M7.
   * - Timing of the joined layouts
     - ``make pnr-timing`` on the models of the 14 runs that had finished when it was last run (the cluster, the
       multiplier, the divider, their routing, the scheduler's entry state, dispatch, select, wakeup arrays and payload
       slices, the free list, the ROB exception record and the LSU write-back stages) fails with a setup slack of
       −783.2 ps at WC, besides the 147 unit instances that have no model. The worst path runs from the multiplier's
       broadcast owner through the divider's done announcement, the multiply and divide routing, the scheduler's
       ALU 1 request, select, the own tag of the grant and the small wakeup array of the dispatched micro-ops into the
       entry state. It crosses seven unit boundaries without a register, and each crossing costs 200 to 350 ps in the
       models against the few gates it holds (the select's arc alone takes 1218 ps). The multiplier's owner also
       reaches the dispatch's issued count at −417.6 ps and the divider's issue at −410.9 ps. Hold is met (+170.0 ps
       at WC, +32.3 ps at BC), and setup at BC (+939.0 ps). ``make synth`` times the same logic with no wires at more
       than +591 ps.

       Two changes would shorten it. The divider could announce its result from a register, deciding a cycle ahead
       from the multiplier's next broadcast owner, which would take the multiplier and the routing off the path. The
       scheduler's request, select, own-tag and small-wakeup loop would need to sit in one layout unit, as the
       whole scheduler did in ``make synth-unit UNIT=fl_sched`` (+287.0 ps), instead of crossing four. Neither has
       been made, and how much of the failing slack is the models' pessimism was not measured on these units.
   * - Gate-level run of the whole back end
     - Both runs of the joined netlist pass within the 8 GB limit (verification chapter, Gate-level runs), but
       they stay outside CI, because ``make gate-sim`` takes 22 to 36 minutes, most of it to build the 18 unit
       libraries.
       The netlist runs one program on one seed. The mispredict probe, the event probe and the operand read check
       that the testbench binds into ``fl_backend`` read internal signals and are left out of the gate-level build,
       so on the netlist the recovery is checked only through the golden log and the operand reads not at all.
   * - PC table read in RR
     - The path from the scheduler's payload read through the PC table (``fl_pc_table``) into the EX register of a
       cluster crosses three units, so no unit run times it whole. In the joined netlist that ``make synth`` writes,
       its worst case runs from cluster 3's issue grant through the payload read and the table's 16-to-1
       multiplexer into ``ex_pc_r`` of the cluster with a setup slack of +1792.3 ps. The report of ``make synth``
       does not list it, because every endpoint outside its 20,000 worst has at least +398.2 ps. ``make pnr-timing``
       times it after placement once the scheduler's payload, the PC table and the cluster have finished layout
       runs with models.
   * - Paths between units with little margin
     - ``make synth`` (``synth-timing``) times the joined back end with ideal clocks and no wires, and several of its
       paths with the least slack cross many layout-unit boundaries, each of which adds wire and pin delay after
       placement. The last whole run left the cache response through the tag pool, the LQ arrivals, a result
       buffer and the merge back in the arrivals into the LQ status flags (``late_lost_r``) at +61.1 ps across six
       boundaries, a cluster's CSR write through the kill or flush and a memory pipe into the LQ's fault causes
       (``cause_r``) at +307.7 ps, and the ROB head into the SQ drain's refill pointer (``fill_r``) at +331.0 ps.
       Three changes have been made since. The result buffers register which lanes they kept, and ``fl_lq_arrival``
       merges those answers in the next cycle, when the LQ applies its records, so the cache response reaches an LQ
       register through the tag pool alone or the tag pool and the arrivals. The pipes write the LQ's fields and
       entry status without the kill of their cycle. The drain is forced for a waiting head micro-op from a
       register, and the atomic's registered request is offered without a second look at the drain. ``make
       synth-unit UNIT=fl_lsu`` times the unit from its ports with the changes and without them:

       ========================================  ====================================  ===================================
       Path                                      Before                                After
       ========================================  ====================================  ===================================
       cache response to an LQ register          +67.5 ps, five boundaries             +915.8 ps, one boundary
       kill to an LQ register                    +909.0 ps through a pipe              +1678.0 ps, the ring only
       commit records to the drain's ``fill_r``  +141.5 ps, four boundaries            +822.4 ps, two boundaries
       ROB head to the drain's ``fill_r``        +470.2 ps, two boundaries             no path
       worst path of the unit                    +67.5 ps                              +321.9 ps
       ========================================  ====================================  ===================================

       The worst path of the unit now carries the cache response's bytes through the tag pool and the LQ arrivals
       into a result buffer's entry, across two boundaries, and a register on it would add a cycle to the
       load-to-use latency. Next, at +322.1 ps, comes the LQ's response record through the fault pick, the side
       record, the virtual-address read and the side record's tval into the completion registers across five
       boundaries, which picking the LQ's fault a cycle ahead, like its retry, would shorten. Before the parents'
       logic moved into their units, the bundle port reached a queue slice through a decoder and decode's crack at
       +278.5 ps across three boundaries, and that path has not changed. The whole ``make synth`` on the changes gives +195.4 ps for the LQ's
       response record into the completion registers, +294.5 ps for the bundle port and +301.4 ps for the cache response
       into a result buffer. ``make pnr-timing`` has not timed these paths yet, because their units have no finished
       layout runs together.
   * - AUIPC checkpoints
     - AUIPC takes a checkpoint to own a PC table entry, so it ends its rename group, waits in R while every
       checkpoint is live and runs only on ALU 0. ``make top-ipc-auipc`` measures the cost on the independent
       operations of ``ipc_kernel`` with a PC-relative address (AUIPC and an ADDI of its result) mixed in, with full
       bundles and an all-hit cache. The committed IPC is 7.29 with one AUIPC in every 8 instructions and 7.36 with
       one in every 32, evenly spaced. With the same densities unevenly spaced (3, 13, 5 and 11 instructions apart,
       and 20 and 44 apart) it is 5.19 and 6.90. Without AUIPC, ``make top-ipc`` measured 7.73 (not run again). The
       uneven case loses more because every AUIPC ends its group, so a run of 3 or 5 instructions fills a group of its
       own. At one group per cycle, the runs of 3, 13, 5 and 11 allow at most 5.33. These figures are reported, with
       no target.
   * - RAM macro timing and behaviour
     - The ASAP7 register-file macros have one Liberty file for every corner, so the fast-corner timing of their
       pins is the same as the slow one. Their Liberty files give no function, so the hold of the read data while
       ``ren_in`` is low and the active-high write mask are the simulation models' rules, not the macros'. The ROB
       ties the read enable of its payload macros to ``rst_n``, and ``make synth-unit`` leaves those 32 ``ren_in``
       pins unconstrained because paths from reset are timed only after placement.
   * - Formal proofs
     - ``make formal`` proves scheduler progress and the cache tag pool without bound, but register conservation in
       rename is bounded, because induction did not close. The count tasks reach depth 5, where a fault in the
       release count shows at step 4, and the per-register checks and the mapping checks reach depth 4. Depth 6 of
       the count tasks had not finished step 5 after 3 to 4 minutes of solver time per task, more than
       ``make formal`` can afford. With the ring and recount invariant of ``RENAME_RING`` and an 8-entry shadow ROB,
       k-induction of depth 1 over the count and conservation sets gave no answer within 900 s, so that check runs
       only in ``make formal-sim-rename``. The ownership proof of one register of one subset (``make formal-owner``,
       k-induction of depth 1 at SUBSET_SIZE 40 with two checkpoints and an 8-entry shadow ROB) does not close
       either. It needs the count of the subset's registers in the retirement map, and the solver does not show
       within the 900 s limit that this count moves with the commits and releases of a cycle. It stays out of
       ``make formal``, and its checks run in ``make formal-sim-owner``. The reorder buffer proof is bounded at
       depth 7 and runs at the full 224 entries, because ``fl_rob`` has no size parameter. ``make -j 2 formal`` took
       7 min 8 s at a load average of 15 to 19, of which the scheduler proof took 3 min 21 s. The proofs read the
       RTL with its own assertions ignored, because ``read_slang`` does not take the ``|->`` and ``|=>`` forms that
       several units use.
       The unbounded proof of one free list alone (``make formal-freelist``, k-induction of depth 1 at SUBSET_SIZE
       40, 41 and 44) does not finish within its 600 s limit, so it fails and stays out of ``make formal``. Its seven
       checks run as concurrent assertions in ``make formal-sim-freelist``.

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
   * - mcycle reads at the top level
     - The top-level checker accepts a read of mcycle up to 16 cycles past the last known value plus the cycles
       since, and counts from the commit of that read, not from its RR stage. A fault that shifts mcycle by only the
       few cycles between a CSR access's read and its commit (a set or clear applied to the count at commit, with no
       carry across the operand's bits) therefore passes at the top level. The CSR unit test
       (``make test-csr``) checks every value read exactly and catches it.
   * - Planted faults 31 and 33
     - Waived, the two waivers that the fault rules allow. Fault 31 selects a bit past the width of the steering bias's
       rank counter as part of the rank index, and fault 33 widens a generate bound so that one lane of each stage of
       decode's compaction network reads past the end of its array. Verilator warns of the selection out of range, and
       its simulation builds, which do not stop on warnings, read the missing bits as 0, so no test can see either
       fault. ``make lint`` would reject both faulty copies. The reads are legal SystemVerilog and return X, and slang's
       default error on them is turned off for the proof. The copies are not equivalent when an undefined bit reads 1,
       because the rank index then leaves its array and the compaction lane takes a micro-op from past its array.
       ``make mutants`` runs the proof on row 31, and it fails. On row 33 the proof had left 155 valid bits unproven
       after 8 minutes, so that row runs its test only.
