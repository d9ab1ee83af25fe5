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
     - The requirement names eqy or mcy for proving a planted fault equivalent. ``make mutants`` proves such a fault by
       finding that Yosys elaborates both copies to the same netlist, or else by ABC's ``dsec`` on the two netlists
       mapped to and-inverter graphs, and does not run eqy. eqy did not finish on these modules. With its default
       partitioning, the partition step alone ran for more than 18 minutes on ``fl_rob``, and it cut ``fl_cluster`` into
       7,371 first partitions and ``fl_sq`` into 71,220 before merging them. With every matched net in one partition and
       X-propagation on, the induction step on ``fl_cluster`` gave no answer in 15 minutes on a heavily loaded machine,
       and the model of the same setup for ``fl_rob`` was stopped for lack of memory. With X-propagation off, the
       induction failed at depths 1 and 2, and its counterexamples had matched nets that differ in the assumed steps.
       ``dsec`` proved fault 19 on ``fl_cluster`` in seconds.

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
   * - Load rate at the top level
     - ``make top-load-rate`` measures 3.32 committed loads per cycle on independent all-hit loads, against the
       plan's 4, with the load results sent through the result buffers. The analysis below was made on earlier
       RTL, which measured 2.82, and has not been repeated.

       The limit is the 64-entry LQ against the time each load holds its entry. From allocation in rename to reuse,
       a load needs at least 15 cycles (one in rename, two from dispatch to issue, four to the cache, five
       to completion, two to the commit record and one until rename sees the entry free), so the LQ allows at most
       4.27 loads per cycle even when nothing waits. In this run rename sees 5.5 LQ entries free on average, so each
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
       loads over the clusters (unbalance 4.9% to 5.8% over the runs measured), so the memory issue ports are not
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
       ``lsu_result_full`` in ``make test-lsu`` checks that such loads still return the right values, but how
       often drops happen in programs and what they cost in cycles have not been measured.
   * - Steering timing
     - ``make synth-steer`` gives a worst setup slack of -15.4 ps at 384 MHz on the path from the head micro-ops
       to ``o_pop_count``. Before the group cut ahead of AMO and SC data parts past the third slot, the same target
       gave +51.4 ps. That cut is one early term in the chain that ends the group, but the mapped pop count is 67 ps
       slower. Folding the cut into the head valid bits instead gave -48.9 ps, so the difference lies in how the
       logic maps rather than in its depth. The cut must stay, because without it the data part can write its SQ
       entry before that entry is allocated and never complete.
   * - Replays behind stores with late data
     - ``make top-lsu-forward`` measures 1,218 replay redirects for the 2,476 instructions of ``mem_sizes`` with an
       all-hit cache, and 0.05 instructions per cycle. A store sends its address together with its data, and loads do
       not wait for older store addresses, so a younger load of the same bytes that ran before the store's data was
       ready is marked when the store executes. How the replays divide between this check and the load order check
       at acceptance has not been measured. The results are correct, but a program that stores a multiply result and
       reads it back soon after runs at the replay rate.
   * - Replays of loads of one doubleword
     - ``make top-lsu-split`` measures 128 replay redirects for the 385 instructions of ``lsu_split_mix``, which
       stores nothing, with hits answered in one to six cycles, and 0.11 instructions per cycle. ``make
       top-lsu-remote`` measures 112 for the 850 instructions of ``lsu_remote_order`` with an all-hit cache, and
       ``make top-lsu-kill-miss`` 48 for the 562 instructions of ``lsu_kill_miss``, which stores nothing either. The
       order check at acceptance marks a younger load to an overlapping byte once it has passed its search, as the
       Replay section of the load-store ordering chapter specifies, so loads of one doubleword that the cache takes
       out of program order replay even when no store or remote write came between them. The results are correct.
   * - CI time
     - The requirement aims at half an hour for the six CI targets. The last whole ``.ci/run`` on a clean clone,
       made before the LQ's split into layout units, passed ``make -j 8 elab lint test coverage JOBS=2`` in 22 min
       15 s and ``make mutants`` in 9 min 5 s at a load average of 11 to 17, and ``make -j 2 formal`` alone took 20
       min 19 s at a load average of 34 to 41, so a whole run took more than 40 minutes. ``.ci/run`` now runs the
       proofs beside the planted faults, and every Verilator build keeps loops of more than four passes as loops.
       A whole ``.ci/run`` has not been made since these changes, so whether the aim is met is not known.

       Two clean builds of ``make -j 3 elab lint test coverage JOBS=2``, one of the tree before these changes and
       one after, ran side by side on the shared machine at a load average of 30 to 36. The default top-level
       build took 16.5 minutes before (1,488,896 lines of C++) and 12.9 minutes after (601,737 lines). The LSU
       test's default build was still compiling after 22.5 minutes before (1,071,666 lines) and took 13.3 minutes
       after (243,559 lines). A random run of ``make test-lsu`` (seed 1) took 28.3 s of CPU time on the fully
       unrolled build and 11.7 s after, to the same end time. ``make -j 2 formal`` took 19 min 21 s beside the
       second build and a later test run, at a load average of 13 to 37, and passed every task within half of its
       limit (the scheduler proof in 692 s of 1,500 s, the cache tag pool in 147 s of 300 s).

       Neither run reached its first top-level test before it was stopped, 28 and 34 minutes after its start. At
       a few make jobs the rest of the first step is limited by the order in which make starts jobs. Make starts
       the jobs that are ready as it walks the prerequisites of ``make test``, and a target whose prerequisites
       are still being made waits for a later walk. The images and golden traces of the programs, and with them
       every top-level test, therefore wait until every unit test and sweep build has been started, while the
       default top-level build has long been done. Listing the programs first did not change this, because only
       their sources and objects were ready on the first walk. Holding the other unit tests until the default
       top-level build was done was tried with a warm compiler cache, where that build was done in under two
       minutes, and the images again waited behind the unit tests and sweep builds, so it was not kept. Making
       the programs in a make of their own, ahead of every build, has not been tried.
   * - Area split and full-design timing
     - ``make synth`` now synthesizes every unit of ``syn/synth_units.txt`` in its own run and joins the netlists
       and cell counts, but it has not finished on the whole back end, because the LQ's unit run alone did not end.
       The figures were measured on the RTL in which the LQ still holds its entry fields and picks in ``fl_lq``
       itself, before they move to modules of their own. On the shared 8-core machine, at a load average of 35 to 47
       and with up to six unit runs at once of one thread each, the other 20 units took from under a minute (the
       top-level glue) to 97 minutes (the SQ), each scheduler 22 to 28 minutes, and were all written within 1 h 45
       min. The LQ's run was still in
       technology mapping of ``fl_lq`` after 2 h 10 min. ``make synth SYNTH_EMPTY_UNITS=fl_lq-base`` therefore joins
       every other unit with an LQ whose logic is removed. Its area split gives 28.6% for the register-file copies,
       wakeup arrays and bypass networks (53,596 of 187,634 µm², 32 RAM macros of 2,637 µm² included in the total).
       The LQ adds area to the total only, so the share of the whole is lower. Its timing at 384 MHz on the slow
       corner before placement has a worst setup slack of −564.7 ps and a total of −506,020 ps. The failing paths
       are listed in the next row. Joined, the netlist is 125 MB, and Yosys ran out of memory counting its cells, so
       the counts of the unit runs are joined instead.
   * - Failing paths of the whole back end
     - Timed without the LQ's logic by ``make synth-timing SYNTH_EMPTY_UNITS=fl_lq-base``, on the RTL before the
       changes described below, four groups of paths fail at 384 MHz. Two of them are in the LSU. The SQ's drain
       pointer (``u_lsu/u_sq/drain_r``) reaches the cache request outputs
       (``o_dc_req``) at −564.7 ps, against the output budget of 520 ps that the shipped SDC gives every port. A
       path into the LSU's cache tag pool (``u_lsu/u_tags/drop_r``) fails by −533.4 ps. No path into or out of
       the LQ has been timed. The LSU's two paths were measured
       before its lane candidates and accepts were registered (next row), and this run has not been made again.

       The other two groups have been closed. They started at a cluster's resolve register, which shares its flop
       with ``o_csr_write`` after synthesis, and ran through the mispredict pick of ``fl_recover`` into the branch
       broadcast. From there the kill's checkpoint number gated the multiplier's broadcast owner, and through it
       the divider's done signal, the scheduler's ALU 1 reservation, select and the wakeup comparators, so it
       reached every operand ready flag (−386.2 ps at worst). It also gated the placement of new entries and a
       population count of the surviving entries, which reached the occupancy counts, and it reached the
       divider's state directly (−104.8 ps). The multiplier's broadcast owner, the divider's done signal and a
       scheduler's tag of a multiply or divide due in the cycle of a kill now ignore that kill, and the divider
       registers it. Each scheduler decodes the kill once into a one-hot mask, places new entries whatever the
       kill, and forms the occupancy count for a kill of each checkpoint before the kill arrives. Timed with the
       whole LSU's logic removed by ``make synth-timing SYNTH_EMPTY_UNITS="fl_lq-base fl_sq-base fl_lsu-base"``,
       the rest of the back end has a worst setup slack of +74.5 ps. The same join of the RTL before these
       changes gave −386.2 ps and a total of −60,976 ps over 250 failing endpoints, all of them ready flags and
       occupancy counts of the schedulers and the state of the two dividers. The worst path now starts at the
       ROB's serializing commit record and runs through the flush, the multiplier's broadcast owner, the
       divider's done signal and select into a ready flag of cluster 3's scheduler. The worst path through the
       branch broadcast ends in the ROB's payload banks at +421.2 ps.
   * - Load-store unit timing and synthesis time
     - ``make synth-unit UNIT=fl_lsu SYNTH_THREADS=4`` finished in 89 minutes on the 8-core machine at a load average
       of 30 to 45, against the aim of 30 minutes. It gives 729,280 cells (the LQ 367,680, the SQ 303,537 and the
       cache tag pool 23,060) and a worst setup slack of −830.4 ps at 384 MHz on the slow corner before placement.
       Generic synthesis took 29 minutes before technology mapping began, and ABC then spent 39 minutes on the LQ's
       modules, most of them in ``fl_lq_fields`` (13) and ``fl_lq_status`` (7). Each order check now maps in under a
       minute, where the undivided check took about 15. The failing paths cross units. The worst runs from the SQ's
       drain pointer into the passed and need flags of ``fl_lq_status`` (−830.4 ps). Others end at the cache request
       port ``o_dc_req`` (−583 ps, against the 520 ps output budget of the SDC), inside the cache tag pool (−520 ps),
       inside ``fl_sq`` (−435 ps) and at the LQ's store event register (−218 ps). The memory pipes and the write-back
       have positive slack. These figures were measured before the lane candidates were registered and before the
       SQ shrank. ``make synth-unit UNIT=fl_sq`` now gives 209,009 cells, where it gave 303,767, and a worst setup
       slack of +135.3 ps, and its Yosys step took 8.5 minutes on one thread at a load average near 35.

       The drain offers, the resend candidate and the atomic request now come from registers, and the LQ takes the
       cache's accepts and the store event from registers in ``fl_lsu``, as the microarchitecture description's
       section on cache lanes gives. ``make synth-unit UNIT=fl_lq`` then wrote its netlist in 38 minutes and gives
       370,495 cells and a worst setup slack of −25.6 ps. Its four failing endpoints are the outputs
       ``o_sent_replay``, reached from the store check input through an order check in one cycle, a path from port
       to port that pays both 520 ps budgets of the SDC. Inside the LSU that path starts at the pipe's S-stage
       registers and ends at the write-back's registers, so it is not known to fail there. The accepts reach the
       entry status with +294.1 ps and the registered resend candidate with +608.1 ps. ``make synth-unit
       UNIT=fl_lsu`` has not been run again, so the slack of the whole LSU after the change is not known. The cache
       requests still depend in their cycle on the load request of each pipe's S stage, which follows the SQ search,
       and the lanes' ready still reaches the cache tag pool. ``make synth-unit UNIT=fl_sq`` gives +639.3 ps
       (326,747 cells), where it gave +54.7 ps (303,767 cells) before the change, and the LQ before its split gave
       +37.9 ps.
       The load data now goes from the response path to a result buffer per cluster, the LQ's virtual address is
       read at two indices and the access offset apart, and the tag pool no longer decides at the take whether a
       request taken in a kill cycle is dropped. ``make synth-unit UNIT=fl_lsu_tags`` alone gives 20,740 cells and
       a worst setup slack of +1054.5 ps, with +1582.9 ps into ``drop_r``.
   * - SQ control past one layout run
     - ``make synth-unit UNIT=fl_sq`` gives 44,372 cells for ``fl_sq`` without its submodules, ring included,
       against the 40,000 cells of one layout run. The registered drain window added about 18,800 of them. The
       window, its refill reads and its offers can move into a module of their own, which has not been done.
   * - Layouts not finished
     - ``make pnr`` lists 28 units, and eight of them have been laid out and pass (figures in the README). The CSR
       unit (``make pnr-unit UNIT=fl_csr``), the ROB's exception record (``UNIT=fl_rob_exception``), the memory
       pipe (``UNIT=fl_lsu_pipe``) and the scheduler's select (``UNIT=fl_sched_select``) passed with the current
       config. Their first detailed-route passes left 2,526, 1,127, 487 and 2,479 violations, which the router
       cleared in six, four, three and six more passes. Earlier runs of the first three did not finish. One run of
       the CSR unit was ended by the kernel when the shared machine ran out of memory, runs of the CSR unit and the
       exception record were stopped in global routing, and the memory pipe's 2,345 pins did not fit on the edge of
       its core at two tracks apart. The free list and the divider ran with the current config, except that their
       pins were two tracks apart, and the divider before it registered the branch kill. The word decoder and the wakeup array ran with the earlier settings of 40%
       utilization and a density of 0.60 and have not been run again. The first run of the multiplier
       (``UNIT=fl_mul``) has not finished, and its first detailed-route pass left 2,981 violations. The other 20 units have not been run. On the loaded machine (load
       average 12 to 43) with two threads, the 5,016-cell memory pipe took 25 minutes, the 5,956-cell select 32, the
       4,552-cell exception record 53, the 8,198-cell CSR unit 64, the 3,441-cell divider 54 and the 5,300-cell
       free list 91, most of it in detailed routing, and at most two runs go at once. The CSR unit's run peaked at
       3.7 GB of memory.
   * - Gate-level run of the whole back end
     - ``make gate``, ``make gate-sim`` and ``make gate-reset`` now read the joined netlist of ``make synth`` and
       the simulation models of the ROB's RAM macros, but they have not been run, because ``make synth`` has not
       written a netlist with the LQ's logic. The same flow has been run on the CSR unit's netlist only (``make
       gate-csr`` and ``make gate-reset-csr``, both passing), so the Verilator build of the top-level testbench on
       the joined netlist of about 1.6 million cells, its run time and its memory are not known. The mispredict
       probe that the testbench binds into ``fl_backend`` reads internal signals and is left out of the gate-level
       build.
   * - Units above the layout limit
     - One layout run takes at most 40,000 cells. Rename is built from layout units of at most 24,019 cells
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
       UNIT=fl_sched``). The SQ (209,009 cells) is built from layout units of at most 26,284 cells, its second-page
       address slice, and ``fl_sq`` itself keeps 29,088 cells of control, drain and ring (``make synth-unit
       UNIT=fl_sq``). The LQ is built from layout units of at most 26,119 cells, its dispatch fields (``make
       synth-unit UNIT=fl_lsu`` lists them in the README). No LQ field sits behind the RAM wrapper, because each is
       read at several indices in the cycle of its pick, and the footprint is also read at every entry by the order
       checks. No SQ field sits behind it either, because the pipes write up to four entries of each per cycle and
       the wrapper has one write port.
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
       rename is bounded, because induction did not close. The count tasks reach depth 5, where a fault in the
       release count shows at step 4, and the per-register checks and the mapping checks reach depth 4. Depth 6 of
       the count tasks had not finished step 5 after 3 to 4 minutes of solver time per task, more than
       ``make formal`` can afford. The reorder buffer proof is bounded at depth 7 and runs at the full 224 entries,
       because ``fl_rob`` has no size parameter. Under a load average of 34 to 41 on the shared machine
       ``make -j 2 formal`` took 20 min 19 s, against the 5 minutes planned (about 7.4 minutes of process time on two
       cores). The proofs read the RTL with its own assertions ignored, because ``read_slang`` does not take the
       ``|->`` and ``|=>`` forms that several units use. At a load average of 30 to 40, the induction step of the
       scheduler proof (``make formal-sched``) did not finish within its limit of 1,500 s, both on the current RTL
       and on the RTL before the scheduler kept the branch kill off its entry fields and count, while its base case
       passed at depth 4 on both. ``make formal-sim-sched`` passes on the current RTL.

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
   * - Planted fault 46
     - It survives its test and is listed in the fault table's ``known`` column, which ``make mutants`` reports without
       running. The fault sets the LQ's replay-sent flag when an entry is allocated. The flag is read only together with
       the entry's sent flag. A load's send sets the sent flag and rewrites the replay-sent flag in the same cycle, and
       an LR sets the sent flag at dispatch on an entry that order checks never mark, so the flag is never read with its
       allocation value and the fault looks equivalent. The two netlists differ, and no proof has closed. A proof by
       induction needs these facts as invariants, which eqy's induction over matched nets cannot find. ``dsec``, run on
       ``fl_lq`` by hand with the script's steps, had given no answer after 7 minutes on a loaded machine.
