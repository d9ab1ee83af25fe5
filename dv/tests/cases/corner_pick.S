# A mispredict in the group whose writers take a whole free-list window
# A non-commutative operation on one pair of registers has exactly one legal
# cluster, so the four writers below land on one cluster and take four
# registers of its subset in the same group as the branch.
  .text
  .globl _start
_start:
  li    s0, 256
  li    s1, 0
  li    a1, 0x0f0f0f0f0f0f0f0f
  li    a2, 0x123456789
  li    a3, 5
  li    a6, 1

loop:
  andi  a4, s0, 1
  sub   t0, a1, a2
  sub   t1, a1, a2
  sub   t2, a1, a2
  sub   t3, a1, a2
mp_even:
  bge   a4, a6, odd

  # Both paths write the same subset again straight after the restore
  sub   t4, a1, a2
  sub   t5, a1, a2
  sub   t6, a1, a2
  sub   a5, a1, a2
  add   s1, s1, t0
  j     joined
odd:
  sltu  t4, a2, a1
  sltu  t5, a2, a1
  sltu  t6, a2, a1
  sltu  a5, a2, a1
  add   s1, s1, t3

joined:
  add   s1, s1, t4
  xor   s1, s1, a5
  add   a1, a1, s1
  sub   t0, a1, a2
  sub   t1, a1, a2
  sub   t2, a1, a2
  sub   t3, a1, a2
mp_same_group:
  bltu  a3, t0, 1f
  addi  s1, s1, 1
1:
  addi  s0, s0, -1
mp_loop:
  bnez  s0, loop

  li    a0, 0
  li    a7, 93
  ecall
