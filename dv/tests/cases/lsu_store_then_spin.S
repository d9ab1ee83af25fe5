# One store, then a long run of loads that take every cache lane
  .option norvc
  .data
  .balign 64
table:
  .dword 0x1111111111111111, 0x2222222222222222, 0x3333333333333333, 0x4444444444444444
  .dword 0x5555555555555555, 0x6666666666666666, 0x7777777777777777, 0x8888888888888888
  .dword 0x9999999999999999, 0xaaaaaaaaaaaaaaaa, 0xbbbbbbbbbbbbbbbb, 0xcccccccccccccccc

  .text
  .globl _start
_start:
  la    x5, table
  addi  x6, x5, 32
  addi  x7, x5, 64
  li    x8, 0x0123456789abcdef
  li    x31, 150

  # The store that must not starve
  sd    x8, 0(x5)

  # Independent loads of the other doublewords, eight per pass
spin:
  ld    x10, 8(x5)
  ld    x11, 16(x5)
  ld    x12, 24(x5)
  ld    x13, 0(x6)
  ld    x14, 8(x6)
  ld    x15, 16(x6)
  ld    x16, 24(x6)
  ld    x17, 0(x7)
  addi  x31, x31, -1
  bnez  x31, spin

  ld    x20, 0(x5)
  li    a7, 93
  li    a0, 0
  ecall
