Fleecy-OoO microarchitecture
============================

Fleecy-OoO splits its 352 physical registers into four subsets of 88 and gives each of its four clusters the right
to write exactly one of them. This is the register write and read specialization (WSRS) of "Register Write
Specialization Register Read Specialization: A Path to Complexity-Effective Wide-Issue Superscalar Processors"
(Seznec, Toullec and Rochecouste), sections 2 and 3. A physical register number is ``{subset, index}``. Cluster c
writes only subset c. Its first operand is read from the two subsets whose bit 1 equals bit 1 of c, and its second
operand from the two subsets whose bit 0 equals bit 0 of c. The subsets of a micro-op's sources therefore choose its
cluster, and a source that is absent leaves that cluster bit free.

Because of this, each register cell has only the three write ports of its own cluster, each wakeup operand compares
against six tags instead of twelve, and each bypass lane chooses among the results of two clusters instead of four.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Decode and crack
     - ``fl_decode``, ``fl_decoder`` (eight), ``fl_decode_crack``, ``fl_decode_queue`` (three slices)
     - eight decoders, AMO and SC cracking, the decode queue with producer distances
   * - Steering
     - ``fl_steer``
     - subset-bit vectors, in-group chains, operand swap, cluster choice and group cut
   * - Rename
     - ``fl_rename``, ``fl_rename_group``, ``fl_freelist`` (four), ``fl_map_table``, ``fl_busy_table``
     - exact-count pick, expand and merge, map table, busy table, retirement map, branch masks, LQ and SQ
       allocation
   * - Reorder buffer
     - ``fl_rob``, ``fl_rob_pointers``, ``fl_rob_dispatch``, ``fl_rob_status``, ``fl_rob_payload``,
       ``fl_rob_exception``, ``fl_rob_commit``
     - 224 entries, 8-wide allocation and commit, trace
   * - Scheduler
     - ``fl_sched`` (four), ``fl_sched_dispatch``, ``fl_sched_state``, ``fl_wakeup`` (three), ``fl_sched_select``,
       ``fl_sched_payload``, ``fl_sched_payload_slice`` (four)
     - 28 entries, wakeup, select of two ALU and one memory micro-op, read lanes
   * - PC table
     - ``fl_pc_table``
     - PC and predicted next PC of every branch, jump and AUIPC, by checkpoint
   * - Register file
     - ``fl_regfile_subset`` (four), ``fl_regfile_copy`` (two), ``fl_regfile_slice`` (four)
     - two copies of 88 by 64 bits per subset, four reads and three writes each
   * - Execute
     - ``fl_cluster`` (four), ``fl_alu``, ``fl_bru``, ``fl_bypass``
     - register read, bypass, two ALUs, branch unit, address generation
   * - Multiply and divide
     - ``fl_muldiv`` (two)
     - a 3-stage multiplier and an iterative divider per cluster pair
   * - Branch recovery
     - ``fl_recover``, ``fl_ckpt``
     - oldest-first mispredict pick, kill and clear broadcast, checkpoint store, redirect port and flush
   * - Top
     - ``fl_backend``
     - wiring only

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - D
     - decode the bundle in the cycle it is taken, crack, write up to 16 micro-ops to the decode queue
   * - S
     - take up to 8 micro-ops, choose clusters, cut the group, count the registers needed per subset
   * - R
     - pick registers from the free-list head windows, read and update the map table, allocate the ROB
   * - DS
     - write the schedulers and the ROB
   * - IS
     - wakeup and select, read-lane allocation, tag broadcast
   * - RR
     - register-file, scheduler payload and PC table read
   * - EX
     - bypass, ALU, branch resolution, address generation
   * - WB
     - register-file write, ROB completion
   * - C1, C2
     - commit decision, then release of registers, retirement map update and trace

Register read, ALU with bypass, and wakeup-select each own a full stage of 2.6 ns. The multiplier takes three EX
stages.

Decode
------

Each decoder turns one 32-bit word into one or two micro-ops. An AMO or SC becomes a data part, which reads rs2, and
an address part, which reads rs1 and writes rd. The data part goes first, so the instruction's destination sits on
its last micro-op. LR is a single micro-op. An x0 source is dropped and reads as zero, and an x0 destination
allocates nothing.

Decode fixes the form of every micro-op. A micro-op with no register source has form NONE, with one it has form
ONE, and with two it is COMMUTE when the operation is commutative (add, and, or, xor, xnor, addw, mul, mulh, mulhu,
mulw, min, max, minu, maxu, beq, bne) and FIXED otherwise.

The decode queue holds 32 micro-ops. When a micro-op is written, each of its sources records the distance to the
nearest of the seven preceding micro-ops that writes the same architectural register, or zero when none does. This
moves every register-number comparison out of steering and rename.

The queue is stored in 16 banks by position, two entries each, because a bundle can write 16 micro-ops. Each bank
has one write and one read per cycle. A write is rotated by the tail's bank index, so lane k of the write reaches
its own bank with no per-bank crossbar. A read takes one entry from each bank, folds the two banks that share a
column of the 8-wide head window into one, and rotates the window into head order. Empty head slots read as zero.

The queue and the compaction network before it carry only the leading micro-op fields that decode fills, up to
``exc_cause``. Steering adds the steering and rename fields back as zero at its input. The queue is built
as three bit slices (``fl_decode_queue``), each with its own copy of the pointers, so that each slice fits one layout
run. Every slice sees the same writes and pops, and an assertion checks that their room and head valid bits
agree.

``fl_decode`` holds only the word decoders and the queue slices. The bundle handshake, the cracking of AMO and SC,
the compaction network and the producer-distance search, with its history of the last seven destinations, sit in
``fl_decode_crack``, so that every layout unit of decode is a module of its own. Decode and steering are emptied by
every redirect, which is a flush or a kill.

Steering
--------

Steering keeps two 31-bit vectors, B1 and B0, with bits 1 and 0 of the subset each architectural register maps to.
A source's subset bit is its in-group producer's cluster bit when the producer distance points inside the group,
and the vector bit otherwise. Bit 1 of the cluster is fixed by the source on the first-operand lanes, and bit 0 by
the source on the second-operand lanes. A free bit takes the slot's drawn value.

The two bits are chosen independently, so the in-group logic is two chains, one per bit. Each chain is followed on
the producer distances alone, which finds for every slot the slot at the start of its chain, and the bit then takes
that slot's vector bit, drawn value or ranked choice in one AND-OR. The distances arrive before the vector reads and
the rank lookups, which therefore pass through that one AND-OR on their way to the group cut, not through a mux for
every link of the chain. Before a group arrives, every slot has drawn its form (which lane a single source uses,
and whether a commutative pair is swapped) and a free value for each cluster bit. The draws come from an LFSR.
Half of the slots draw the least loaded cluster and the other half draw uniformly, where the load of a cluster is
the number of micro-ops steered to it in the current window of 128 plus its scheduler occupancy, and a micro-op
with no source takes the clusters in load order, two per rank. A bias that balanced the top and bottom halves and
the left and right halves separately could not balance the diagonals (clusters 0 and 3 against 1 and 2), and left
over 98% of the windows of the 3/4 ``addi`` and 1/4 ``lui`` kernel unbalanced in the steering unit test. A
non-commutative pair, and a commutative pair whose sources sit in one subset, have exactly one legal cluster.

A micro-op with one source produced outside the group continues the load order after the last micro-op with no
source. Its source's subset comes from the vectors, so this choice stays off the chains. When its rank names the one
cluster that can read the source on neither lane, it takes the least loaded of the three clusters that can, and when
the rank names the source's own cluster, the drawn form picks the lane. A single source produced inside the group keeps
its drawn form and free value. With drawn values alone, ``make top-load-rate`` sent 30% of its independent loads to
one cluster, where they queued behind its one memory port.

The ranking used in a cycle leaves out the micro-ops steered in the two cycles before it. The bias unit registers
the slots steered in a cycle and adds them to the window counts in the next one, and the ranking is registered
again after the loads are compared. The fitted cluster of a single source is computed for every rank and home
subset along with the ranking and registered with it, so steering only looks it up. These registers keep the window
counters, the load comparison and the fitting off the path from the decode queue's head through the cluster choice
and the group cut. The lag is small against a window of 128, and the balance figures in the README were measured
with it.

Steering exchanges the source fields when it swaps, so from then on src1 is the source read on the first-operand
lanes and src2 the one read on the second-operand lanes, and ``swap`` tells execute to exchange the values back.

A group ends after the first micro-op that needs a checkpoint (every branch, jump and AUIPC) and before a micro-op
that would be the fifth in the group for one cluster, so a scheduler takes at most four writes per cycle.

A group also ends before the data part of an AMO or SC that falls in its fourth slot or later. The data part writes
the SQ entry that its address part allocates. Renamed alone, it could execute while the address part waits in R,
write an entry that is not allocated yet, and lose its data when the allocation clears the entry. In the first three
slots the address part always follows in the same group, because it cannot be the fifth micro-op of its cluster
there. Further on, that check would lengthen the path from the cluster choice to the pop count, so the group is cut
instead. An AMO or SC executes only at the ROB head, so the shorter group costs little.

Rename and free lists
---------------------

