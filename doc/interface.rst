Fleecy-OoO interface specification
===================================

Fleecy-OoO is the out-of-order integer and memory back end of one RV64IMA hart with the Zicsr, Zba and Zbb
extensions and M, S and U privilege modes. The top module is ``fl_backend``. It takes decoded bundles from a front
end, executes them on four clusters, retires up to eight instructions per cycle in program order, and talks to a
data cache, a DTLB and the interrupt lines. This document gives everything seen at its ports, written so that you
can build a testbench from it alone.

Every port is synchronous to the rising edge of ``clk``. The block has one synchronous active-low reset,
``rst_n``, which the data cache and DTLB neighbors share. All types named below come from the package ``fl_pkg``
(``rtl/fl_pkg.sv``), which is part of the interface.

Parameters
----------

The block is shipped as one build with the defaults below. The sizes can be changed for testing within the
ranges given, and the test suite runs the ends of each range.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``SUBSET_SIZE``
     - 88
     - 40 to 128
     - physical registers in each of the four subsets
   * - ``SCHED_DEPTH``
     - 28
     - 8 to 32
     - entries in each cluster scheduler
   * - ``LQ_DEPTH``
     - 64
     - 16 to 64
     - load queue entries
   * - ``SQ_DEPTH``
     - 48
     - 12 to 48
     - store queue entries
   * - ``NUM_CHECKPOINTS``
     - 16
     - 2 to 16
     - branch checkpoints, and the number of used bits of the branch mask

The reorder buffer (224 entries), the width (8), the cluster count (4), XLEN (64), the physical address width (56)
and the number of outstanding cache requests (16) are fixed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk``
     - in
     - ``logic``
     - core clock, 384 MHz target
   * - ``rst_n``
     - in
     - ``logic``
     - synchronous reset, active low
   * - ``i_bundle_valid``
     - in
     - ``logic``
     - a bundle is offered
   * - ``o_bundle_ready``
     - out
     - ``logic``
     - the block takes the bundle this cycle
   * - ``i_bundle_slot``
     - in
     - ``fetch_slot_t [8]``
     - the bundle's eight slots, slot 0 oldest
   * - ``o_redirect_valid``
     - out
     - ``logic``
     - the front end must restart fetch
   * - ``o_redirect_pc``
     - out
     - ``xlen_t``
     - PC to fetch from
   * - ``o_redirect_kind``
     - out
     - ``redirect_kind_e``
     - reason for the redirect
   * - ``o_dc_req_valid``
     - out
     - ``logic [4]``
     - cache request per lane
   * - ``i_dc_req_ready``
     - in
     - ``logic [4]``
     - the cache takes the lane's request this cycle
   * - ``o_dc_req``
     - out
     - ``dc_req_t [4]``
     - request fields per lane
   * - ``i_dc_resp_valid``
     - in
     - ``logic [4]``
     - cache response per lane
   * - ``i_dc_resp``
     - in
     - ``dc_resp_t [4]``
     - response fields per lane
   * - ``o_tlb_req_valid``
     - out
     - ``logic [4]``
     - DTLB lookup per lane
   * - ``o_tlb_req``
     - out
     - ``tlb_req_t [4]``
     - lookup fields per lane
   * - ``i_tlb_resp``
     - in
     - ``tlb_resp_t [4]``
     - lookup result, one cycle after the request
   * - ``o_tlb_flush``
     - out
     - ``tlb_flush_t``
     - DTLB flush for SFENCE.VMA
   * - ``i_irq``
     - in
     - ``irq_t``
     - interrupt lines, level sensitive
   * - ``o_trace_commit``
     - out
     - ``trace_commit_t [8]``
     - committed instructions, slot 0 oldest
   * - ``o_trace_write``
     - out
     - ``trace_write_t [12]``
     - physical register writes

Bundle port
-----------

