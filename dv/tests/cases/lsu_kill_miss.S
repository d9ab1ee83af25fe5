# Killed wrong-path misses
  .option norvc
  .data
  .balign 4096
wrong_data:
  .set i, 0
  .rept 288
  .dword 0xdead000000000000 + i * 0x0000010203040506
  .set i, i + 1
  .endr
  .balign 4096
right_data:
  .set i, 0
  .rept 288
  .dword 0x0000beef00000000 + i * 0x0011223344556677
  .set i, i + 1
  .endr

  .text
  .globl _start
_start:
  la    s0, wrong_data
  la    s1, right_data
  li    s2, 91
  li    s3, 7
  li    s4, 0
  li    s5, 24

loop:
  # The branch waits for a divide, so the wrong path runs ahead of it
  divu  t0, s2, s3
mp_round:
  bnez  t0, right

  # Wrong path: loads into the registers that the correct path loads next,
  # two of them split over a doubleword
  ld    a0, 0(s0)
  ld    a1, 8(s0)
  lw    a2, 20(s0)
  ld    a3, 27(s0)
  ld    a4, 32(s0)
  lhu   a5, 47(s0)
  ld    a6, 48(s0)
  ld    a7, 56(s0)
  j     right

right:
  # Correct path: other data, which must never take a killed load's answer
  ld    a0, 0(s1)
  ld    a1, 8(s1)
  lw    a2, 20(s1)
  ld    a3, 27(s1)
  ld    a4, 32(s1)
  lhu   a5, 47(s1)
  ld    a6, 48(s1)
  ld    a7, 56(s1)
  add   s4, s4, a0
  xor   s4, s4, a1
  add   s4, s4, a2
  xor   s4, s4, a3
  add   s4, s4, a4
  xor   s4, s4, a5
  add   s4, s4, a6
  xor   s4, s4, a7

  addi  s0, s0, 72
  addi  s1, s1, 72
  addi  s2, s2, 3
  addi  s5, s5, -1
  bnez  s5, loop

  li    a7, 93
  li    a0, 0
  ecall
