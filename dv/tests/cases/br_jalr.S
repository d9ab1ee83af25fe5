# Indirect jumps through a table, calls and returns
  .text
  .globl _start
_start:
  li    s0, 160
  li    s1, 0
  li    s2, 0x2545f4914f6cdd1d
  la    s3, table

loop:
  # Pick a case from the low bits of a running hash
  srli  t0, s2, 29
  andi  t0, t0, 3
  sh2add t1, t0, s3
mp_dispatch:
  jalr  ra, t1
  xor   s1, s1, a0

  # A computed jump into a run of additions
  andi  t2, s0, 3
  slli  t2, t2, 2
  la    t3, slide
  add   t3, t3, t2
mp_slide:
  jr    t3
  .option push
  .option norvc
slide:
  addi  s1, s1, 1
  addi  s1, s1, 2
  addi  s1, s1, 4
  addi  s1, s1, 8
  .option pop

  # Hash step and loop
  slli  t4, s2, 13
  xor   s2, s2, t4
  srli  t4, s2, 7
  xor   s2, s2, t4
  slli  t4, s2, 17
  xor   s2, s2, t4
  addi  s0, s0, -1
mp_loop:
  bnez  s0, loop

  li    a0, 0
  li    a7, 93
  ecall

case0:
  addi  a0, s2, 3
mp_ret0:
  ret
case1:
  mv    t5, ra
  call  leaf
  mv    ra, t5
  sub   a0, s1, a0
mp_ret1:
  ret
case2:
  mul   a0, s2, s0
mp_ret2:
  jr    ra
case3:
  rori  a0, s2, 11
  ret

leaf:
  sh1add a0, s0, s2
mp_leaf:
  ret

  # Four-byte jumps, so a case sits at table + 4 * index
  .option push
  .option norvc
table:
  j     case0
  j     case1
  j     case2
  j     case3
  .option pop