A bundle transfers in a cycle in which ``i_bundle_valid`` and ``o_bundle_ready`` are both high. The block takes the
whole bundle or none of it. Slots whose ``valid`` is low are skipped, and the valid slots need not be contiguous. The
slots of a bundle, and bundles in the order they transfer, are in program order.

.. list-table:: ``fetch_slot_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - the slot holds an instruction
   * - ``pc``
     - 64
     - address of the instruction
   * - ``word``
     - 32
     - the instruction, already expanded from compressed form
   * - ``compressed``
     - 1
     - the original instruction was 16 bits, so the fall-through and link value are ``pc + 2``
   * - ``pred_npc``
     - 64
     - the front end's predicted address of the next instruction
   * - ``fault``
     - 1
     - fetching this instruction faulted, and ``word`` is meaningless
   * - ``fault_cause``
     - 6
     - the exception cause of the fetch fault (1 access fault, 12 page fault)

``o_bundle_ready`` does not depend on ``i_bundle_valid``. It is low while ``rst_n`` is low, in the cycle in which
``o_redirect_valid`` is high, and while the decode queue has fewer than 16 free micro-op entries. The front end may
change or withdraw an offered bundle that was not taken.

The block trusts ``pred_npc``. When the next valid instruction that the front end delivers does not sit at the
predicted address, the behavior is undefined. The front end must therefore deliver the instruction stream that its
predictions describe. A wrong prediction is corrected only through a redirect.

Redirect port
-------------

``o_redirect_valid`` is high for exactly one cycle per redirect and is never held off by the front end. From the
cycle after it, the front end must deliver instructions starting at ``o_redirect_pc``. A bundle offered in the
redirect cycle itself is not taken. The front end may offer the first bundle of the new path in the cycle after the
redirect.

.. list-table:: ``redirect_kind_e``
   :header-rows: 1

   * - Kind
     - Cause
   * - ``REDIRECT_MISPREDICT``
     - a branch or jump resolved to a different next PC than predicted
   * - ``REDIRECT_TRAP``
     - an exception or interrupt was taken, and the PC is the trap vector
   * - ``REDIRECT_XRET``
     - MRET or SRET committed
   * - ``REDIRECT_REPLAY``
     - a load that violated memory ordering is fetched again
   * - ``REDIRECT_SERIALIZE``
     - a CSR write, FENCE.I or SFENCE.VMA committed, and fetch restarts at the next instruction

Data cache port
---------------

The cache port has four request lanes and four response lanes. A request on lane ``l`` transfers in a cycle in which
``o_dc_req_valid[l]`` and ``i_dc_req_ready[l]`` are both high. A lane whose ready is low did not take its request
(a bank conflict or a stall), and the block will offer it again later, possibly on another lane. The block may
change or withdraw a request that was not taken. The cache has no ordering duty across lanes other than the one
given below.

.. list-table:: ``dc_req_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 3
     - ``DC_LOAD``, ``DC_STORE``, ``DC_AMO``, ``DC_LR`` or ``DC_SC``
   * - ``paddr``
     - 56
     - physical address of the first byte in ``mask``
   * - ``size``
     - 2
     - size of the whole access (byte, half, word, double), as ``mem_size_e``, also on both requests of a split
       access (``mask`` gives the bytes of each)
   * - ``mask``
     - 8
     - byte enables within the aligned 8-byte word that contains ``paddr``
   * - ``data``
     - 64
     - store, AMO or SC data, placed in the byte lanes of the aligned 8-byte word
   * - ``amo``
     - 4
     - AMO operation, as ``amo_op_e``, valid when ``op`` is ``DC_AMO``
   * - ``tag``
     - 4
     - identifies the request until its response

Every request that the cache takes gets exactly one response, stores included. A response carries the tag of its
request and may arrive on any of the four response lanes, any number of cycles after the request, in any order
relative to other responses. There is no ready on the response lanes, so the block takes up to four responses in
every cycle. A tag is outstanding from the cycle its request is taken until its response arrives, and the block
can use it again from the cycle after the response. The block never has two requests outstanding with one tag, and
never offers two requests with one tag in one cycle.

