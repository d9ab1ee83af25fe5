# Writes of satp, mstatus and sstatus, each of which flushes the DTLB
# Every form of CSR instruction writes the three registers, back to back and
# apart, with reads and non-writing forms between them. The program starts
# from reset in M mode and exits with a0 = 0, or with the number of the first
# failed check.
  .option norvc

#include "trap.inc"

  .equ SUM, 0x40000
  .equ MXR, 0x80000

  .text
  .globl _start
_start:
  li    s11, 0
  li    s0, 16
  li    s1, SUM
  li    s2, MXR
  csrr  s3, mstatus

loop:
  # Register forms, back to back
  csrw  satp, x0
  csrs  mstatus, s1
  csrc  sstatus, s1
  csrrs t0, sstatus, s2
  csrrc t1, mstatus, s2

  # Immediate forms and reads that write nothing, with ALU steps between
  csrrwi t2, satp, 0
  addi  t3, s0, 1
  csrrsi t4, mstatus, 0
  csrr  t5, sstatus
  csrrci t6, sstatus, 0
  add   t3, t3, t5
  csrrsi t4, sstatus, 2
  csrrci t4, sstatus, 2

  # Whole writes of the values read
  csrr  t0, mstatus
  csrw  mstatus, t0
  csrr  t0, sstatus
  csrrw t1, sstatus, t0
  csrr  t0, satp
  csrw  satp, t0

  addi  s0, s0, -1
  bnez  s0, loop

  # The bits set in the loop were cleared again
  csrr  t0, mstatus
  addi  s11, s11, 1
  bne   t0, s3, fail
  csrr  t0, satp
  expect t0, 0

  exit_and_fail
