# Load order under remote writes
  .option norvc
  .data
  .balign 4096
# The testbench's cache rewrites the first eight doublewords of this page
remote:
  .fill 512, 8, 0
other:
  .set i, 0
  .rept 384
  .dword 0x3c3c000000000000 + i * 0x0001000300050007
  .set i, i + 1
  .endr

  .text
  .globl _start

# The registers loaded from the remote page are never read, because their
# values depend on timing that the golden log does not have

_start:
  la    s0, remote
  la    s1, other
  li    s2, 5
  li    s3, 5
  li    s5, 0
  li    s4, 24

loop:
  # The older load's address waits for a divide and a multiply
  divu  t0, s2, s3
  mul   t1, t0, s0
  ld    a0, 0(t1)
  ld    a1, 0(s0)

  # Neighbours, which can be taken in one cycle
  ld    a2, 8(s0)
  ld    a3, 8(s0)

  # The older address one and two steps late
  addi  t2, s0, 16
  ld    a4, 0(t2)
  ld    a5, 16(s0)
  addi  t3, s0, 24
  addi  t3, t3, 0
  ld    a6, 0(t3)
  ld    a7, 24(s0)

  # Four loads of one doubleword
  ld    t4, 32(s0)
  ld    t5, 32(s0)
  ld    t6, 32(s0)
  ld    a0, 32(s0)

  # Loads of other data, which keep the load ports busy
  ld    t2, 0(s1)
  ld    t3, 8(s1)
  add   s5, s5, t2
  xor   s5, s5, t3
  ld    t2, 16(s1)
  ld    t3, 24(s1)
  add   s5, s5, t2
  xor   s5, s5, t3

  # A late older load behind a late younger one, each with a load between
  mul   t1, t0, s0
  ld    a1, 40(t1)
  ld    t2, 32(s1)
  mul   t3, t0, s0
  ld    a2, 40(t3)
  ld    a3, 40(s0)
  add   s5, s5, t2

  addi  s1, s1, 40
  addi  s4, s4, -1
  bnez  s4, loop

  li    a7, 93
  li    a0, 0
  ecall