.. list-table:: ``dc_resp_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tag``
     - 4
     - tag of the request answered
   * - ``data``
     - 64
     - load and LR data as the aligned 8-byte word; AMO old value in the same byte lanes; SC result
   * - ``error``
     - 1
     - the access failed, and the block raises a load access fault for a load or LR and a store access fault for
       an AMO or SC (see "Errors on committed stores" for stores)

An access never crosses an aligned 8-byte word. The block splits a misaligned access into two requests.

The meaning of each operation is:

* ``DC_LOAD`` reads the bytes in ``mask``. Bytes outside the mask in the response are ignored. The block may
  request the bytes of one load again after their response, when it had no room to keep that response. It may
  also offer a load request in the cycle in which a mispredict or flush removes that load, and it ignores the
  response to such a request.
* ``DC_STORE`` writes the bytes in ``mask``. Its response says that the write is performed and visible to every
  later access. The block sends stores only after they commit, in program order for any one byte.
* ``DC_AMO`` atomically reads the word or double at ``paddr``, returns the old value and writes the result of
  ``amo`` applied to the old value and ``data``.
* ``DC_LR`` reads like a load and sets the cache's reservation on the aligned 8-byte word.
* ``DC_SC`` writes like a store only when the reservation is held for its word. Its response data is 0 when it wrote
  and 1 when it did not, and the block writes that value to the destination register. Every SC clears the
  reservation.

The cache holds the reservation. A store from another agent to the reserved word clears it, and so may a store of
this hart to that word. The block never sends a store that has not committed, so a wrong-path store never affects
the reservation.

When requests meet on one address, the cache performs them in the order in which it takes them, and among requests
taken in one cycle in lane order, lane 0 first. The block relies on this order only between stores, AMOs, LR and SC.
It sends an AMO, LR or SC only when every older store has been answered, it sends stores that share a byte in
program order, and it never offers two stores to overlapping bytes in one cycle. Stores to disjoint bytes may be
taken in any order. The order of loads against each other and against stores at the cache is free,
because the block resolves load ordering itself (see the load-store chapter of the microarchitecture description).

Each request lane is driven through one level of lane arbitration. Its candidates come from registers, except a
load in the last stage of its memory pipe, whose request follows that cycle's store-queue search, and the store
drain, whose offers are packed oldest first from its registered slots in their own cycle. ``i_dc_req_ready``
reaches no output in its cycle, so a cache model may compute ready from ``o_dc_req_valid`` and ``o_dc_req`` in the
same cycle.

.. list-table:: Source of each request
   :header-rows: 1

   * - Request
     - Source
   * - store drain
     - registered slots and offer flags, set in the cycle before and packed in the cycle of the offer
   * - load sent again after a rejection
     - registered candidate, picked in the cycle before
   * - AMO, LR or SC at the ROB head
     - registered request, built in the cycle before once every older store is answered
   * - load from a memory pipe
     - the pipe's last stage, after the store-queue search of the same cycle
   * - ``tag``
     - the lowest free tags, from the registered tag state

DTLB port
---------

A lookup on lane ``l`` is made in a cycle in which ``o_tlb_req_valid[l]`` is high. It has no ready. The DTLB
answers on ``i_tlb_resp[l]`` in the next cycle, and the block ignores ``i_tlb_resp[l]`` in cycles that do not
follow a lookup on that lane.

.. list-table:: ``tlb_req_t`` and ``tlb_resp_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``vaddr``
     - 64
     - virtual address of the access
   * - ``access``
     - 2
     - load, store or AMO, as ``access_e``
   * - ``priv``
     - 2
     - effective privilege of the access (MPRV applied)
   * - ``sum``, ``mxr``
     - 1 each
     - the mstatus bits of those names
   * - ``satp_mode``, ``asid``, ``root_ppn``
     - 4, 16, 44
     - the fields of satp, ``root_ppn`` being the page number of the root page table
   * - ``paddr``
     - 56
     - translated physical address
   * - ``miss``
     - 1
     - no translation is available yet, and the block will look up again later
   * - ``page_fault``
     - 1
     - the access raises a load, store or AMO page fault
   * - ``access_fault``
     - 1
     - the access raises a load or store access fault

