# An SC after a wrong-path store to its reservation
# The branch at mp_skip is mispredicted, so the store behind it runs only on a
# wrong path. It never commits, so it must not touch the reservation, and
# every SC succeeds.
  .text
  .globl _start
_start:
  la    a0, word
  li    s0, 64
  li    s1, 0
  li    t2, 1

loop:
  lr.d  t0, (a0)
  addi  t0, t0, 1
mp_skip:
  bnez  t2, 1f
  sd    s0, 0(a0)
  sd    s0, 8(a0)
1:
  sc.d  t1, t0, (a0)
  add   s1, s1, t1
  addi  s0, s0, -1
mp_loop:
  bnez  s0, loop

  # Every SC succeeded and the count reached the round number
  ld    t0, 0(a0)
  li    t3, 64
  sub   t0, t0, t3
  or    a0, s1, t0
  li    a7, 93
  ecall

  .data
  .balign 16
word:
  .dword 0, 0