``fl_rename`` holds no logic of its own. It connects the units below, so that each one can be synthesized and laid
out alone.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fl_rename_group``
     - per-cluster writer and scheduler counts, LQ and SQ ranks, the decision to take the group or its leading
       part, checkpoint allocation and the live-checkpoint mask, expand and merge, in-group forwarding, and the
       register that holds the group for DS
   * - ``fl_map_table``
     - the speculative map and the retirement map, 16 source reads and 8 destination reads
   * - ``fl_freelist`` (four)
     - one subset's ring with its head, committed head and tail
   * - ``fl_busy_table``
     - one busy bit per physical register and the registered wakeup tags

Each subset has a circular free list in eight banks by position. The ring has the subset size rounded up to a
multiple of 8 slots, so eight consecutive entries always fall in eight different banks, also at the ring's end. Each
list reads the four entries at its head (its window) straight from the ring at the start of the cycle, because a
group holds at most four micro-ops of one cluster. Every entry that a group can take was released in an earlier
cycle, so the read needs no bypass of the current cycle's releases. A group that needs n registers of subset i takes
exactly the first n entries of list i's window, each writer taking the entry at its rank among the group's writers
of that subset. The head moves by n. A group whose need exceeds a list's count waits in R.

The map table holds 31 entries of 9 bits. A source whose producer is inside the group takes the producer's new
register, and every other source reads the map table. Rename also keeps a busy bit per physical register, set at
allocation and cleared when the register's tag is broadcast, and gives the scheduler each source's readiness. The
busy bits are kept in one bank per subset. Cluster c writes only subset c, so only its three tags clear bits of bank
c, and a source is compared only with the tags of the cluster that writes its subset. The tags are registered at
rename's input, because they leave select late in the cycle and still have to cross the block. Rename therefore sees
the tags of the previous cycle, with a bypass of those tags around the busy table, and the scheduler catches the tags
of the cycle in which the group was in R. A group goes only when every scheduler has room for it: the scheduler's
registered occupancy, plus the entries of the group in DS, plus the group's own entries for that cluster, must not
exceed the scheduler depth. It also waits until a checkpoint is free when it ends in a branch.

The LQ and SQ can take a group in part. Rename compares the rank of every load and store in the group with the LSU's
registered free counts and places the leading micro-ops whose entries are free, from the first slot up to the first
load or store that does not fit. The data part of an AMO or SC counts as needing the SQ entry that its address part
takes next, because it writes that entry when it executes. Steering keeps the two parts in one group, so they need
the same entry and are always placed together. The rest of the group stays in the steering register, moved down to
slot 0, and is offered again in the next cycle, in order and ahead of any younger micro-op. The ROB space, the
scheduler room, the free-list counts and the checkpoint are still checked for the whole group, so the placed part
never lacks them. A partly placed group behaves in every other unit like a whole group of its own size:

* The ROB allocates exactly the placed micro-ops, and DS writes the same prefix a cycle later.
* Each free list takes exactly the registers of the placed writers of its subset, at their ranks in the window, and
  steering recounts the writers of the rest for the next cycle's exact-count pick.
* The map table and busy table are written for the placed writers only. A source of the rest whose producer was
  placed no longer points inside the group, so it reads the updated map table in the next cycle.
* A checkpoint is taken only with the last part, because a branch ends its group.
* The steering vectors are not touched again, because they were updated for the whole group when it was steered.

Rename reports the number of placed micro-ops to steering (``o_group_placed``), and ``o_group_ready`` is raised only
when the whole group, or its last part, goes.

The register for DS keeps the group's branch mask once rather than once per slot, because every micro-op of a group
carries the same live checkpoints.

Commit releases each committed micro-op's previous mapping to the tail of the list of that register's own subset and
writes the retirement map. Each list also has a committed head that advances with every committed writer of its
subset. The entries between the committed head and the head are exactly the registers in flight, so a flush sets
the head back to the committed head and the map table to the retirement map, without walking the ROB.

After reset, x_r maps to subset r mod 4. Subsets 1 to 3 hold eight registers at indices 0 to 7 and subset 0 holds
seven at indices 0 to 6. A subset holds at most 31 architectural mappings, so once the ROB drains every list has at
least ``SUBSET_SIZE - 31`` free registers, which is at least 9 and enough for any group. Rename can stall for
registers but always resumes.

Reorder buffer
--------------

The ROB has 224 entries in eight banks, entry i in bank i mod 8. Status bits (valid, complete, exception, ordering
flags) sit in flops, and the payload (PC, word, destinations and cause) sits in RAM behind the RAM wrapper, written
once at allocation. Rename moves the tail in R, and the entries are written in DS.

``fl_rob`` holds no logic of its own. It connects the units below, so that each one can be synthesized and laid out
alone.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fl_rob_pointers``
     - head, tail, count and free pointers with their moves on allocation, commit, kill and flush, and the register
       of the group allocated in R and written in DS
   * - ``fl_rob_dispatch``
     - routing of the eight DS slots to their banks, trap marks for decode exceptions, ECALL and EBREAK, and only the
       micro-op fields that the status and payload banks store
   * - ``fl_rob_status``
     - per-entry valid, complete, exception, ordering and replay flags, completion decode and the head window read
   * - ``fl_rob_payload``
     - payload banks and the head window read
   * - ``fl_rob_exception``
     - the oldest exception reported by a completion, kept by age against every completion port
   * - ``fl_rob_commit``
     - the committing run, interrupt and trap selection, release per bank, and the registered commit, trace, trap and
       redirect outputs

Commit takes the longest run of completed entries from the head, up to eight per cycle. An entry that must be the
oldest to execute (CSR access, AMO, LR, SC, FENCE, xRET, WFI, SFENCE.VMA) commits only as the first of its group.
The trace gives one record per instruction, so a cracked instruction counts once in minstret. The commit outputs
(``commit_reg_t``) are registered, and their ``load`` and ``store`` bits mark the micro-ops that held an LQ entry
(load, LR) or an SQ entry (store, and the address part of an AMO or SC).

The run stops at the entries below. A replay redirect leaves in the same cycle as the commit records of the entries
before it. A serializing redirect and a trap or xRET redirect leave one cycle later, the serializing one from the ROB
and the others from the CSR unit, so the DTLB flush of SFENCE.VMA or of a satp, mstatus or sstatus write is never
later than the redirect. After any of them the ROB
commits nothing more until the flush that the recovery unit raises.

.. list-table::
   :header-rows: 1

   * - Entry
     - Commit
   * - trapping entry
     - waits until it is the oldest, then gives a trap record, and the CSR unit takes the trap. An interrupt that
       arrives in that cycle is taken in its place.
   * - entry with a replay mark
     - commits nothing from it on, and raises ``REDIRECT_REPLAY`` to its PC, complete or not
   * - CSR access that writes, FENCE.I, SFENCE.VMA
     - commits, and raises ``REDIRECT_SERIALIZE`` to the next instruction (``pc + 4``, or ``pc + 2`` when compressed)
   * - MRET, SRET
     - commits, and the CSR unit raises the xRET redirect
   * - FENCE, FENCE.I, SFENCE.VMA
     - waits at the head until the LSU reports that no committed store is waiting (``o_store_drained``)
   * - WFI
     - waits at the head until the CSR unit reports a wake-up

A CSR access that only reads (CSRRS or CSRRC with x0, CSRRSI or CSRRCI with a zero immediate) does not redirect.

An interrupt that the CSR unit reports (``i_irq_valid``) is taken in place of the oldest entry once that entry has
been written, complete or not, and gives a trace record with ``trap`` and ``irq`` set. When the oldest entry is an
AMO, LR or SC that the LSU has sent (``i_head_sent``), or a WFI, that entry commits alone and the interrupt goes to
the entry after it.

.. list-table:: ``fl_rob`` ports towards the LSU, recovery and the CSR unit
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``o_commit``
     - out
     - ``commit_reg_t [8]``, the committed micro-ops (C2)
   * - ``o_commit_redirect``
     - out
     - ``commit_redirect_t``, a replay redirect in the cycle of the commit records before it, or a serializing
       redirect one cycle later
   * - ``o_trap_valid``, ``o_trap_irq``, ``o_trap_cause``, ``o_trap_pc``, ``o_trap_tval``
     - out
     - the trap taken at commit, to the CSR unit
   * - ``o_commit_csr``, ``o_commit_mret``, ``o_commit_sret``, ``o_commit_sfence``
     - out
     - the oldest committed entry was a CSR access, MRET, SRET or SFENCE.VMA
   * - ``o_retired``
     - out
     - instructions retired in the cycle, for minstret
   * - ``o_head_closed``
     - out
     - the head will not commit as it is, because an interrupt takes its place this cycle or a redirect waits for
       its flush, so the LSU must not send an AMO, LR or SC from it
   * - ``i_store_drained``, ``i_head_sent``
     - in
     - from the LSU, as its port table gives them
   * - ``i_irq_valid``, ``i_irq_cause``, ``i_wfi_wake``
     - in
     - from the CSR unit
   * - ``i_branch``, ``i_flush``
     - in
     - kill and flush

A kill moves the tail to the entry after the branch, and that alone removes the younger entries, so the entries
carry no branch mask. The group in DS in a kill cycle is dropped, because the killing branch has already executed
and is older than all of it.

Scheduler
---------