``o_tlb_flush.valid`` is high for one cycle after SFENCE.VMA retires, and after a write to satp, mstatus or sstatus
by a CSR instruction retires. MRET, SRET and trap entry do not flush. The block always sets ``all_addr`` and ``all_asid``, so the DTLB flushes every entry, and ``vaddr`` and
``asid`` are 0. SFENCE.VMA waits until every older store has been written, flushes the DTLB, and then discards every
younger instruction and redirects fetch to the next instruction, so no access after it uses a translation made
before it.

Interrupt lines
---------------

``i_irq`` holds the machine external, timer and software lines and the supervisor external line. Each is a level
that sets the matching bit of mip while it is high. An interrupt that is pending and enabled is taken at commit, in
place of the oldest instruction, and xepc gets that instruction's PC. If the oldest instruction would trap in the
same cycle, the interrupt is taken and the instruction is executed again after the handler returns. An AMO, LR or SC
that has already been sent to the cache, and a legal WFI at the head of the reorder buffer, also when the interrupt
was pending before it got there, commit first, and the interrupt is taken before the next instruction. With an empty
reorder buffer the interrupt is taken at the next instruction to commit. The priority among interrupts is the
privileged specification's (MEI, MSI, MTI, SEI, SSI, STI).

Trace port
----------

The trace port exists for verification. It is never held off.

Each valid ``o_trace_commit`` record is one instruction that left the block in program order, slot 0 oldest, and the
records of later cycles are younger. The record of an instruction that traps has ``trap`` set, and the instruction
did not retire. An interrupt taken in place of an instruction gives a record with ``trap`` and ``irq`` set and the PC
of the instruction that was not executed.

.. list-table:: ``trace_commit_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - the record is present
   * - ``pc``, ``word``
     - 64, 32
     - the instruction
   * - ``rd_valid``, ``rd``
     - 1, 5
     - the instruction wrote architectural register ``rd`` (never x0)
   * - ``prd``
     - 9
     - the physical register that now holds ``rd``, as ``{subset, index}``
   * - ``cluster``
     - 2
     - the cluster that executed the instruction (for a cracked instruction, its address part)
   * - ``trap``, ``irq``
     - 1, 1
     - the instruction trapped, or an interrupt was taken in its place
   * - ``cause``
     - 6
     - the exception or interrupt cause

``o_trace_write`` has one record per register write port, three for each cluster in the order ALU 0, ALU 1, load,
cluster 0 first. A record gives a physical register and the value written to it. The write of the register named by
a commit record always appears in an earlier cycle than that commit record, so the value of ``rd`` is the value of
the last write to ``prd`` before the commit. A physical register is written only by a cluster whose number equals
its subset, and ``prd.subset`` of a commit record equals ``cluster`` for every instruction that writes ``rd``.

Architectural behavior
----------------------

The block implements the unprivileged and privileged RISC-V specifications for RV64IMA, Zicsr, Zba and Zbb with
M, S and U modes and no floating point. Where those specifications leave a choice, the block and its reference model
make the ones below. The CSR numbers and fields are listed in ``include/fl_csr.h``.

