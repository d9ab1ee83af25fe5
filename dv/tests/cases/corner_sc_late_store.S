# An SC after a wrong-path store that runs once the reservation is set
# The branch at mp_skip is mispredicted and waits on a divide of the LR
# value. The wrong-path store behind it takes its data from the LR, so its
# address is generated after the LR has been performed at the ROB head and
# before the mispredict kills it. The store never commits, so every SC
# succeeds.
  .text
  .globl _start
_start:
  la    a0, word
  li    s0, 48
  li    s1, 0
  li    t2, 1

loop:
  lr.d  t0, (a0)
  addi  t0, t0, 1
  divu  t4, t0, t2
mp_skip:
  bnez  t4, 1f
  sd    t0, 0(a0)
  sd    t0, 8(a0)
1:
  sc.d  t1, t0, (a0)
  add   s1, s1, t1
  addi  s0, s0, -1
mp_loop:
  bnez  s0, loop

  # Every SC succeeded and the count reached the round number
  ld    t0, 0(a0)
  li    t3, 48
  sub   t0, t0, t3
  or    a0, s1, t0
  li    a7, 93
  ecall

  .data
  .balign 16
word:
  .dword 0, 0
