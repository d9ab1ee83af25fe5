# Independent loads that hit the cache
  .option norvc
  .data
  .balign 4096
table:
  .set i, 0
  .rept 512
  .dword (i * 0x0001000100010001) ^ 0x5a5a3c3c0f0f9696
  .set i, i + 1
  .endr

  .text
  .globl _start

# Eight loads of consecutive doublewords, so every load of a group uses its
# own bank, each through a different base register
  .macro group first, d0, d1, d2, d3, d4, d5, d6, d7
  ld    \d0, (\first * 64)(x1)
  ld    \d1, (\first * 64 - 248)(x2)
  ld    \d2, (\first * 64 - 496)(x3)
  ld    \d3, (\first * 64 - 744)(x4)
  ld    \d4, (\first * 64 - 992)(x5)
  ld    \d5, (\first * 64 - 1240)(x6)
  ld    \d6, (\first * 64 - 1488)(x7)
  ld    \d7, (\first * 64 - 1736)(x8)
  .endm

_start:
  # Spread the bases 256 bytes apart
  la    x1, table
  addi  x2, x1, 256
  addi  x3, x1, 512
  addi  x4, x1, 768
  addi  x5, x1, 1024
  addi  x6, x1, 1280
  addi  x7, x1, 1536
  addi  x8, x1, 1792
  li    x31, 200

loop:
  group 0, x10, x11, x12, x13, x14, x15, x16, x17
  group 1, x18, x19, x20, x21, x22, x23, x24, x25
  group 2, x26, x27, x28, x29, x30, x9, x10, x11
  group 3, x12, x13, x14, x15, x16, x17, x18, x19
  group 4, x20, x21, x22, x23, x24, x25, x26, x27
  group 5, x28, x29, x30, x9, x10, x11, x12, x13
  group 6, x14, x15, x16, x17, x18, x19, x20, x21
  group 7, x22, x23, x24, x25, x26, x27, x28, x29
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
