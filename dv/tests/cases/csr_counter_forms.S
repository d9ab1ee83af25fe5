# Counter access forms in M, S and U mode
  .option norvc

#include "trap.inc"

  .equ NEAR, 128
  .equ CYCLE_BASE, 0x0123456700000000
  .equ INSTRET_BASE, 0x0765432100000000
  .equ SENTINEL, 0x5a5a5a5a5a5a5a5a

  # Fail unless the register is at most NEAR - 1 above the base register
  .macro expect_near reg, base
  addi  s11, s11, 1
  sub   t6, \reg, \base
  sltiu t6, t6, NEAR
  beqz  t6, fail
  .endm

  # Fail unless the register is at most NEAR - 1 above the value
  .macro expect_near_value reg, value
  li    t5, \value
  expect_near \reg, t5
  .endm

  # Fail unless the second register is exactly one above the first
  .macro expect_next first, second
  addi  s11, s11, 1
  addi  t6, \first, 1
  bne   t6, \second, fail
  .endm

  # Fail unless the second register is above the first
  .macro expect_above first, second
  addi  s11, s11, 1
  bgeu  \first, \second, fail
  .endm

  # Fail unless nothing trapped since the last check
  .macro expect_no_trap
  expect s2, 0
  .endm

  # The instruction at the label raised illegal instruction with its own word
  # as tval, and the register it names as rd still holds the sentinel
  .macro expect_illegal label, dest
  addi  s11, s11, 1
  li    t6, 2
  bne   s2, t6, fail
  la    t6, \label
  bne   s3, t6, fail
  lwu   t6, 0(t6)
  bne   s4, t6, fail
  li    s2, 0
  .ifnc \dest, x0
  li    t6, SENTINEL
  bne   \dest, t6, fail
  .endif
  .endm

  # One access in any form, the register forms taking t2 or x0
  .macro access op, dest, csr, operand
  .ifc \op, csrrsi
  csrrsi \dest, \csr, \operand
  .endif
  .ifc \op, csrrci
  csrrci \dest, \csr, \operand
  .endif
  .ifc \op, csrrwi
  csrrwi \dest, \csr, \operand
  .endif
  .ifc \operand, x0
  .ifc \op, csrrs
  csrrs \dest, \csr, x0
  .endif
  .ifc \op, csrrc
  csrrc \dest, \csr, x0
  .endif
  .else
  .ifc \op, csrrs
  csrrs \dest, \csr, t2
  .endif
  .ifc \op, csrrc
  csrrc \dest, \csr, t2
  .endif
  .ifc \op, csrrw
  csrrw \dest, \csr, t2
  .endif
  .endif
  .endm

  # One access that must trap as illegal, with rd preset to the sentinel
  .macro illegal_access op, dest, csr, operand
  .ifnc \dest, x0
  li    \dest, SENTINEL
  .endif
  load_operand \op, \operand
