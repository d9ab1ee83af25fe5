# A timer handler that lets an external interrupt nest through MPIE
# The timer handler saves mepc and mstatus, enables interrupts again and
# raises the external line. The external handler returns to it with MIE set
# from MPIE, and the timer handler restores its state and returns to the
# program. The program exits with a0 = 0, or with the number of the failed
# check.
  .option norvc

#include "trap.inc"

  .equ ROUNDS, 8

  .text
  .globl _start
_start:
  li    s5, 0
  li    s6, 0
  li    s7, 0
  li    s8, 0
  li    s11, 0
  set_vectors mhandler
  li    t0, 0x880
  csrw  mie, t0
  csrsi mstatus, 8

  # Each round waits for both handlers
  li    s10, ROUNDS
round:
  raise LINE_MTI, 12
  li    t2, 4000
1:
  bne   s5, s8, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
  j     fail
2:
  addi  s8, s8, 1
  expect s7, 0x070b
  li    s7, 0
  csrr  t1, mstatus
  andi  t1, t1, 8
  expect t1, 8
  addi  s10, s10, -1
  bnez  s10, round

  csrci mstatus, 8
  expect s5, ROUNDS
  expect s6, ROUNDS
  exit_and_fail masked=1

  .balign 4
mhandler:
  csrr  t0, mcause
  bgez  t0, unexpected
  andi  t0, t0, 0x3f
  slli  s7, s7, 8
  or    s7, s7, t0
  li    t1, 11
  beq   t0, t1, external
  li    t1, 7
  bne   t0, t1, unexpected

  # Timer: lower its line, save state, then let the external line in
  lower LINE_MTI
  csrr  s2, mepc
  csrr  s3, mstatus
  csrsi mstatus, 8
  raise LINE_MEI
  addi  t3, s5, 1
  li    t2, 4000
1:
  beq   s6, t3, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
  j     fail
2:
  csrci mstatus, 8
  csrw  mepc, s2
  csrw  mstatus, s3
  addi  s5, s5, 1
  mret

  # External: MPIE holds the timer handler's MIE, and MPP is M. It can
  # interrupt the timer handler anywhere after the enable, so it leaves t2
  # and t3 alone.
external:
  lower LINE_MEI
  csrr  t4, mstatus
  srli  t5, t4, 7
  andi  t5, t5, 1
  beqz  t5, fail
  srli  t5, t4, 11
  andi  t5, t5, 3
  li    t4, 3
  bne   t5, t4, fail
  addi  s6, s6, 1
  mret

unexpected:
  li    s11, 1000
  j     fail