Each cluster's scheduler holds 28 entries. An operand on the first-operand lanes of cluster c compares its tag with
the three result tags (ALU 0, ALU 1, load) of cluster c and of cluster c xor 1, and one on the second-operand lanes
with those of c and c xor 2. The neighbor's tags pass through a register before they reach the comparators, so a
neighbor's dependent issues one cycle later than an own-cluster dependent. A micro-op written in DS is also compared
with the cluster's own tags of the previous cycle, which rename did not see.

Select picks up to two ALU micro-ops and one memory micro-op, oldest first. Branches, jumps, AUIPC and CSR accesses
go only to ALU 0, multiplies and divides only to ALU 1. Select first takes the oldest ready micro-op that either ALU
can take, then the oldest that fits the other ALU, and of two plain ALU micro-ops the older goes to ALU 0. A micro-op that must be the oldest issues only at the ROB head. The
cluster has four read lanes, two per operand, given to the selected micro-ops in age order, and a micro-op that finds
no lane for a source is withdrawn in that cycle before its tag is broadcast. A single-cycle result broadcasts its tag
at select, so a dependent in the same cluster issues in the next cycle. An entry is freed at issue, and the payload
is read in RR. A branch kill stays out of the wakeup-select loop: a micro-op killed in its select cycle still uses
its port, its lanes and its tag broadcast in that cycle and is dropped in RR. A multiply or divide whose tag is due
in the cycle of its kill also broadcasts it. Only micro-ops that the same kill removes can name its register.

The kill also stays off the entry fields and the count. A micro-op written in DS takes its entry whether or not the
kill of that cycle removes it, and only its valid bit depends on the kill. The occupancy count that rename reads
is formed for a kill of each checkpoint from the registered masks and the micro-ops in DS, and the kill only chooses
one of these counts, so the count stays exact.

The multiplier of a cluster pair accepts one micro-op per cycle, and the two clusters of the pair take turns of three
cycles each. The operands are registered at the shared unit's input after the bypass in EX, so the three multiplier
stages form the 16 by 16 partial products, add them, and correct the signs. The multiply's tag is broadcast on the
ALU 1 tag three cycles after its select, and ALU 1 selects nothing in that cycle, which keeps ALU 1's write port free
for the product two cycles later. That cycle always falls in the other cluster's turn, so a cluster can select a
multiply in every cycle of its own turn. With shorter turns, each multiply would block a cycle of the cluster's own
turn and the pair would lose part of the multiplier's rate. The divider takes one divide
at a time under the same turns. When it is done, it tells the owning scheduler, which keeps ALU 1 free in that cycle and
broadcasts the divide's tag, and the quotient arrives two cycles later. A multiply killed after its select still
keeps ALU 1 free three cycles later, and a divide result may take that slot, unless the kill comes in that cycle
itself. The divider registers the kill and stops a killed divide one cycle after the kill, so it can still announce
its tag in the cycle of its kill but never writes its quotient after it. The announcement and the multiplier's hold
on the slot leave out the flush as well, so the flush does not reach select through the divider. A flush drops every
pick of its cycle, so a tag announced then is unused. A quotient that leaves in the cycle of the
kill is dropped by the cluster, which tracks the divide's mask itself. A multiply or divide whose destination is
x0 has no effect, so decode turns it into a no-op and every divide result has a real tag. The pair's
``fl_muldiv`` holds only three instances. ``fl_mul`` and ``fl_div`` are the two units, and ``fl_muldiv_route``
counts the turns, steers each request to its unit and returns each result and destination to its cluster's ALU 1.

Entry format
~~~~~~~~~~~~

An entry keeps only what select, the wakeup and execute need. The PC and the predicted next PC are not in the entry.
ALU 0 reads them from the PC table in RR, by the entry's checkpoint. The immediate is kept as decode formed it, in 32
bits, and is sign-extended in EX. Every immediate of the ISA fits: the I, S and B forms (12 and 13 bits), the J form
(21 bits), the U form of LUI and AUIPC (the upper 20 bits over 12 zeros), shift amounts (6 bits), and a CSR access
(the 12-bit address with the 5-bit ``uimm`` above it). The address and data parts of an AMO or SC carry no
immediate.

.. list-table:: Scheduler entry
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``cls``, ``op``
     - 11
     - micro-op class and operation
   * - ``mem_size``, ``mem_unsigned``
     - 3
     - access size and load extension
   * - ``swap``, ``use_imm``
     - 2
     - operand order and immediate select
   * - ``imm``
     - 32
     - immediate, sign-extended in EX
   * - ``src1_valid``, ``psrc1``, ``src2_valid``, ``psrc2``
     - 20
     - sources, also the wakeup comparator inputs
   * - ``rd_valid``, ``prd``
     - 10
     - destination, also the broadcast tag
   * - ``rob_id``
     - 9
     - ROB position and age
   * - ``bmask``
     - 16
     - branch mask, cleared as branches resolve
   * - ``ckpt``
     - 4
     - own checkpoint of a branch, jump or AUIPC, and the PC table index
   * - ``lq_id``, ``sq_id``
     - 14
     - load and store queue positions
   * - total
     - 121
     -

Beside the payload, each entry has a valid bit, two ready bits, the must-be-oldest bit and five port-class bits, and
the scheduler keeps one age bit per pair of entries.

The payload is held in ``fl_sched_payload``, which is built from four bit slices (``fl_sched_payload_slice``) and
contains only their connections. The branch mask has a slice of its own, 16 bits wide, and it is the only slice that
clears bits as branches resolve. The other 105 bits are split into three equal slices of 35 bits, which ignore the
clear. Every slice holds its bits of all 28 entries, selects its own write port for each written entry and reads
its bits for the three granted reads, so the slicing adds no register stage.
The widths and the place of the mask are named in ``fl_pkg`` (``SCHED_BMASK_LOW`` and ``SCHED_FIELD_SLICES``), and
the payload checks at elaboration that the mask sits where they place it. Each slice is laid out as a unit of its
own.

The other entry bits, the age bits, the requests, the grants and the multiply tag delay are in ``fl_sched_state``.
``fl_sched_dispatch`` compacts the cluster's micro-ops onto the four write ports, places them in free entries,
decodes the kill and keeps the occupancy count, which must sit beside the compaction to meet the clock. ``fl_sched`` itself only connects these units with select and two wakeup arrays
(``fl_wakeup``). The array of the entries compares each operand with six tags. The array of the four micro-ops being
written also compares their own-cluster operands with the cluster's own tags of the previous cycle.

Register file and bypass
------------------------

A subset is two copies of 88 by 64 bits. Copy A serves the first-operand lanes of the two clusters that read the
subset and copy B their second-operand lanes, so each copy has four read ports. A read index past the subset's last
row reads zero. Each copy has three write ports, the ALU 0, ALU 1 and load results of the subset's own cluster. The
copy is a latch array. Each row is written through a gated clock from the clock-gate wrapper, with the write data
taken from the result flops, so no bit cell carries a hold mux.

A row is written in the high phase. In the cycle before the write, the cluster sends the destination of each write
port (``o_write_dest``), and every slice of the copy decodes the destinations into row enables, which each row's
gate samples in the low phase. At the next rising edge the row opens, the result flops (``o_write``) launch the data,
and the row closes at mid-cycle with the data settled. A read path therefore starts at a rising edge and has the whole cycle, and a row
closes half a cycle before the next data can change.

.. list-table:: Destinations sent a cycle ahead
   :header-rows: 1

   * - Write port
     - Destination in the cycle before the write
   * - ALU 0
     - the micro-op in EX that writes a register (ALU, CSR access or jump)
   * - ALU 1
     - the ALU micro-op in EX, or else the product in the multiplier's last stage or the quotient leaving the divider
       (``o_result_dest`` of ``fl_muldiv``)
   * - Load
     - the load result that the LSU's write-back sends to the cluster

The destinations leave out the kill and the flush of their own cycle, because the kill is one of the latest signals
of the back end and would otherwise reach every row enable. A micro-op killed in that cycle still opens its own row,
and because its result is not written, the row takes zero. No surviving micro-op can see this. Every micro-op that
names the register as a source is younger than its producer and is removed by the same kill or flush, and the
register goes back to its free list, so its next producer writes it before anyone reads it. The row changes only
in the cycle in which the killed result would have been written. The copy checks that every write had its
destination in the cycle before, and that no two destinations of one cycle name the same row.

A copy is built from four bit slices of 16 bits each (``fl_regfile_slice``, with the width ``REGFILE_SLICE_W`` in
``fl_pkg``). A slice contains the row latches, row clock gates and read multiplexers of its bits, and it decodes the
destinations and write indexes into rows itself. The decode is therefore repeated in every slice, which costs little
next to the latches and leaves the copy with nothing but connections. The slice is laid out as a unit of its own, a
quarter of the size of the whole copy. ``XLEN`` must be a multiple of the slice width, which the copy checks at
elaboration.

A producer that executes in cycle p writes the register file in p+1. Its value reaches an own-cluster dependent in
p+1 through the first bypass stage and in p+2 through the second, and reaches the neighbor in p+2 through the
neighbor's copy of the second stage. From p+2 on the register file has it, so the register file may return either
value in the cycle it is written.

Branch resolution and recovery
------------------------------

