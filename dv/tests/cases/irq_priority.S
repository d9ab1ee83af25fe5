# Priority among all six interrupts pending at once
# Each round sets SSIP and STIP in mip and raises the four lines while
# mstatus.MIE is clear, waits until mip shows all six, and then enables
# interrupts. The handler logs each cause, clears its source and waits until
# mip drops it, so the six must be taken as MEI, MSI, MTI, SEI, SSI, STI. The
# program starts from reset in M mode and exits with a0 = 0, or with the
# number of the first failed check.
  .option norvc

#include "trap.inc"

  .equ ALL_PENDING, 0xaaa

  .text
  .globl _start
_start:
  li    s5, 0
  li    s11, 0
  set_vectors mhandler
  li    t0, ALL_PENDING
  csrw  mie, t0
  li    s8, 0
  li    s9, 8

round:
  # Make all six pending with interrupts masked
  li    s7, 0
  li    t0, 0x22
  csrs  mip, t0
  raise LINE_MEI | LINE_MSI | LINE_MTI | LINE_SEI
  li    t2, 4000
1:
  csrr  t0, mip
  li    t1, ALL_PENDING
  and   t0, t0, t1
  beq   t0, t1, 2f
  addi  t2, t2, -1
  bnez  t2, 1b
  j     fail
2:

  # Take them in priority order
  addi  s8, s8, 6
  csrsi mstatus, 8
  wait_for s5, 6
  csrci mstatus, 8
  expect s7, 0x0b0307090105
  li    s5, 0
  addi  s9, s9, -1
  bnez  s9, round

  expect s8, 48
  exit_and_fail masked=1

  # Log the cause, clear its source and wait until mip no longer shows it
  .balign 4
mhandler:
  csrr  t3, mcause
  bgez  t3, unexpected
  andi  t3, t3, 0x3f
  slli  s7, s7, 8
  or    s7, s7, t3
  addi  s5, s5, 1
  li    t4, 11
  bne   t3, t4, 1f
  lower LINE_MEI
1:
  li    t4, 3
  bne   t3, t4, 2f
  lower LINE_MSI
2:
  li    t4, 7
  bne   t3, t4, 3f
  lower LINE_MTI
3:
  li    t4, 9
  bne   t3, t4, 4f
  lower LINE_SEI
4:
  li    t4, 1
  bne   t3, t4, 5f
  csrci mip, 2
5:
  li    t4, 5
  bne   t3, t4, 6f
  li    t4, 0x20
  csrc  mip, t4
6:
  li    t4, 1
  sll   t4, t4, t3
7:
  csrr  t5, mip
  and   t5, t5, t4
  bnez  t5, 7b
  mret

unexpected:
  li    s11, 1000
  j     fail
