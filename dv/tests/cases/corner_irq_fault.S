# An interrupt on the cycle the oldest instruction faults
# Each round raises the timer line with one more cycle of delay ahead of a
# write to mhartid behind a multiply chain. A CSR access runs only as the
# oldest instruction, so the write faults at the head, and in one round the
# timer line rises as it does. The interrupt must win there and the fault
# must be taken after the handler returns. The program exits with a0 = 0, or
# with the number of the failed check.
  .option norvc

#include "trap.inc"

  .equ ROUNDS, 64

  # One round: doorbell with the given delay, a slow chain, then the fault
  .macro round delay
  raise LINE_MTI, \delay
  mul   t3, t3, t4
  mul   t3, t3, t4
  mul   t3, t3, t4
  la    a1, 1f
1:
  csrw  mhartid, zero
  li    t2, 2000
2:
  bne   s5, s4, 3f
  addi  t2, t2, -1
  bnez  t2, 2b
  j     fail
3:
  addi  s4, s4, 1
  .endm

  .text
  .globl _start
_start:
  li    s3, 0
  li    s4, 0
  li    s5, 0
  li    s6, 0
  li    s11, 0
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

  # Every fault was taken once, every interrupt once, and one round hit
  csrci mstatus, 8
  expect s3, ROUNDS
  expect s5, ROUNDS
  addi  s11, s11, 1
  beqz  s6, fail
  exit_and_fail masked=1

  # Count faults in s3 and interrupts in s5, and the interrupts taken in
  # place of the faulting instruction in s6
  .balign 4
mhandler:
  csrr  t0, mcause
  bltz  t0, 1f
  li    t1, 2
  bne   t0, t1, unexpected
  addi  s3, s3, 1
  csrr  t0, mepc
  addi  t0, t0, 4
  csrw  mepc, t0
  mret
1:
  lower LINE_MTI
  csrr  t0, mepc
  bne   t0, a1, 2f
  addi  s6, s6, 1
2:
  csrr  t1, mcause
  csrr  t1, mstatus
  addi  s5, s5, 1
  mret

unexpected:
  li    s11, 1000
  j     fail