.. list-table::
   :header-rows: 1

   * - Case
     - Behavior
   * - Misaligned load or store
     - split into two accesses, no trap
   * - Misaligned LR
     - load address misaligned trap (cause 4), ahead of any page or access fault of the same access
   * - Misaligned SC or AMO
     - store address misaligned trap (cause 6), ahead of any page or access fault of the same access
   * - WFI
     - illegal in U mode, and in S mode while mstatus.TW is set; otherwise it waits at the head of the reorder
       buffer until an interrupt is pending in mip and enabled in mie, then retires. The wait changes no
       architectural state, so the reference model retires it at once.
   * - FENCE.I
     - retires and redirects fetch to the next instruction
   * - CSR access
     - an access that writes (CSRRW and CSRRWI always, the others with a nonzero rs1 field or immediate) redirects
       fetch to the next instruction after it retires, and an access that only reads does not
   * - SFENCE.VMA
     - illegal in U mode, and in S mode while mstatus.TVM is set. It flushes the whole DTLB (``o_tlb_flush`` with
       ``all_addr`` and ``all_asid`` set, whatever rs1 and rs2 hold) and redirects fetch to the next instruction.
   * - Writes to satp, mstatus and sstatus by a CSR instruction
     - flush the whole DTLB, as SFENCE.VMA does, one cycle after the write retires. MRET, SRET and trap entry do
       not flush.
   * - mstatus.MPP written with 2
     - keeps its old value
   * - mtvec and stvec
     - direct and vectored modes, bit 1 reads 0
   * - mepc and sepc
     - bit 0 reads 0
   * - mcause and scause
     - keep all 64 bits written
   * - medeleg
     - bits 0 to 9, 12, 13 and 15 are writable, and the others read 0 (ECALL from M mode is never delegated)
   * - mideleg, mip and sip
     - SSI, STI and SEI are writable in mideleg and mip, and only SSI in sip, when it is delegated. The SEI bit of
       mip reads as the written bit or the external line, and a CSRRS or CSRRC of mip uses the written bit alone.
   * - satp
     - modes 0 (bare), 8 (Sv39) and 9 (Sv48) are accepted, and a write of another mode is ignored
   * - misa
     - RV64 with A, C, I, M, S and U, read-only
   * - mtval and stval
     - the PC for EBREAK and fetch faults, the instruction word for illegal instructions, the faulting address for
       misaligned, access and page faults, and 0 otherwise. When only the second part of a split access faults,
       the faulting address is the first byte of that part.
   * - mcycle and minstret
     - mcycle counts clock cycles and minstret counts retired instructions, so a cracked instruction counts once. A
       CSR write to either replaces its step in that cycle. CSRRS and CSRRC write the value that they returned in
       ``rd`` with the operand's bits set or cleared, not the count reached by the time they retire.
   * - mcountinhibit
     - CY and IR are writable and stop mcycle and minstret, and the other bits read 0. A write applies from the
       next instruction, so the instruction that writes mcountinhibit is counted under the old value.
   * - mcounteren and scounteren
     - all 32 bits are writable. cycle, instret and hpmcounter3 to 31 raise an illegal-instruction trap in S mode
       when the mcounteren bit is clear, and in U mode when either bit is clear.
   * - time and the performance counters
     - time raises an illegal-instruction trap, and mhpmcounter3 to 31, hpmcounter3 to 31 and mhpmevent3 to 31
       read as zero and ignore writes
   * - menvcfg, senvcfg, mvendorid, marchid, mimpid, mhartid and mconfigptr
     - read as zero, and menvcfg and senvcfg ignore writes
   * - Any other CSR number
     - raises an illegal-instruction trap, as does an access below the CSR's privilege level, a write to a
       read-only CSR, and satp in S mode while mstatus.TVM is set. This includes the PMP CSRs, which are not
       implemented.
   * - Interrupt lines
     - ``i_irq`` is registered before it reaches mip, so a line is seen in mip one cycle after it rises. An
       interrupt record on the trace port was chosen from the lines as they were two cycles before the record.
   * - ECALL
     - cause 8, 9 or 11 for U, S or M mode

Control and status registers
----------------------------

Every CSR below is 64 bits wide. Access gives the lowest privilege that may read the register, and RO marks a
register that no mode may write. Reset values are 0 unless the table gives another.