Every branch, jump and AUIPC takes a checkpoint in R. Steering ends a group after its first branch, so a group holds
at most one. Rename gives the branch the lowest-numbered free checkpoint, and every micro-op renamed after it carries
that checkpoint's bit in its branch mask until the branch resolves. A group whose branch finds every checkpoint live
waits in R. In the cycle after R, the checkpoint store (``fl_ckpt``, inside ``fl_recover``) saves the map table and
the four free-list heads as the group left them, the LQ and SQ tails after the group, and the branch's own mask.

The branch unit on ALU 0 computes the actual next PC of every branch and jump (the JAL and JALR targets included)
and compares it with the predicted one. An AUIPC also resolves there, always as correctly predicted, which frees its
checkpoint. The resolution leaves the cluster's output register at the end of EX, so the recovery unit sees every
resolution in the cycle after the branch executes and acts on it in that cycle.

A branch that resolved correctly puts its checkpoint in ``clear``. Every queue removes the bit from its masks and
rename frees the checkpoint. Up to four branches clear in one cycle.

When one or more branches mispredict in the same cycle, the recovery unit takes the oldest by ROB age, reads its
checkpoint and, in that cycle, raises the kill and the redirect. Correct branches younger than it are not cleared,
because the kill frees their checkpoints. For a branch in EX in cycle t the sequence is:

.. list-table:: Mispredict timing
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - the branch executes in EX
   * - t+1
     - ``fl_recover`` picks the oldest mispredict, broadcasts the kill and drives the redirect. Every micro-op whose
       mask has the branch's bit is removed, and the decode queue and the steering group are emptied. The map
       table, the free-list heads, the steering vectors and rename's live-checkpoint mask are loaded from
       the checkpoint at the end of the cycle.
   * - t+2
     - rename can take a group with the restored state, and the front end offers the first bundle of the correct
       path, which is decoded
   * - t+3
     - steering
   * - t+4
     - the first correct-path micro-op is renamed

The ROB tail moves to the entry after the branch, and the LQ and SQ tails move to ``lq_tail`` and ``sq_tail`` of
the broadcast. Everything in D, S and R is younger than any branch in EX, so those stages are emptied without a
mask check. The group in DS is dropped by its mask.

A younger mispredict that resolves first redirects the front end at once. When the older one resolves later, it
kills the younger path in turn and redirects again, so the oldest always wins. A branch on the killed path that is
in EX during the kill is dropped by its cluster and never reaches the recovery unit.

.. list-table:: ``branch_bcast_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``clear``
     - checkpoints whose branches resolved correctly, whose bits are cleared from every mask
   * - ``kill``, ``kill_id``
     - a mispredicted branch, which kills every micro-op whose mask has bit ``kill_id``. ``kill_id`` is not gated
       and has no meaning without ``kill``.
   * - ``rob_id``
     - the mispredicted branch, so the ROB tail moves to the entry after it
   * - ``lq_tail``, ``sq_tail``
     - the load and store queue tails just after the mispredicted branch

PC table
~~~~~~~~

The PC table (``fl_pc_table``) holds one entry per checkpoint with the PC, the predicted next PC and the compressed
bit of the checkpoint's owner. The group in DS writes the entry of its checkpoint, and ALU 0 of each cluster reads
one entry in RR, addressed by the ``ckpt`` field of its issued micro-op. The table therefore has one write port and
four read ports, and its read is a 16-to-1 mux after the scheduler's payload read, beside the register-file read.
The value goes straight into the EX register, where the branch unit and the AUIPC adder of ALU 0 take it.

A checkpoint is given out again only after its owner has resolved or been killed, so an entry is never rewritten
while a live micro-op names it. A group that is killed in DS still writes its entry, which is harmless because its
checkpoint was allocated after the killing branch. The entries are not reset, because only the owner of a live
checkpoint reads its entry.

AUIPC takes a checkpoint only to own a PC table entry. Like a branch, it ends its rename group and waits in R while
every checkpoint is live, and only ALU 0 can run it.

Redirects decided at commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flush (``i_flush`` of every unit) empties every speculative queue and pipe, and sets rename, the free lists and
the steering vectors to their committed state, which are the retirement map and each list's committed head after the
commits of the same cycle. Both commit redirects come from registers, and the recovery unit raises the flush and
the redirect in the cycle in which they arrive. A redirect decided at commit is older than any mispredict in flight,
so it wins over a mispredict in the same cycle.

.. list-table:: Redirect sources
   :header-rows: 1

   * - Kind
     - Source
     - PC
   * - ``REDIRECT_MISPREDICT``
     - a branch unit
     - the branch's actual next PC
   * - ``REDIRECT_REPLAY``, ``REDIRECT_SERIALIZE``
     - the ROB (``commit_redirect_t``)
     - the replayed load, or the instruction after the serializing one
   * - ``REDIRECT_TRAP``, ``REDIRECT_XRET``
     - the CSR unit (``commit_redirect_t``)
     - the trap vector, or xepc

When both commit redirects arrive in one cycle, the CSR unit's is taken.

Checks
~~~~~~

Each free list asserts in every cycle that every register of its subset is held exactly once, either by the ring
from the committed head to the tail (the in-flight allocations followed by the free list) or by the retirement map.
The recovery unit asserts that at most one mispredict is oldest, that a killed checkpoint is never cleared in the
same cycle, and that no branch younger than a kill resolves in the next cycle. Rename asserts that every killed or
cleared checkpoint is live.

``make top-mispredict`` measures the restart on two looping programs with a front end that answers on the next
cycle, and fails when rename state takes more than 2 cycles. A restart in which the first correct-path group waits
in R for room (ROB entries still held by older micro-ops, for example) is reported apart.

.. list-table:: Measured restart (``make top-mispredict``)
   :header-rows: 1

   * - Figure
     - Cycles after the branch executes
   * - rename can take a group with the restored map and free lists
     - 2
   * - the first correct-path micro-op is renamed
     - 4

Load-store unit
---------------

The load-store unit (``fl_lsu``, with ``fl_lq`` and ``fl_sq``) follows the rules of the load-store ordering chapter,
which were model-checked before its RTL was written. Loads and stores take their LQ and SQ entries in R, in program
order, in the same cycle as their ROB entries, and the LSU writes the entries from the group in DS. A load or LR
holds an LQ entry. A store, and the address part of an AMO or SC, hold an SQ entry. Every other micro-op records the
tails at its position, so the data part of an AMO or SC names the SQ entry of its address part, and a branch names
the tails that a kill restores.

