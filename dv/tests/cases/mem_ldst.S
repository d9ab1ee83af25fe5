# Loads and stores of every size, aligned and misaligned
  .option norvc
  .data
  .balign 8
table:
  .dword 0x8899aabbccddeeff, 0x0011223344556677, 0xfedcba9876543210, 0x7f80017e02fd03fc
buffer:
  .zero 128

  .text
  .globl _start
_start:
  la    x5, table
  la    x6, buffer
  li    x7, 0x0123456789abcdef
  li    x8, -2
  li    x31, 8

  # Every load size and sign from known data
  ld    x10, 0(x5)
  lw    x11, 4(x5)
  lwu   x12, 4(x5)
  lh    x13, 6(x5)
  lhu   x14, 6(x5)
  lb    x15, 7(x5)
  lbu   x16, 7(x5)
  lw    x17, 24(x5)
  lb    x18, 25(x5)

loop:
  # Aligned stores, read back whole and in parts
  sd    x7, 0(x6)
  sw    x8, 8(x6)
  sh    x7, 12(x6)
  sb    x8, 14(x6)
  sb    x7, 15(x6)
  ld    x10, 8(x6)
  lh    x11, 12(x6)
  lbu   x12, 14(x6)
  lwu   x13, 0(x6)

  # Narrow stores into a doubleword, then a wide load over them
  sb    x31, 1(x6)
  sh    x8, 2(x6)
  ld    x14, 0(x6)

  # Misaligned accesses, some crossing a doubleword
  sd    x7, 17(x6)
  ld    x15, 17(x6)
  lw    x16, 23(x6)
  sw    x8, 30(x6)
  lh    x17, 31(x6)
  sh    x7, 39(x6)
  lhu   x18, 39(x6)
  ld    x19, 35(x6)
  lwu   x20, 37(x6)

  # Negative offsets and a moving base
  addi  x21, x6, 64
  sd    x14, -8(x21)
  lw    x22, -4(x21)
  addi  x6, x6, 8
  add   x7, x7, x10
  xori  x8, x8, 0x5a
  addi  x31, x31, -1
  bnez  x31, loop

  li    a7, 93
  li    a0, 0
  ecall
