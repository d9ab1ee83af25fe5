# Stores committed while loads keep every cache lane busy
# Each pass issues sixteen independent loads and one store to a doubleword
# that no load reads, so the store commits in the middle of the load stream
# and drains on a lane beside three loads, or forces one after its wait.
  .option norvc
  .data
  .balign 64
table:
  .dword 0x1111111111111111, 0x2222222222222222, 0x3333333333333333, 0x4444444444444444
  .dword 0x5555555555555555, 0x6666666666666666, 0x7777777777777777, 0x8888888888888888
  .dword 0x9999999999999999, 0xaaaaaaaaaaaaaaaa, 0xbbbbbbbbbbbbbbbb, 0xcccccccccccccccc
  .dword 0xdddddddddddddddd, 0xeeeeeeeeeeeeeeee, 0x0f0f0f0f0f0f0f0f, 0xf0f0f0f0f0f0f0f0
stores:
  .fill 128, 8, 0

  .text
  .globl _start
_start:
  la    x5, table
  addi  x6, x5, 64
  la    x7, stores
  li    x8, 0x0123456789abcdef
  li    x31, 128

  # Sixteen loads and one store per pass
spin:
  ld    x10, 0(x5)
  ld    x11, 8(x5)
  ld    x12, 16(x5)
  ld    x13, 24(x5)
  ld    x14, 32(x5)
  ld    x15, 40(x5)
  ld    x16, 48(x5)
  ld    x17, 56(x5)
  sd    x8, 0(x7)
  ld    x18, 0(x6)
  ld    x19, 8(x6)
  ld    x20, 16(x6)
  ld    x21, 24(x6)
  ld    x22, 32(x6)
  ld    x23, 40(x6)
  ld    x24, 48(x6)
  ld    x25, 56(x6)
  addi  x7, x7, 8
  addi  x8, x8, 1
  addi  x31, x31, -1
  bnez  x31, spin

  li    a7, 93
  li    a0, 0
  ecall