.. list-table::
   :header-rows: 1

   * - Name
     - Number
     - Access
     - Reset
     - Contents
   * - sstatus
     - 0x100
     - S
     - UXL = 2
     - view of mstatus: SIE, SPIE, SPP, SUM, MXR and UXL
   * - sie, sip
     - 0x104, 0x144
     - S
     -
     - mie and mip masked by mideleg
   * - stvec
     - 0x105
     - S
     -
     - trap vector base and mode
   * - scounteren
     - 0x106
     - S
     -
     - counter enables for U mode
   * - senvcfg
     - 0x10A
     - S
     -
     - reads 0
   * - sscratch, sepc, scause, stval
     - 0x140 to 0x143
     - S
     -
     - S-mode trap registers
   * - satp
     - 0x180
     - S
     -
     - MODE (63:60), ASID (59:44), PPN (43:0)
   * - mstatus
     - 0x300
     - M
     - UXL = SXL = 2, MPP = 0
     - SIE, MIE, SPIE, MPIE, SPP, MPP, MPRV, SUM, MXR, TVM, TW, TSR, UXL, SXL
   * - misa
     - 0x301
     - M
     - 0x8000000000141105
     - read-only, writes ignored
   * - medeleg, mideleg
     - 0x302, 0x303
     - M
     -
     - delegation of exceptions and interrupts to S mode
   * - mie
     - 0x304
     - M
     -
     - SSIE, MSIE, STIE, MTIE, SEIE, MEIE
   * - mtvec
     - 0x305
     - M
     -
     - trap vector base and mode
   * - mcounteren
     - 0x306
     - M
     -
     - counter enables for S mode
   * - menvcfg
     - 0x30A
     - M
     -
     - reads 0
   * - mcountinhibit
     - 0x320
     - M
     -
     - CY (bit 0) and IR (bit 2)
   * - mhpmevent3 to 31
     - 0x323 to 0x33F
     - M
     -
     - read 0
   * - mscratch, mepc, mcause, mtval
     - 0x340 to 0x343
     - M
     -
     - M-mode trap registers
   * - mip
     - 0x344
     - M
     -
     - SSIP, STIP and SEIP written, MSIP, MTIP, MEIP and the SEI line from ``i_irq``
   * - mcycle, minstret
     - 0xB00, 0xB02
     - M
     -
     - cycle and retired-instruction counters
   * - mhpmcounter3 to 31
     - 0xB03 to 0xB1F
     - M
     -
     - read 0
   * - cycle, instret
     - 0xC00, 0xC02
     - U, RO
     -
     - views of mcycle and minstret, under the counter enables
   * - hpmcounter3 to 31
     - 0xC03 to 0xC1F
     - U, RO
     -
     - read 0, under the counter enables
   * - mvendorid, marchid, mimpid, mhartid, mconfigptr
     - 0xF11 to 0xF15
     - M, RO
     -
     - read 0

Reset
-----

The reset is synchronous, so it takes effect at the first rising edge of ``clk`` at which ``rst_n`` is low, and the
outputs are unknown before that edge. From that edge until the first edge at which ``rst_n`` is high again, no port
takes or makes a transfer: ``o_bundle_ready``, ``o_redirect_valid``,
``o_dc_req_valid``, ``o_tlb_req_valid``, ``o_tlb_flush.valid`` and every trace ``valid`` are low. The block ignores
``i_dc_resp_valid`` and ``i_tlb_resp`` during reset and in the first cycle after it. A cache request outstanding
when reset is asserted is abandoned, and the cache must return nothing for it, because the neighbors share the
reset. A response whose tag has nothing outstanding is an error, and the block asserts against it.

After reset the hart is in M mode, every queue is empty, and the architectural registers x1 to x31 hold unknown
values, so software must write a register before it reads it. The CSRs take the reset values of the privileged
specification, with mtvec and stvec 0. Reset has no effect on memory. The first bundle can be taken in the first
cycle after ``rst_n`` rises, and its first valid slot gives the first PC.

Errors on committed stores
--------------------------

A store reaches the cache only after it has committed, so an error response to a ``DC_STORE`` cannot raise a precise
exception. The block frees the store's entry and ignores the error.
