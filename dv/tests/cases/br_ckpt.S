# Many branches in flight behind a slow divide, more than there are checkpoints
  .text
  .globl _start
_start:
  li    s0, 48
  li    s1, 0
  li    s2, 1000003
  li    s3, 0x1234567

loop:
  # The divides hold the commit while the branches behind them rename
  divu  t0, s3, s2
  divu  t1, t0, s0
  add   s1, s1, t1
  .rept 24
  andi  t2, s3, 1
  beqz  t2, 1f
  addi  s1, s1, 1
1:
  srli  s3, s3, 1
  bnez  s2, 2f
  addi  s1, s1, 2
2:
  .endr
  li    s3, 0x1234567
  add   s3, s3, s0
mp_tail:
  beq   t1, s1, 3f
  addi  s1, s1, 7
3:
  addi  s0, s0, -1
mp_loop:
  bnez  s0, loop

  li    a0, 0
  li    a7, 93
  ecall