1:
  access \op, \dest, \csr, \operand
  expect_illegal 1b, \dest
  .endm

  # The four forms that only read a read-only counter view: none may trap.
  # instret must count one per access, and cycle must move on.
  .macro view_reads csr, exact
  li    s2, 0
  csrrs a0, \csr, x0
  csrrc a1, \csr, x0
  csrrsi a2, \csr, 0
  csrrci a3, \csr, 0
  expect_no_trap
  .if \exact
  expect_next a0, a1
  expect_next a1, a2
  expect_next a2, a3
  .else
  expect_above a0, a1
  expect_above a1, a2
  expect_above a2, a3
  .endif
  .endm

  # Every form that writes a read-only counter view traps and changes
  # nothing. A write of any of these operands would move the view far from
  # the value read before, by more than the span allowed.
  .macro view_writes csr, span
  csrr  s0, \csr
  illegal_access csrrs, a0, \csr, 0
  illegal_access csrrs, a0, \csr, 1 << 40
  illegal_access csrrc, a0, \csr, -1
  illegal_access csrrw, a0, \csr, 0
  illegal_access csrrw, x0, \csr, 0
  illegal_access csrrsi, a0, \csr, 1
  illegal_access csrrci, a0, \csr, 31
  illegal_access csrrwi, a0, \csr, 0
  illegal_access csrrwi, x0, \csr, 3
  csrr  s1, \csr
  expect_no_trap
  addi  s11, s11, 1
  sub   t6, s1, s0
  beqz  t6, fail
  li    t5, \span
  bgeu  t6, t5, fail
  .endm

  # hpmcounter3 reads zero in every read form and traps on writes
  .macro hpm_view
  li    s2, 0
  .irp op, csrrs, csrrc
  li    a0, SENTINEL
  \op   a0, hpmcounter3, x0
  expect a0, 0
  .endr
  .irp op, csrrsi, csrrci
  li    a0, SENTINEL
  \op   a0, hpmcounter3, 0
  expect a0, 0
  .endr
  expect_no_trap
  illegal_access csrrs, a0, hpmcounter3, 0
  illegal_access csrrci, a0, hpmcounter3, 1
  illegal_access csrrw, x0, hpmcounter3, 0
  .endm

  # One access to minstret after a write of BOUNDARY - 6 and OLDER
  # instructions, so that the value read crosses the boundary at OLDER = 6.
  # The value read and the value written are known exactly.
  .macro instret_case op, dest, operand, boundary, older
  .set read_value, \boundary - 6 + \older
  .ifc \op, csrrs
  .set written, read_value | \operand
  .endif
  .ifc \op, csrrsi
  .set written, read_value | \operand
  .endif
  .ifc \op, csrrc
  .set written, read_value & ~(\operand)
  .endif
  .ifc \op, csrrci
  .set written, read_value & ~(\operand)
  .endif
  .ifc \op, csrrw
  .set written, \operand
  .endif
  .ifc \op, csrrwi
  .set written, \operand
  .endif
  load_operand \op, \operand
  li    t0, \boundary - 6
  .ifnc \dest, x0
  li    \dest, SENTINEL
  .endif
  csrw  minstret, t0
  .rept \older
  addi  t4, t4, 1
  .endr
  access \op, \dest, minstret, \operand
  csrr  s1, minstret
  .ifnc \dest, x0
  expect \dest, read_value
  .endif
  expect s1, written
  .endm

  # One form on minstret with 0 to 11 instructions ahead of it
  .macro instret_sweep op, dest, operand, boundary
  .irp older, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  instret_case \op, \dest, \operand, \boundary, \older
  .endr
  .endm

  # A set or clear of mcycle behind two divides, so that the access waits in
  # the ROB, from start values 8 to 256 cycles below a carry out of the low
  # byte. The readback must be near the value read with the byte set or
  # cleared.
  .macro cycle_behind_divides op
  li    a3, 32
1:
  li    t0, 0x12300
  slli  t1, a3, 3
  sub   t0, t0, t1
  li    t2, 0xff
  li    t4, -1
  li    t5, 3
  csrw  mcycle, t0
  divu  t4, t4, t5
  divu  t4, t4, t5
  .ifc \op, csrrs
  csrrs s0, mcycle, t2
  or    t3, s0, t2
  .else
  csrrc s0, mcycle, t2
  not   t3, t2
  and   t3, s0, t3
  .endif
  csrr  s1, mcycle
  li    t6, 1024
  sub   t5, s0, t0
  addi  s11, s11, 1
  bgeu  t5, t6, fail
  expect_near s1, t3
  addi  a3, a3, -1
  bnez  a3, 1b
  .endm

  # Writes that sit on the wrong path of a branch behind two divides. The
  # branch at the mp_ label is always taken, and the targets mispredict it.
  .macro wrong_path_writes round
  li    t4, -1
  li    t5, 3
  divu  t4, t4, t5
  divu  t4, t4, t5
mp_wrong_\round:
  bnez  t4, 1f
  csrrs x0, mip, t1
  csrrw x0, mcycle, t2
  csrrs x0, minstret, t2
  csrrwi x0, mscratch, 7
  csrrc x0, mcountinhibit, t3
