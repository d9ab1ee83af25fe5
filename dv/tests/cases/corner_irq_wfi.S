# An interrupt against a WFI that has woken
# Each round raises the timer line with one more cycle of delay ahead of a WFI
# that waits behind a multiply chain. A woken WFI must retire first, so the
# interrupt that wakes it has the next instruction in mepc and never the WFI.
# An interrupt taken before the WFI raises the line again later to wake it.
# The program exits with a0 = 0, or with the number of the failed check.
  .option norvc

#include "trap.inc"

  .equ ROUNDS, 64

  .macro round delay
  raise LINE_MTI, \delay
  mul   t3, t3, t4
  mul   t3, t3, t4
  mul   t3, t3, t4
  la    a1, 1f
  la    a2, 2f
1:
  wfi
2:
  addi  s4, s4, 1
  bne   s4, s6, fail
  .endm

  .text
  .globl _start
_start:
  li    s4, 0
  li    s5, 0
  li    s6, 0
  li    s11, 1
  li    t3, 3
  li    t4, 5
  set_vectors mhandler
  li    t0, 0x80
  csrw  mie, t0
  csrsi mstatus, 8

  .set delay, 0
  .rept ROUNDS
  round delay
  .set delay, delay + 1
  .endr

  # One wake-up per round, and every interrupt counted
  csrci mstatus, 8
  expect s6, ROUNDS
  sub   t0, s5, s6
  bltz  t0, fail
  exit_and_fail masked=1

  # Count interrupts in s5 and wake-ups in s6. An interrupt before the WFI
  # raises the line again after 40 cycles.
  .balign 4
mhandler:
  lower LINE_MTI
  csrr  t0, mcause
  bgez  t0, unexpected
  addi  s5, s5, 1
  csrr  t0, mepc
  beq   t0, a1, in_place_of_wfi
  beq   t0, a2, 1f
  raise LINE_MTI, 40
  mret
1:
  addi  s6, s6, 1
  csrr  t1, mstatus
  mret

in_place_of_wfi:
  li    s11, 2000
  j     fail

unexpected:
  li    s11, 1000
  j     fail