.. list-table:: ``fl_lsu`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``o_lq_tail``, ``o_sq_tail``
     - out
     - ``lq_id_t``, ``sq_id_t``
     - next entry to allocate, registered
   * - ``o_lq_free``, ``o_sq_free``
     - out
     - ``lsq_count_t``
     - free entries, registered
   * - ``i_alloc_valid``
     - in
     - ``logic``
     - rename allocates a group in R (the ROB allocation valid)
   * - ``i_lq_alloc_count``, ``i_sq_alloc_count``
     - in
     - ``count_t``
     - entries the group takes
   * - ``i_dispatch_valid``, ``i_dispatch_slot_valid``, ``i_dispatch_uop``
     - in
     - as the ROB
     - the group in DS
   * - ``i_agu``
     - in
     - ``agu_t [4]``
     - memory micro-op of each cluster in the cycle after its EX
   * - ``o_tlb_req_valid``, ``o_tlb_req``, ``i_tlb_resp``
     - both
     - as the top
     - DTLB lanes, lane c serving cluster c
   * - ``o_dc_req_valid``, ``i_dc_req_ready``, ``o_dc_req``, ``i_dc_resp_valid``, ``i_dc_resp``
     - both
     - as the top
     - cache lanes, shared by loads, atomics and the store drain
   * - ``o_load_wakeup``
     - out
     - ``wakeup_t [4]``
     - tag of a load result for cluster c, which is the subset of its destination
   * - ``o_load_result``
     - out
     - ``result_t [4]``
     - the value, exactly two cycles after its tag
   * - ``o_complete``
     - out
     - ``complete_t [4]``
     - completion of memory micro-ops, with exceptions and replay marks, from a register
   * - ``i_rob_head``
     - in
     - ``rob_id_t``
     - oldest live micro-op
   * - ``i_commit``
     - in
     - ``commit_reg_t [8]``
     - committed micro-ops, whose ``load`` and ``store`` bits retire LQ and SQ entries
   * - ``o_store_drained``
     - out
     - ``logic``
     - no committed store is waiting or outstanding
   * - ``o_head_sent``
     - out
     - ``logic``
     - the AMO, LR or SC at the ROB head has been sent to the cache
   * - ``i_head_closed``
     - in
     - ``logic``
     - the ROB's ``o_head_closed``: the head atomic must not be sent in this cycle
   * - ``i_mem_ctx``
     - in
     - ``mem_ctx_t``
     - privilege, SUM, MXR and satp fields for the DTLB
   * - ``i_branch``, ``i_flush``
     - in
     - ``branch_bcast_t``, ``logic``
     - kill and flush

A load result goes out on the load port of the cluster that owns its destination subset, one per cluster per cycle.
Its tag is broadcast two cycles before the value, as a single-cycle ALU result is broadcast at select two cycles
before it leaves EX, so a dependent in the same cluster executes in the cycle after the value arrives. The LSU never
sends a tag or a value for a micro-op that a kill or flush has removed, because the cluster does not filter them.

The ROB holds FENCE, FENCE.I and SFENCE.VMA at its head until ``o_store_drained`` is high. A replay mark arrives as a
completion with ``replay`` set, possibly after the load has completed. When the marked entry reaches commit, the ROB
commits nothing from it on and raises a ``REDIRECT_REPLAY`` to that entry's PC, which flushes the back end.

Memory pipes
~~~~~~~~~~~~

Each cluster feeds one pipe of three stages. A pipe whose cluster sends nothing in a cycle takes an LQ or SQ entry
that must pass again instead, so a retry never holds up a cluster.

.. list-table:: Pipe stages
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - the ``agu_t`` of the cycle after EX, kill check, byte lanes and split, DTLB lookup of the first doubleword (or
       of the second one for an access that crosses a page)
   * - T
     - DTLB answer, fault and miss decision, store address and data written to the SQ, byte overlap of every
       older store with the load and the pick of the youngest, registered in the SQ
   * - S
     - youngest overlapping older store and its data from the SQ, store check of the younger loads, cache request on
       the pipe's own lane. The request is offered even when a kill or flush removes the load in that cycle, and
       the accept and the response of such a request are dropped.

A load waits in the LQ and passes again once the SQ sends something when the youngest overlapping store is an AMO
or SC that the cache has not taken, or when an older store writes a byte of the load that the youngest one does
not. A DTLB miss and the second translation of an access that crosses a page also pass again. A
rejected cache request, and a load response that its result buffer had no room for, is sent again from its LQ
entry, oldest first, on a lane that no pipe uses or else on the lane of a younger pipe load, which is rejected in its
place. A load that forwarded bytes and whose first request was rejected, or whose first response was dropped,
searches again instead, because only that request's tag slot held its forwarded bytes. The LQ learns of the rejection from
the registered accepts a cycle later, so such a load counts as passed for one cycle.

The LQ picks the load to search again a cycle ahead and holds it in a register, so the ring's head does not reach
the DTLB request through the pick. The pick takes the live entry with the lowest index among the retry flags of the
current cycle. When the entry on offer is taken, it is left out of the pick, because its flag clears only at the end
of that cycle. A pick that the cycle's kill or flush removes is dropped. A load is therefore offered two cycles after
the event that sets its retry flag, one cycle later than with an unregistered pick.

Cache lanes
~~~~~~~~~~~

Every cycle the lane arbitration in ``fl_lsu_lanes`` chooses up to four requests from these candidates, in this order of
priority: the atomic at the ROB head on lane 0, a forced store on lane 3, the oldest rejected load, the load in S of
each pipe on its own lane, and the drain offers on the lanes left. All but the pipe loads come from registers that
were filled a cycle ahead. The drain offers pass only through the SQ's packing of its offering slots on the way.

.. list-table:: Lane candidates
   :header-rows: 1

   * - Candidate
     - Register
     - Filled from
   * - atomic
     - ``atomic_req_r`` in ``fl_lsu_atomic``
     - the atomic's fields and its data read at the drain pointer, once the older stores are written
   * - drain offers
     - ``slot_r`` and ``slot_offer_r`` in ``fl_sq_drain``
     - the drain window with the accepts of the cycle applied, and which of its slots offer
   * - rejected load
     - ``resend_r`` in ``fl_lq_resend``
     - the oldest passed load with an untaken half, its footprint and the forwarded lanes
   * - pipe load
     - none
     - stage S of the pipe, after the SQ's forwarding answer

The resend pick skips the entry on offer, the entries whose requests were taken in the previous cycle and the
loads being taken back for a lost forward, because the LQ sets a half's ``sent`` flag only a cycle after the cache
takes it. It also skips the loads of a cluster whose result buffer is full, unless a part of the load is already
held there. A kill or flush in the pick's cycle clears the registered candidate.

The lanes' ready reaches only registers in its cycle: the tag pool, the SQ's drain window and ``accepted`` flags,
the atomic's state, and the accept record that the lane arbitration keeps for the LQ (``load_accept_r``) together
with the store event (``event_r`` in ``fl_sq_control``). The LQ sets ``sent``, runs its load order checks and takes back lost forwards from
that record in the next cycle, and wakes loads that wait for a store from the registered event. A load that
starts waiting in the cycle of an event is woken by the event's register a cycle later.

``fl_lsu`` itself holds connections only. The pipe feed, the commit counts and the fence barrier sit in
``fl_lsu_feed``, the atomic at the ROB head with its request and result in ``fl_lsu_atomic``, and the lane
arbitration with the accept record and the hold of pipe loads whose result buffer is full in ``fl_lsu_lanes``. The
tag pool (``fl_lsu_tags``) ignores cache responses in the first cycle after reset. Each is a layout unit of its
own.

Queues
~~~~~~

The LQ and SQ are flop arrays, because both are searched by address every cycle. Entries are live between the head
and the tail, and both queues keep these pointers in one ring module (``fl_lsu_ring``). A kill sets the tail from ``branch_bcast_t`` and a flush sets the LQ tail to its head and the SQ tail
to its commit pointer, so committed stores keep draining. A micro-op in a pipe is removed the same way, by comparing
its own queue position with the new tail, so no branch mask is kept in the LSU. An access that is split keeps two
doubleword addresses with disjoint byte lanes, and store data is kept rotated into the lanes of its doubleword, so
one word serves both halves.

.. list-table:: Queue entry state
   :header-rows: 1

   * - Queue
     - Field
     - Meaning
   * - LQ
     - ``passed``
     - the load holds forwarded bytes or has a request pending, accepted or answered
   * - LQ
     - ``need``, ``sent``, ``got``
     - per half: cache bytes are needed, the request was taken, the response reached the result buffer or
       faulted
   * - LQ
     - ``retry``, ``wait_store``, ``hold``
     - the load must pass again now, after the next SQ event, or once the fence barrier clears
   * - LQ
     - ``replay``
     - an ordering check marked the load
   * - LQ
     - ``forward``
     - byte lanes that the load forwarded, which its later requests leave to the first response
   * - SQ
     - ``accepted``, ``written``
     - per half: the cache took the store, the store's response arrived
   * - SQ
     - ``done_pending``
     - the completion is waiting for a port

Ordering checks
~~~~~~~~~~~~~~~

A store, AMO or SC in S compares its address with every younger load that has passed, and with the loads in S of
all four pipes. A load or LR taken by the cache is compared in the next cycle with every younger load that has
passed, except the loads whose first request was taken in the same cycle. Each of the eight checks is an instance
of ``fl_lq_order`` and its own layout unit. It compares its key (first doubleword, byte lanes of both halves, page
crossing) once with the key of every entry, as the load-store ordering chapter describes, and marks the first
candidate from the LQ head, which is the first one after its own position. The entries are compared in four slices
of 16 (``fl_lq_order_slice``), which synthesis maps once for all eight checks. The check's compare side, the
match with loads that the pipes write in the same cycle and the pick of the first candidate sit in
``fl_lq_order_mark``, so ``fl_lq_order`` holds connections only. The load checks leave out the loads written in
the same cycle. Their instances clear the parameter ``UPDATES`` of ``fl_lq_order_mark``, which then ignores its
update ports and is laid out as a variant of its own. A mark reaches the ROB with the
load's completion, or on its own if the load completed before it. Marks that go on their own leave one per cycle on
the LQ's side port, oldest load first, ahead of load faults, and take a free port ahead of store completions. A store completes a cycle after its address is
written. By then the ROB holds a mark on its victim or on an older load, which flushes the victim.

Load queue structure
~~~~~~~~~~~~~~~~~~~~

The LQ is built from modules that can each be laid out on their own. The fields written in DS sit in eight banks,
chosen by the low three bits of the entry index. The loads of one dispatch group hold consecutive entries, so each
bank takes at most one of them per cycle and has a single write port. This holds when ``LQ_DEPTH`` is a multiple of
eight, and at any other depth each entry selects its writer from the eight slots instead. The fields written by the
pipes (footprint, virtual address and forwarded lanes) are split into slices of one module, ``fl_lq_address``, with
one write port per pipe. The entry state and the picks that start a search again or send a replay mark sit in
``fl_lq_status``, and the resend and fault picks in ``fl_lq_pick``. The picks give entry indices, and each field
module reads its own bits at those indices. No entry holds load data.

A pass in S writes these fields and the entry state whatever the kill or flush of its cycle, because the branch
broadcast reaches the LSU late and would otherwise gate every write enable of the queue. The pipe's ``staged`` bit
gives these writes. Its ``valid`` bit, which includes the kill, still gates the registered passes in
``fl_lq_arrival`` (the fully forwarded pass and the forwarding pass that waits for its accept), because their bytes
go on to a result buffer. A removed load's entry is no longer live, and every reader of an entry either requires it
to be live or follows a pass of the entry's current load, which writes the field again. Rename allocates nothing in
a kill or flush cycle, and the allocation clears the entry state, so a write to a removed load's entry reaches no
later load.

.. list-table:: LQ modules
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``fl_lq``
     - 1
     - connections only
   * - ``fl_lsu_ring``
     - 1
     - head, tail, free count and entry classes
   * - ``fl_lq_fields``
     - 1
     - ROB id, destination, size, sign, LR flag and SQ bound written in DS, with the head match of every entry, read
       at the retry, resend and side-port entries
   * - ``fl_lq_address``
     - 16
     - six 21-bit slices of the footprint with the retry and resend reads, eight byte slices of the virtual address
       with the retry and side-port reads, the access offset with the resend read, and the forwarded lanes
   * - ``fl_lq_status``
     - 1
     - entry state, the registered retry pick and the replay-mark pick
   * - ``fl_lq_pick``
     - 1
     - the resend pick and the fault pick
   * - ``fl_lq_resend``
     - 1
     - the entries that the resend pick skips and the registered resend candidate with its destination
   * - ``fl_lq_arrival``
     - 1
     - the registered fully forwarded passes, placement of the load bytes on the cache lanes, the join of split
       responses, the registered carrier of each lane and the loads taken back, the merge of the result buffers'
       registered lane accepts into each lane's outcome in the next cycle, the hold of pipe loads of a full
       cluster, and the finished passes whose forwarded lanes are kept
   * - ``fl_lq_keys``
     - 1
     - decoded accepts, order-check keys and the merge of the eight checks' marks
   * - ``fl_lq_side``
     - 1
     - the retry record and the side-port record, and whether the side port took a replay mark or a fault
   * - ``fl_lq_order``
     - 8
     - connections of one order check each
   * - ``fl_lq_order_slice``
     - 32
     - the compare of one check with 16 entries
   * - ``fl_lq_order_mark``
     - 8
     - the compare side of one check, its match with the loads written in the cycle (store checks only, set by
       the parameter ``UPDATES``), and the pick of the oldest candidate

No LQ field sits behind the RAM wrapper. Each field is read at several indices in the cycle of its pick (retry,
resend and side port), and the order checks read the footprint of every entry.

Stores
~~~~~~

The SQ keeps the four oldest committed stores that the cache has not fully taken in a registered window of
slots, starting at its drain pointer, with the halves of each that are still open. Every store in the window with
an open half is offered, one half of a split store at a time. A store is held back while an older store in the
window has an open half that shares a byte with either of its halves. The slots that offer are registered with the
window, and the offers are packed from these registers oldest first at the start of the next cycle. They are placed
on the lanes that no load or resent load uses, so a burst of stores drains at up to four per cycle.

The window and the flags of the slots that will offer in the next cycle are built in the current one. Four reads at the entries behind the
window, at ``fill_r``, line up with the slots as eight sources, and each source is compared with the three that
follow it. None of this waits for the lanes' ready. When the accepts arrive, the slots with no open half left at
the front are dropped, the drain pointer steps past them, and the window shifts by that count, taking the sources
behind it. A store taken in one cycle is therefore never offered in the next, and the window refills without a
gap. The packing is left for the next cycle because the accepts arrive late, after the lane arbitration that follows
the loads' forwarding answer. With the packing ahead of the registers, ``make synth`` gave the offer registers a
setup slack of −89.5 ps at the slow corner, and with the packing after them it gives the slot registers
+136.1 ps. An atomic entry enters with no open half and is stepped past. The head frees up to four written stores per
cycle.

The oldest offer is forced onto lane 3, even over a load, when it has waited 16 cycles, when the SQ is at least half
full, or when an AMO, LR, SC or FENCE at the ROB head waits for the drain. The last condition is registered in
``fl_lsu_lanes``, so it forces the lane from the cycle after the wait begins until the cycle after it ends. It
follows the ROB head and the commit records, which reach the LSU late, and the forced lane decides the drain
accepts that refill the SQ's window.

Store queue structure
~~~~~~~~~~~~~~~~~~~~~

The SQ is built from modules that can each be laid out on their own, and ``fl_sq`` only connects them. An entry keeps
its translated address as a first page, a second page and a page offset. The second doubleword of a split store lies
at the next page offset, in the first page unless the store crosses a page, so the second page equals the first for
every store that does not cross one. The byte lanes, the split flag and the page crossing follow from the low address
bits and the size, and are not stored.

Every pipe has its own search module. In T it compares the load with every older store whose address is known and
picks the youngest entry with any overlap, by ring position relative to the load's SQ bound. Each entry compares its
first page and its second page with the load's once each, and its page offset with the load's offset and the two
offsets next to it. Equal offsets pair the first halves and the second halves of the two accesses. Offsets one apart
pair the second half of one with the first half of the other, and that pair takes the second page compare when the
access that owns the second half crosses a page, and the first page compare otherwise. A half that the cache has
taken is left out. The search registers the one-hot select of the pick, its byte lanes and whether another hit
writes a byte that the pick does not, so in S the pick only reads the data slices and the entry's atomic flag, ahead
of the pipe's cache request. The SQ then returns one ``forward_t`` per pipe with the picked store's bytes, their
lanes and a wait flag. The wait flag is set when another older store writes a byte of the load that the picked one
does not, or when the picked entry is an AMO or SC.

Until an entry has been translated whole, its second page and the top bits of its low slice hold the virtual page
number, because a retry sends the store through the pipe again from its virtual address. A faulting entry keeps its
faulting address there for ``tval``. A store that crosses a page is translated in two passes, and its second page
takes the physical page only in the pass that completes it, after which the entry never passes the pipe again.
The SQ therefore keeps no separate virtual address.

The pipes write the micro-op fields and the data together with the address, because neither is read before the
entry's first pass. Each entry therefore selects among four writers instead of the eight dispatch slots. A store's
data is written on its first pass only, and a retried store goes through the pipe again without it. The drain
window holds consecutive entries. At a depth that is a multiple of four, each window entry lies in a different bank
of the entries equal modulo four, so each bank of an address or data slice is read once. At any other depth every
window read selects from all entries. No SQ field sits behind the RAM wrapper, because the pipes write up to four
entries of each field per cycle and the wrapper has one write port.

The entry to translate again is picked a cycle ahead and held in a register, so the queue's tail does not reach the
DTLB request through the pick. The pick is made from the retry flags that the next cycle will hold, with this
cycle's passes, retry take and freed head entries applied, and the waiting entry with the lowest index is offered.
An entry is therefore offered in the cycle after the pass that sets its flag. A kill or flush is left out of the
pick, to keep the branch broadcast off its priority encoder, so no retry is offered in the cycle after a kill or
flush.

.. list-table:: SQ modules
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``fl_sq``
     - 1
     - the connections of the modules below, with no logic of its own
   * - ``fl_lsu_ring``
     - 1
     - head and tail pointers, the free count and the live and allocated entries
   * - ``fl_sq_control``
     - 1
     - commit pointer, entry state, the size and atomic flag of every entry, the head's free count, the
       completion pick and the delayed data parts
   * - ``fl_sq_drain``
     - 1
     - drain pointer, registered window of four slots and their offers, the refill pointer, the overlap checks
       between slots and the forcing age
   * - ``fl_sq_retry``
     - 1
     - retry flags and the registered retry pick
   * - ``fl_sq_search``
     - 4
     - page and offset compares and byte overlap per entry (T), youngest pick and merged lanes (S)
   * - ``fl_sq_footprint``
     - 1
     - the writes of the three address slices, the translated halves of every entry, the offset, lanes and split
       of every entry, the footprints rebuilt for the drain window and the retry read, and the retry and
       completion addresses
   * - ``fl_sq_address``
     - 3
     - the first page and the second page of 44 bits, and the low slice of page offset, byte offset and the top
       8 bits of the virtual address, each with the drain window read and one or two reads by index
   * - ``fl_sq_fields``
     - 1
     - micro-op fields written by the pipes, with the retry and completion reads
   * - ``fl_sq_data``
     - 2
     - one 32-bit slice of the store data, with a forwarding read per pipe and the drain window read
   * - ``fl_sq_window``
     - 5
     - the banked drain window read, one in each address and data slice

``make synth-unit UNIT=fl_sq`` at default sizes gives the cells below for one instance of each module, 223,433 cells
in all, and a worst setup slack of 754.2 ps at the slow corner before placement. The worst path runs from the ring's
tail through the completion pick to ``o_done``. The worst path to a register, at 857.8 ps, runs through the window
reads and the overlap check to the drain offers. ``make synth-unit UNIT=fl_lsu_pipe`` gives 3,769 cells
and a worst setup slack of 1,074.8 ps.

.. list-table:: SQ cells from ``make synth-unit UNIT=fl_sq``
   :header-rows: 1

   * - Module
     - Cells per instance
   * - ``fl_sq`` (without its submodules)
     - 0
   * - ``fl_lsu_ring`` (48 entries)
     - 1,242
   * - ``fl_sq_control``
     - 18,361
   * - ``fl_sq_drain``
     - 20,539
   * - ``fl_sq_retry``
     - 1,264
   * - ``fl_sq_search``
     - 14,571
   * - ``fl_sq_footprint``
     - 6,640
   * - ``fl_sq_address`` (with its window read)
     - 21,939 (first page), 25,524 (second page), 11,621 (low slice)
   * - ``fl_sq_fields``
     - 15,513
   * - ``fl_sq_data`` (with its window read)
     - 21,253
   * - ``fl_sq_window``
     - 4,454 (page slices), 3,282 (data slices), 1,328 (low slice)

The logic of every module is under the 40,000 cells of one layout run. ``fl_sq`` holds only the connections of its
units, so every SQ cell is in a layout run. The ring is laid out at each queue's depth, and each address and data
slice is laid out with its window read.

Each pipe writes at most one data entry per cycle. The data part of an AMO or SC is written into the SQ a cycle after
it leaves stage A, when the slot behind it in its pipe is empty, and its completion is sent from there. The atomic
sent at the ROB head reads its data at the drain pointer, because once the SQ holds no committed store its entry is
the oldest and the window is empty. The LSU registers the atomic's request in the cycle before it can be sent, so
the SQ passes a data part written in that cycle straight through.

Atomics and fences
~~~~~~~~~~~~~~~~~~

An AMO, LR or SC issues only at the ROB head, so the LSU keeps at most one of them. The data part writes its value
into the SQ entry of its address part and completes from there. The address part is translated like a store, and
once the SQ holds no committed store it is sent on lane 0 with the highest priority. Its response gives the value
for ``rd``, which goes out on the load port of its cluster ahead of any load.

FENCE, FENCE.I, SFENCE.VMA and an AMO, LR or SC with ``aq`` set raise a barrier when they are dispatched. Loads
younger than the oldest of them wait before their search until the youngest of them has left the ROB. The LSU keeps
only the oldest and the youngest, so once the oldest has left, every load behind the ROB head waits, and the load
at the head never does. A load between two barriers therefore never waits for the younger one. A kill that removes
only some of them keeps the barrier until the killing branch leaves the ROB.

Results and latency
~~~~~~~~~~~~~~~~~~~

Load data never enters the LQ. A load response goes from the cache tag pool, where the forwarded bytes that the tag
slot records are merged in, straight to the result buffer of the load's cluster (``fl_lsu_result``, one per cluster
in ``fl_lsu_writeback``). The tag slot also records the load's destination, ROB id, size, sign and access offset
when the cache takes the request, from the pipe or from the resend register. In every cycle the tag pool reads the
LQ fault flag at the entry that each slot names, and a response selects its slot's flag by tag. A slot names the
entry of a request taken in one cycle from the next cycle on, and the LQ's fault flags include the errors of the
previous cycle's responses (see below), so a response in the next cycle, the other part of a split load among them,
sees the flag of its own load. A response therefore reads its tag slot and no LQ field on its way to the result
buffer. A load that forwards every byte is registered at the end of S together with the destination,
ROB id, size and sign that its micro-op carries through the pipe, and in the next cycle it takes a cache lane that no response uses. If no lane is left, or its buffer has no room, it
searches again, and it counts as passed in the cycle between. When both parts of a split load answer in one cycle,
the lower lane carries them together.

Each result buffer has one entry per cache lane (four), because up to four results for one cluster can arrive in a
cycle and the buffer sends one. An arrival whose load already has an entry, the second part of a split load, merges
its bytes into that entry, and the entry is finished once every part that needs cache bytes has arrived. Any other
arrival takes a free entry, lowest lane first. Entries freed in a cycle are given out from the next one. The buffer
registers which lanes it took, and the LQ reads that answer in the next cycle.

.. list-table:: Result buffer rules
   :header-rows: 1

   * - Case
     - Outcome
   * - arrival finds no free entry
     - dropped, its ``sent`` bit cleared, and the half is sent again from its LQ entry
   * - dropped arrival carried forwarded bytes
     - dropped, the load's ``passed`` bit cleared, and the load searches the SQ again
   * - buffer full
     - the resend pick skips that cluster's loads of which no part has arrived yet, and a pipe load of that
       cluster does not offer its request, which counts as rejected
   * - cache error
     - the load faults and any part already in the buffer is removed
   * - load killed or flushed
     - its entry is removed at the end of the kill or flush cycle. An arrival for it in that cycle takes a free entry
       as usual, and that entry is left empty, so the kill never decides whether an arrival is kept.
   * - atomic result, or a mark or fault waiting on the LQ side port (cluster 0 only)
     - the buffer does not send in that cycle

The LQ records the outcome of a load response in the cycle after the response. Whether a result buffer kept an
arrival is known only at the end of the response's cycle, after the tag slot read, the join of split parts and the
buffer's match, and spreading that answer over every LQ entry did not fit in the cycle. The answer is therefore
registered where it is made, and the cache response reaches an LQ register only through the tag pool, or through the
tag pool and ``fl_lq_arrival``. Each records this:

.. list-table:: Registers of a response's outcome
   :header-rows: 1

   * - Unit
     - Registered per response lane or pipe
   * - ``fl_lq_status``
     - the entry, the half, and the forwarded, error and fault flags of each load response
   * - ``fl_lsu_result``
     - the lanes that the buffer kept
   * - ``fl_lq_arrival``
     - the lane that carried each response, which lanes carried an arrival, and per pipe the forwarding pass whose
       request was not taken, the fully forwarded pass that found no lane, and the lane of one that found one

In the next cycle ``fl_lq_arrival`` merges the four buffers' answers into the outcome of each response lane and of
each pass taken back. Every reader then gets the entry flags with these records applied, and the flags take them at
the end of that cycle, with that cycle's own updates on top. The flags concerned are these:

.. list-table:: Entry flags read with the previous cycle's records
   :header-rows: 1

   * - Flag
     - Set or cleared by a record
     - Read by
   * - ``sent``
     - cleared by a dropped response
     - resend pick, readiness for the load order checks, the response check
   * - ``got``
     - set by a kept response
     - resend and fault picks, the last-part test of an arrival, the response check
   * - ``passed``, ``need``
     - cleared by a pass taken back, ``passed`` also by a dropped response with forwarded bytes
     - order checks (``passed``), resend and fault picks, the last-part test of an arrival (``need``)
   * - retry
     - set by the same two events
     - retry pick
   * - fault, second-part fault, cause
     - set by a response with an error, which a buffer always keeps
     - resend and fault picks, the side port, the tag pool's fault read

Every pick, completion and order check thus reads the state that it read when these flags were written at the end
of the response's own cycle, and the load-to-use latency is unchanged. A kill, flush, drop or second response in the
next cycle meets the recorded state, as before. A record whose entry is allocated in the response's cycle is
dropped, because the allocation clears the entry. The fault flags are set from the error alone, because an error
arrival is discarded and so always kept, and the tag pool's read of them then does not wait for the buffers' answer. When the drop of a response and the accept of its request are
reported in one cycle, which a cache that answers in the cycle after the take can cause, the drop clears the
``sent`` flag whatever the lanes of the two, so the half is sent again.

A load that is split and forwarded bytes sends its second part only after its first response has arrived, so a
dropped first response never leaves the other part outstanding. A part already in a buffer never needs a new entry,
which is why a full buffer still lets its second part go. Pipe loads of a full cluster are held back because their
responses would be dropped, and while they were sent, a buffer holding four first halves could keep the oldest
resend losing its cache bank to them in every cycle (``top-lsu-forward``, ``mem_sizes`` with an all-hit cache).

Each cluster sends one finished entry per cycle (W), taking the entries in turn from the one after its last pick. The
tag leaves in W, the bytes are aligned and extended in W+1, and the value leaves in W+2. The completion is chosen in
W+2 and leaves from a register in W+3, the cycle of the cluster's register write. Completions of stores, data parts,
faults of atomics, load faults and late replay marks are chosen in the same way, on the ports that no load
completion uses in that cycle, so every completion reaches the ROB a cycle after the LQ, the SQ or the atomic logic
gives it up. A completion whose micro-op is killed or flushed in the cycle it is chosen is not registered.
These stages and the completion registers sit in ``fl_lsu_complete``, which also keeps cluster 0's buffer waiting
while the LQ's side port has a replay mark or a fault to send. ``fl_lsu_writeback`` holds only the four result buffers
and that unit. The LQ merges the buffers' lane accepts in ``fl_lq_arrival``.

.. list-table:: Load-to-use latency, all hits
   :header-rows: 1

   * - Event
     - Cycle
   * - load in EX
     - e
   * - A, T, S (request taken)
     - e+1, e+2, e+3
   * - response, with a cache that answers in the next cycle, into the result buffer
     - e+4
   * - tag broadcast (W)
     - e+5
   * - dependent in the same cluster in EX
     - e+8

A dependent in the load's own cluster therefore executes 8 cycles after the load, and one in a neighbor cluster 9
cycles after it.

The ``lsu_load_stream`` case of ``make test-lsu`` measures 4.00 independent all-hit loads per cycle, with the tag
4 cycles and the value 6 cycles after address generation, the same as when the LQ held the load data and as
before the LQ recorded responses a cycle late.

Faults
~~~~~~

A DTLB page fault gives cause 13 for a load or LR and 15 for a store, AMO or SC, and a DTLB access fault or a cache
error gives 5 or 7. A misaligned AMO or SC gives cause 6 and a misaligned LR cause 4, without a lookup. The tval is
the address of the access, except when only the second part of a split access faults, which reports the first byte
of that part (the next aligned doubleword, which is the start of the next page for a page fault). When the second
part of a load gets a cache error before its first part has been answered, the load keeps sending the first part
and waits for its response, and an error there reports the address of the access. A cache error on a committed
store is dropped, because no precise exception can be raised after commit.

A faulting load completes on the LQ's side port, oldest first, when no replay mark waits. The virtual address is
read there, once, so the load ports carry no address.

Port rules
~~~~~~~~~~

These rules hold at the ``fl_lsu`` ports, and the unit testbench checks them.

#. ``o_lq_tail``, ``o_sq_tail`` and the free counts in a cycle include every allocation, commit, kill and flush of
   the cycles before it. After reset the free counts equal the depths.
#. A kill or flush removes micro-ops at the end of its cycle. In that cycle the LSU may still send a tag, a value
   or a completion for them, and it sends nothing for them afterwards. A value always follows its tag by exactly
   two cycles unless the micro-op was removed in between.
#. A load completes in the cycle after its value. A faulting load sends no tag or value and completes with its
   exception. A replay mark names an LQ holder that is live.
#. Only the data part carries AMO and SC data. The data field of an address part and the address of a data part
   are ignored.
#. Rename allocates nothing in a kill or flush cycle. The group in DS is not presented in a flush cycle, and in a
   kill cycle it is presented and partly killed.
#. ``o_head_sent`` is high from the cycle after the cache takes the head AMO, LR or SC until it leaves the head.
#. ``o_store_drained`` is low in the cycle of a commit record with ``store`` set, and afterwards while a store
   committed in an earlier cycle has no response.
#. The drain age counts the cycles in which the oldest committed store waits without being taken. After 16 of
   them the store is forced onto lane 3, so it is presented within two more cycles.
#. AMO.W and LR.W return the old word sign-extended, and SC returns 0 on success and 1 on failure.

CSRs, traps and interrupts
--------------------------

The CSR unit (``fl_csr``) holds the privilege level, mstatus, the M and S trap registers, delegation, the interrupt
enables, the counters and satp. Its registers and their choices are in the interface specification.

A CSR access issues on ALU 0 only at the ROB head, so at most one is in flight and it always reads state that every
older instruction has finished with. Its cluster sends the CSR number in RR (``csr_req_t``, with ``writes`` low when
rs1 is x0 or the immediate is zero). The CSR unit registers the old value and the legality check, so both reach the
cluster in EX (``csr_resp_t``). It also registers the value that a write starts from, which is the old value
except that mip gives only its software-writable bits. ALU 0 writes the old value to ``rd`` and completes the
access, with an illegal-instruction exception when the check failed. The write operand leaves the cluster in WB
(``csr_write_t``), and the CSR unit holds it until the ROB reports the commit (``o_commit_csr``). CSRRS and CSRRC
then set or clear the operand's bits in the kept value, and CSRRW writes the operand. A counter that stepped between
RR and the commit is thus written from the value that ``rd`` received. A flush drops a held operand. A write then
redirects fetch to the next instruction through the ROB, so no younger instruction has seen the old state.

Traps and xRET leave the ROB registered (C2). In the next cycle the CSR unit updates the trap registers, mstatus
and the privilege level, and registers the redirect (``o_trap_redirect``, ``REDIRECT_TRAP`` to the vector or
``REDIRECT_XRET`` to xepc) for the recovery unit. The ROB commits nothing from the trap until the flush comes
back. A trap is delegated to S when the hart is below M mode and the cause's bit is set in medeleg or mideleg. A
vectored trap vector adds four times the cause for interrupts only.

The ROB checks the privilege rules of MRET, SRET, WFI and SFENCE.VMA when the instruction is the oldest, from the
CSR unit's ``o_mret_illegal``, ``o_sret_illegal``, ``o_wfi_illegal`` and ``o_sfence_illegal``. It also gives ECALL
its cause from ``o_priv``, because decode cannot know the privilege at commit.

The interrupt lines are registered once and form the hardware bits of mip. The CSR unit computes the interrupt to
take every cycle from its own registers. An interrupt whose bit is set in mideleg is taken only below M mode, and in
S mode only with SIE set. Any other interrupt is taken below M mode, and in M mode only with MIE set. M-level
interrupts win over S-level ones, and within a level the order is MEI, MSI, MTI, SEI, SSI, STI. The ROB takes the
interrupt as its reorder-buffer section describes. A WFI wakes when any interrupt is pending and enabled in mie,
whatever MIE, SIE and mideleg say.

.. list-table:: ``fl_csr`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_csr_req``, ``o_csr_resp``, ``i_csr_write``
     - in, out, in
     - the CSR access of each cluster's ALU 0, at most one at a time
   * - ``i_commit_csr``, ``i_commit_mret``, ``i_commit_sret``, ``i_commit_sfence``, ``i_retired``
     - in
     - from the ROB's commit outputs
   * - ``i_trap_valid``, ``i_trap_irq``, ``i_trap_cause``, ``i_trap_pc``, ``i_trap_tval``
     - in
     - the trap taken at commit
   * - ``o_trap_redirect``
     - out
     - ``commit_redirect_t`` for a trap or xRET, one cycle after the ROB reports it
   * - ``o_irq_valid``, ``o_irq_cause``, ``o_wfi_wake``
     - out
     - the interrupt to take, and the WFI wake-up
   * - ``o_priv``, ``o_mret_illegal``, ``o_sret_illegal``, ``o_wfi_illegal``, ``o_sfence_illegal``
     - out
     - privilege and the rules of the system instructions, to the ROB
   * - ``o_mem_ctx``
     - out
     - ``mem_ctx_t`` for the LSU, with MPRV applied
   * - ``o_tlb_flush``
     - out
     - the DTLB flush of the top-level port
   * - ``i_irq``, ``i_flush``
     - in
     - interrupt lines and flush