1:
  csrr  a0, mip
  expect a0, 0
  csrr  a0, mcycle
  expect a0, 0x3000
  csrr  a0, minstret
  expect a0, 0x4000
  csrr  a0, mscratch
  expect a0, 0x5000
  csrr  a0, mcountinhibit
  expect a0, 5
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s9, 0
  li    s11, 0
  li    t4, 0
  set_vectors mhandler
  la    a5, amo_word

  # minstret read and written exactly, with older instructions in the
  # group of the access
  instret_sweep csrrs, s0, 0xff, 0x12300
  instret_sweep csrrc, s0, 0xff, 0x12300
  instret_sweep csrrs, x0, 0xff, 0x12300
  instret_sweep csrrc, x0, 0xff, 0x12300
  instret_sweep csrrsi, s0, 0x1f, 0x1000
  instret_sweep csrrci, s0, 0x1f, 0x1000
  instret_sweep csrrsi, x0, 0x1f, 0x1000
  instret_sweep csrrci, x0, 0x1f, 0x1000
  instret_sweep csrrw, s0, 0x777, 0x12300
  instret_sweep csrrwi, s0, 0x15, 0x1000
  instret_sweep csrrw, x0, 0x777, 0x12300

  # An AMO counts once among the older instructions
  li    t2, 0xff
  li    t0, 0x122fd
  csrw  minstret, t0
  amoadd.d t4, t2, (a5)
  addi  t4, t4, 1
  csrrs s0, minstret, t2
  csrr  s1, minstret
  expect s0, 0x122ff
  expect s1, 0x122ff
  li    t0, 0x122fd
  csrw  minstret, t0
  amoadd.d t4, t2, (a5)
  addi  t4, t4, 1
  addi  t4, t4, 1
  csrrs s0, minstret, t2
  csrr  s1, minstret
  expect s0, 0x12300
  expect s1, 0x123ff

  # mcountinhibit.IR applies from the next instruction, so its set is
  # counted and its clear is not
  li    t0, 0x5000
  csrw  minstret, t0
  csrsi mcountinhibit, 4
  csrr  a0, minstret
  csrr  a1, minstret
  csrci mcountinhibit, 4
  csrr  a2, minstret
  csrr  a3, minstret
  expect a0, 0x5001
  expect a1, 0x5001
  expect a2, 0x5001
  expect a3, 0x5002

  # Set and clear of a stopped mcycle read and write it exactly
  csrsi mcountinhibit, 1
  li    t0, 0x122f0
  li    t2, 0xff
  csrw  mcycle, t0
  csrrs s0, mcycle, t2
  csrr  s1, mcycle
  expect s0, 0x122f0
  expect s1, 0x122ff
  csrrci s0, mcycle, 0x1f
  csrr  s1, mcycle
  expect s0, 0x122ff
  expect s1, 0x122e0
  csrrc x0, mcycle, t2
  csrr  s1, mcycle
  expect s1, 0x12200
  csrci mcountinhibit, 1

  # Read-only forms of minstret write nothing, so each counts the one before
  csrrs a0, minstret, x0
  csrrc a1, minstret, x0
  csrrsi a2, minstret, 0
  csrrci a3, minstret, 0
  csrrs a4, minstret, x0
  expect_next a0, a1
  expect_next a1, a2
  expect_next a2, a3
  expect_next a3, a4

  # Read-only forms of mcycle, which must move on between the reads
  csrrsi a0, mcycle, 0
  csrrci a1, mcycle, 0
  csrrc a2, mcycle, x0
  csrrs a3, mcycle, x0
  expect_above a0, a1
  expect_above a1, a2
  expect_above a2, a3
  expect_near a3, a0

  # CSRRW and CSRRWI of mcycle return the old count and write the operand
  li    t0, 0x4000
  csrw  mcycle, t0
  li    t2, 0x900000
  csrrw s0, mcycle, t2
  csrr  s1, mcycle
  expect_near s0, t0
  expect_near s1, t2
  csrrwi s0, mcycle, 7
  csrr  s1, mcycle
  expect_near s0, t2
  expect_near_value s1, 7

  # Set and clear of mcycle with rd = x0, away from any carry into the operand
  li    t0, 0x4000
  li    t2, 0xf000000
  csrw  mcycle, t0
  csrs  mcycle, t2
  csrr  s1, mcycle
  expect_near_value s1, 0xf004000
  li    t0, 0xf0004000
  li    t2, 0xf0000000
  csrw  mcycle, t0
  csrc  mcycle, t2
  csrr  s1, mcycle
  expect_near_value s1, 0x4000
  li    t0, 0x4000
  csrw  mcycle, t0
  csrsi mcycle, 0x10
  csrr  s1, mcycle
  expect_near_value s1, 0x4010
  li    t0, 0x4000
  csrw  mcycle, t0
  csrci mcycle, 0x1f
  csrr  s1, mcycle
  expect_near_value s1, 0x4000

  # Set and clear of mcycle with older instructions in flight
  cycle_behind_divides csrrs
  cycle_behind_divides csrrc

  # Move both counters far from zero, so that a stray write shows
  li    t0, CYCLE_BASE
  csrw  mcycle, t0
  li    t0, INSTRET_BASE
  csrw  minstret, t0

  # Read-only views in M mode
  view_reads instret, 1
  view_reads cycle, 0
  view_writes instret, 1024
  view_writes cycle, 0x100000
  hpm_view

  # mhpmcounter3 reads zero and ignores writes without a trap
  li    s2, 0
  li    t2, -1
  csrrs a0, mhpmcounter3, t2
  expect a0, 0
  csrrw a0, mhpmcounter3, t2
  expect a0, 0
  csrr  a0, mhpmcounter3
  expect a0, 0
  expect_no_trap

  # The read-only identification CSRs read zero in every read form and trap
  # on every write, also of a zero operand
  .irp csr, mvendorid, marchid, mimpid, mhartid, mconfigptr
  li    s2, 0
  li    a0, SENTINEL
  csrrs a0, \csr, x0
  expect a0, 0
  li    a0, SENTINEL
  csrrc a0, \csr, x0
  expect a0, 0
  li    a0, SENTINEL
  csrrsi a0, \csr, 0
  expect a0, 0
  li    a0, SENTINEL
  csrrci a0, \csr, 0
  expect a0, 0
  expect_no_trap
  illegal_access csrrs, a0, \csr, 0
  illegal_access csrrc, a0, \csr, 0
  illegal_access csrrsi, a0, \csr, 1
  illegal_access csrrwi, x0, \csr, 0
  .endr

  # Views in S mode with every mcounteren bit set
  li    t0, -1
  csrw  mcounteren, t0
  csrw  scounteren, zero
  enter_mode 1
  view_reads instret, 1
  view_reads cycle, 0
  view_writes instret, 1024
  view_writes cycle, 0x100000
  hpm_view
  back_to_m clear=1

  # Views in U mode with every enable set
  li    t0, -1
  csrw  scounteren, t0
  enter_mode 0
  view_reads instret, 1
  view_reads cycle, 0
  view_writes instret, 1024
  view_writes cycle, 0x100000
  hpm_view
  back_to_m clear=1

  # The counters were never written from S or U
  csrr  a0, mcycle
  li    t0, CYCLE_BASE
  sub   a0, a0, t0
  li    t6, 0x1000000
  addi  s11, s11, 1
  bgeu  a0, t6, fail
  csrr  a0, minstret
  li    t0, INSTRET_BASE
  sub   a0, a0, t0
  li    t6, 0x10000
  addi  s11, s11, 1
  bgeu  a0, t6, fail

  # A clear enable bit makes even the read-only forms trap, in S for
  # mcounteren.CY and in U for scounteren.IR
  li    t0, -2
  csrw  mcounteren, t0
  enter_mode 1
  illegal_access csrrs, a0, cycle, x0
  illegal_access csrrsi, a0, cycle, 0
  illegal_access csrrci, x0, cycle, 0
  view_reads instret, 1
  back_to_m clear=1
  li    t0, -1
  csrw  mcounteren, t0
  li    t0, -5
  csrw  scounteren, t0
  enter_mode 0
  illegal_access csrrc, a0, instret, x0
  illegal_access csrrsi, a0, instret, 0
  view_reads cycle, 0
  back_to_m clear=1

  # Wrong-path writes change nothing, with both counters stopped so that
  # their values are exact
  csrw  mip, zero
  csrwi mcountinhibit, 5
  li    t0, 0x3000
  csrw  mcycle, t0
  li    t0, 0x4000
  csrw  minstret, t0
  li    t0, 0x5000
  csrw  mscratch, t0
  li    t1, 0x222
  li    t2, 1 << 40
  li    t3, 5
  .irp round, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  wrong_path_writes \round
  .endr
  csrwi mcountinhibit, 0

  exit_and_fail

  # Machine handler
  resume_handler

  .data
  .balign 8
amo_word:
  .dword 0
