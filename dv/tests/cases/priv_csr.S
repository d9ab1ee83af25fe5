# CSR access rules, WARL fields and the counters
# The program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check. The machine handler records cause, epc and
# tval in s2, s3 and s4 and resumes after the trapping instruction, or at s9
# in M mode when s9 is set.
  .option norvc

#include "trap.inc"

  # The instruction at the label must raise illegal instruction
  .macro expect_illegal label
  addi  s11, s11, 1
  li    t6, 2
  bne   s2, t6, fail
  la    t6, \label
  bne   s3, t6, fail
  li    s2, 0
  .endm

  .text
  .globl _start
_start:
  li    s2, 0
  li    s9, 0
  li    s11, 0
  set_vectors mhandler

  # Identification registers
  csrr  t1, misa
  li    t2, 0x8000000000141105
  expect t1, 0x8000000000141105
  csrw  misa, zero
  csrr  t1, misa
  expect t1, 0x8000000000141105
  csrr  t1, mhartid
  expect t1, 0
c_write_hartid:
  csrw  mhartid, t1
  expect_illegal c_write_hartid
c_unknown:
  csrr  t1, 0x7c0
  expect_illegal c_unknown
c_time:
  rdtime t1
  expect_illegal c_time
  csrr  t1, mhpmcounter3
  expect t1, 0

  # Read and write forms on mscratch
  li    t0, 0x00ff00ff00ff00ff
  csrw  mscratch, t0
  csrrsi t1, mscratch, 0x1e
  expect t1, 0x00ff00ff00ff00ff
  csrrci t1, mscratch, 0x3
  expect t1, 0x00ff00ff00ff00ff
  li    t0, 0xff
  csrrc t1, mscratch, t0
  expect t1, 0x00ff00ff00ff00fc
  csrrw t1, mscratch, zero
  expect t1, 0x00ff00ff00ff0000
  csrr  t1, mscratch
  expect t1, 0

  # Trap vectors keep bit 1 clear, and EPCs keep bit 0 clear
  li    t0, 0x8003
  csrw  stvec, t0
  csrr  t1, stvec
  expect t1, 0x8001
  li    t0, 0x1237
  csrw  sepc, t0
  csrr  t1, sepc
  expect t1, 0x1236
  csrw  mepc, t0
  csrr  t1, mepc
  expect t1, 0x1236

  # mstatus.MPP keeps its value when written with 2
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, 0x800
  csrs  mstatus, t0
  li    t0, 0x1000
  csrrc zero, mstatus, zero
  csrr  t1, mstatus
  li    t0, 0x1800
  and   t1, t1, t0
  expect t1, 0x800
  csrr  t1, mstatus
  li    t0, ~0x1800
  and   t1, t1, t0
  li    t0, 0x1000
  or    t1, t1, t0
  csrw  mstatus, t1
  csrr  t1, mstatus
  li    t0, 0x1800
  and   t1, t1, t0
  expect t1, 0x800

  # sstatus shows only its own fields
  li    t0, 0x7e19aa
  csrs  mstatus, t0
  csrr  t1, sstatus
  li    t0, 0x8000000300000000 | 0xc0122
  not   t0, t0
  and   t2, t1, t0
  expect t2, 0
  li    t0, 0x7e19aa
  csrc  mstatus, t0

  # Delegation masks
  li    t0, -1
  csrw  medeleg, t0
  csrr  t1, medeleg
  expect t1, 0xb3ff
  csrw  mideleg, t0
  csrr  t1, mideleg
  expect t1, 0x222
  csrw  mie, t0
  csrr  t1, mie
  expect t1, 0xaaa
  csrr  t1, sie
  expect t1, 0x222
  csrw  mie, zero
  csrw  medeleg, zero
  csrw  mideleg, zero

  # satp takes modes 0, 8 and 9 only
  li    t0, (8 << 60) | 0x12345
  csrw  satp, t0
  csrr  t1, satp
  expect t1, (8 << 60) | 0x12345
  li    t0, (5 << 60) | 0x777
  csrw  satp, t0
  csrr  t1, satp
  expect t1, (8 << 60) | 0x12345
  csrw  satp, zero

  # minstret counts every retired instruction exactly
  csrr  t1, minstret
  nop
  nop
  nop
  csrr  t2, minstret
  sub   t2, t2, t1
  expect t2, 4
  li    t0, 1000
  csrw  minstret, t0
  csrr  t1, minstret
  expect t1, 1000

  # mcountinhibit stops minstret and mcycle
  csrwi mcountinhibit, 0x1f
  csrr  t1, mcountinhibit
  expect t1, 5
  csrr  t1, minstret
  csrr  t3, mcycle
  nop
  nop
  csrr  t2, minstret
  csrr  t4, mcycle
  sub   t2, t2, t1
  expect t2, 0
  sub   t4, t4, t3
  expect t4, 0
  csrwi mcountinhibit, 0
  csrr  t1, mcycle
  nop
  csrr  t2, mcycle
  bleu  t2, t1, fail

  # mcycle takes a written value and counts on from it
  li    t0, 5000
  csrw  mcycle, t0
  csrr  t1, mcycle
  li    t0, 5000
  bltu  t1, t0, fail
  li    t0, 6000
  bgeu  t1, t0, fail

  # Counters seen from S and U follow mcounteren and scounteren
  csrw  mcounteren, zero
  csrw  scounteren, zero
  enter_mode 1
c_cycle_s_off:
  rdcycle t1
  expect_illegal c_cycle_s_off
  back_to_m clear=1
  li    t0, 5
  csrw  mcounteren, t0
  enter_mode 1
  rdcycle t1
  expect s2, 0
  rdinstret t1
  expect s2, 0
  csrwi scounteren, 4
c_machine_from_s:
  csrr  t1, mscratch
  expect_illegal c_machine_from_s
c_inhibit_from_s:
  csrr  t1, mcountinhibit
  expect_illegal c_inhibit_from_s
  back_to_m clear=1

  # From U, both enables apply
  enter_mode 0
c_cycle_u:
  rdcycle t1
  expect_illegal c_cycle_u
  rdinstret t1
  expect s2, 0
c_super_from_u:
  csrr  t1, sscratch
  expect_illegal c_super_from_u
  back_to_m clear=1

  # satp is illegal in S under TVM
  li    t0, 0x100000
  csrs  mstatus, t0
  enter_mode 1
c_satp_tvm:
  csrr  t1, satp
  expect_illegal c_satp_tvm
  csrr  t1, sscratch
  expect s2, 0
  back_to_m clear=1
  li    t0, 0x100000
  csrc  mstatus, t0

  exit_and_fail

  resume_handler
