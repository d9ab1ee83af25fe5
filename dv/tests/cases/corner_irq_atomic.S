# An interrupt against a sent AMO and a sent SC
# Each round raises the timer line with one more cycle of delay ahead of an
# AMO and an LR/SC pair that wait behind a multiply chain. An AMO or SC that
# has been sent to the cache must commit before the interrupt, so the AMO
# applies once and the SC keeps its result. The program exits with a0 = 0, or
# with the number of the failed check.
  .option norvc

#include "trap.inc"

  .equ ROUNDS, 48

  .macro round delay
  raise LINE_MTI, \delay
  mul   t3, t3, t4
  mul   t3, t3, t4
  amoadd.d t0, t4, (a0)
1:
  lr.d  t1, (a1)
  addi  t1, t1, 1
  sc.d  t2, t1, (a1)
  bnez  t2, 1b
  addi  s4, s4, 1
  li    t2, 2000
2:
  beq   s5, s4, 3f
  addi  t2, t2, -1
  bnez  t2, 2b
  j     fail
3:
  .endm

  .text
  .globl _start
_start:
  li    s4, 0
  li    s5, 0
  li    s11, 0
  li    t3, 3
  li    t4, 1
  la    a0, counter
  la    a1, reserved
  set_vectors mhandler
  li    t0, 0x80
  csrw  mie, t0
  csrsi mstatus, 8

  .set delay, 0
  .rept ROUNDS
  round delay
  .set delay, delay + 1
  .endr

  # Each AMO and each successful SC added one
  csrci mstatus, 8
  ld    t0, 0(a0)
  expect t0, ROUNDS
  ld    t0, 0(a1)
  expect t0, ROUNDS
  exit_and_fail masked=1

  .balign 4
mhandler:
  lower LINE_MTI
  csrr  t5, mcause
  bgez  t5, unexpected
  csrr  t5, mepc
  csrr  t5, mstatus
  addi  s5, s5, 1
  mret

unexpected:
  li    s11, 1000
  j     fail

  .data
  .balign 8
counter:
  .dword 0
reserved:
  .dword 0