mcycle counts every cycle and minstret adds the ROB's retired count, up to eight per cycle, unless mcountinhibit
stops them. A CSR write to a counter replaces that cycle's step. A read of minstret by a CSR access counts every
older instruction, because the access reaches RR at least two cycles after the older instructions commit.

RAM wrapper and macros
----------------------

Every RAM of the back end sits behind ``fl_ram_1r1w``, which has one write port and one read port on one clock. The
read is synchronous. The row addressed at an edge with ``i_read_enable`` asserted is on ``o_read_data`` in the next
cycle and stays there until the next read. A read of the row written at the same edge returns the new data. A row
that has never been written reads as unknown data.

.. list-table:: ``fl_ram_1r1w`` ports and parameters
   :header-rows: 1

   * - Port or parameter
     - Dir
     - Meaning
   * - ``DEPTH``, ``WIDTH``
     - parameter
     - rows and bits per row
   * - ``ARRAY_BITS``
     - parameter
     - bits of the whole array that this instance belongs to, ``DEPTH * WIDTH`` unless set
   * - ``i_write_enable``, ``i_write_address``, ``i_write_data``
     - in
     - write of one row at the edge
   * - ``i_read_enable``, ``i_read_address``
     - in
     - read of one row at the edge
   * - ``o_read_data``
     - out
     - the row read at the last edge with ``i_read_enable``

An array of at most 4,096 bits is built from flip-flops. A larger one is tiled from the 1R1W register-file macros
that the ASAP7 platform ships. When a unit banks one array over several wrapper instances for their ports, it sets
``ARRAY_BITS`` to the size of the whole array, because the choice is made for the array rather than for each bank.
The wrapper takes the macro shape whose tiling has the least area, splits the depth on the upper address bits, and
splits the width into columns. The last column is padded with zeros, and the write mask is tied to all ones.

.. list-table:: ASAP7 1R1W macros
   :header-rows: 1

   * - Macro
     - Rows x bits
     - Area (Liberty)
     - Read
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 82.4 µm²
     - address and ``ren_in`` sampled at ``rclk``, data 218 ps later
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 229.3 µm²
     - as above
   * - ``fakeregfile_128x64``
     - 128 x 64
     - 275.2 µm²
     - as above

The macros read in one cycle, like the flip-flop array, so the wrapper adds no stage and its 218 ps clock-to-output
leaves most of the cycle to the unit's logic. Their Liberty files leave two things open, and the wrapper and the
models settle them as follows:

- A read of the row being written at the same edge is undefined in the macro. The wrapper keeps the written data in
  ``WIDTH`` flip-flops of its own and returns it for that read, so the units see write-first behaviour.
- The macro output holds while ``ren_in`` is low. The simulation models behave so, and the wrapper relies on it for
  the hold between reads.

.. list-table:: Arrays and their storage
   :header-rows: 1

   * - Array
     - Module
     - Shape
     - Storage
   * - ROB payload, eight banks
     - ``fl_rob_payload``
     - 28 x 143 per bank, 32,032 bits
     - four ``fakeregfile_32x46`` per bank side by side (184 bits, 41 unused), 32 macros
   * - Decode queue, three slices
     - ``fl_decode_queue``
     - 16 banks of 2 x 83 per slice, 7,904 bits in all
     - flip-flops, because a bank holds two rows and a macro 32, so the 32 macros of a slice (2,637 µm²) would take
       more area than its 2,656 flip-flops, and rename reads the head in the cycle that it moves
   * - Branch checkpoints
     - ``fl_ckpt``
     - 16 x 325, 5,200 bits
     - flip-flops, because a restore reads the checkpoint in the cycle in which the mispredicted branch is picked,
       and a synchronous read would add a cycle to recovery
   * - Scheduler entries, LQ, SQ, free lists, map table, ROB status
     - several
     - several
     - flip-flops, because each is written or read at more than one index per cycle, or searched

The models of the macros are in ``rtl/macro``, listed in ``rtl/macro/fl_macro_models.f``. ``make lint``, the tests
and ``make elab`` read them beside ``rtl/fl_backend.f``, and ``make elab`` checks them as ordinary logic. Synthesis
reads only ``rtl/fl_backend.f`` and takes the macros from their Liberty files as blackboxes, so the models are never
synthesized. ``syn/config.mk`` lists the macros' LEF and Liberty files and times them at both corners. The macro
Liberty files have one corner only, so the slow and fast corners see the same macro timing.
